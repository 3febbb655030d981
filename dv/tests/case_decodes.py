#!/usr/bin/env python3
"""Decoder activity of each completion of a case, as the reference model decodes it."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from erf_model import cases, code  # noqa: E402

# The decoder's pipeline depth is not visible at the ports, so stalls are given as a range over these depths.
DEPTHS = range(4, 17)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("--out", required=True, help="folder of the case's generated files")
    args = parser.parse_args()

    case = cases.load(args.case)
    if "random" in case:
        case = cases.draw(case, os.path.basename(args.out))
    z = int(case.get("circ", 64))
    shipped = code.build(z)
    stalls = {depth: code.scoreboard_stalls(shipped, depth=depth, iterations=30) for depth in DEPTHS}

    _, _, _, _, completions = cases.simulate(cases.expand(case), os.path.basename(args.out))

    def figures(decodes):
        stall_totals = [sum(sum(stalls[depth][:result.iterations]) for result in decodes) for depth in DEPTHS]
        return (len(decodes), sum(result.iterations for result in decodes),
                sum(result.escalated for result in decodes), min(stall_totals), max(stall_totals))

    # A part of a job whose decodes race (a rebuild) lists its alternatives, and the row gives the least of each
    # figure, the most stalls, and how many more decodes and iterations the engine may run.
    lines = []
    for index, result in enumerate(completions):
        low, high = [0, 0, 0, 0, 0], [0, 0, 0, 0, 0]
        for item in result.decodes:
            options = [figures(decodes) for decodes in item] if isinstance(item, list) else [figures([item])]
            for k in range(5):
                low[k] += min(option[k] for option in options)
                high[k] += max(option[k] for option in options)
        lines.append(f"{index} {low[0]} {low[1]} {low[2]} {low[3]} {high[4]} {high[0] - low[0]} {high[1] - low[1]}")
    with open(os.path.join(args.out, "decodes.txt"), "w") as handle:
        handle.writelines(line + "\n" for line in lines)


if __name__ == "__main__":
    main()
