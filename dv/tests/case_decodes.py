#!/usr/bin/env python3
"""Decoder activity of each completion of a case, as the reference model decodes it."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from erf_model import cases, code, decoder, flow  # noqa: E402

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

    results = []
    rows = []
    original_decode = decoder.decode
    original_run_job = flow.Engine.run_job
    original_bad = flow.Engine._bad

    def counted_decode(*positional, **named):
        result = original_decode(*positional, **named)
        results.append(result)
        return result

    # run_job calls _bad itself for a job that fails its checks, and that job still has one row
    inside_job = [False]

    def counted_run_job(engine, beats):
        start = len(results)
        inside_job[0] = True
        try:
            outcome = original_run_job(engine, beats)
        finally:
            inside_job[0] = False
        rows.append(results[start:])
        return outcome

    def counted_bad(engine, beat0, reason):
        if not inside_job[0]:
            rows.append([])
        return original_bad(engine, beat0, reason)

    decoder.decode = counted_decode
    flow.Engine.run_job = counted_run_job
    flow.Engine._bad = counted_bad
    _, _, _, _, completions = cases.simulate(cases.expand(case), os.path.basename(args.out))
    if len(rows) != len(completions):
        sys.exit(f"{len(rows)} decode rows for {len(completions)} completions")

    lines = []
    for index, decodes in enumerate(rows):
        iterations = sum(result.iterations for result in decodes)
        early = sum(result.escalated for result in decodes)
        totals = [sum(sum(stalls[depth][:result.iterations]) for result in decodes) for depth in DEPTHS]
        lines.append(f"{index} {len(decodes)} {iterations} {early} {min(totals)} {max(totals)}")
    with open(os.path.join(args.out, "decodes.txt"), "w") as handle:
        handle.writelines(line + "\n" for line in lines)


if __name__ == "__main__":
    main()
