#!/usr/bin/env python3
"""Write the measured part of doc/timing.rst from one synthesis run and the timing exceptions of the SDC."""

import argparse
import json
import sys
import textwrap

from pnr_report import EXCEPTIONS, sdc_commands

BEGIN, END = ".. begin generated part", ".. end generated part"


def table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines += ["   * - " + row[0]] + ["     - " + cell if cell else "     -" for cell in row[1:]]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="report folder of the synthesis run")
    parser.add_argument("--params", nargs="+", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--doc", required=True)
    args = parser.parse_args()
    try:
        with open(f"{args.run}/summary.json", encoding="utf-8") as handle:
            summary = json.load(handle)
        start, end = summary["latest path"]
        ideal = [round(float(summary[key])) for key in ("ideal slack", "ideal negative slack")]
        macros = ", ".join(f"{n} {kind}" for kind, n in sorted(summary["macros"].items())) or "none"
        registers, period, slack, units = summary["registers"], summary["period"], summary["slack"], summary["units"]
    except (OSError, ValueError, KeyError) as problem:
        sys.exit(f"timing-doc: {args.run} holds no readable synthesis summary ({problem!r}), so run make synth first")
    exceptions = [[f"``{command}``", reason] for command, reason in sdc_commands(args.sdc)
                  if command.split()[0] in EXCEPTIONS]
    for command, reason in exceptions:
        if not reason:
            sys.exit(f"{args.sdc}: {command} has no reason written above it")
    with open(args.doc, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    if text.count(BEGIN) != 1 or text.count(END) != 1 or text.index(BEGIN) > text.index(END):
        sys.exit(f"{args.doc}: needs one '{BEGIN}' line and one '{END}' line after it")

    rows = [[unit if unit in ("total", "(top)") else f"``{unit}``", module and f"``{module}``", f"{cells:,}",
             f"{round(area):,}", f"{count:,}", "-" if worst is None else "none" if worst == float("inf") else
             f"{round(worst):,}", endpoint and f"``{endpoint}``"]
            for unit, module, cells, area, count, worst, endpoint in units]
    part = [BEGIN, f".. Written by syn/timing_doc.py (make timing-doc) from one synthesis run and {args.sdc}. Edit the "
            "script, not", ".. this part.", "", "Results", "-------", "",
            f"Measured by one run of ``make synth`` ({', '.join(p.replace('=', ' ') for p in args.params)}). Each row "
            "is one unit instance of ``erf_top``, and the slack is that of its worst endpoint with ideal clocks and "
            "wires by fan-out.", "",
            *table(["unit", "module", "cells", "area (um\\ :sup:`2`)", "RAM macros", "worst slack (ps)",
                    "worst endpoint"], rows), "",
            f"The RAM macros are {macros}. The design holds {registers:,} registers. The layout estimate "
            f"{'meets' if slack >= 0 else 'misses'} the {round(period):,} ps clock by {round(abs(slack))} ps, and its "
            f"latest path runs from ``{start}`` to ``{end}``.",
            f"With ideal clocks and wires by fan-out, before any repair, the worst slack is {ideal[0]:,} ps and the "
            f"total negative slack {ideal[1]:,} ps.", "", "Timing exceptions", "-----------------", ""]
    part += ([f"These are all the exceptions in ``{args.sdc}``, each with the reason written beside it.", "",
              *table(["exception", "reason"], exceptions)] if exceptions else
             [f"``{args.sdc}`` holds no timing exception."])

    wrapped = []
    for line in part + ["", END]:
        short = line.startswith(("..", " ")) or len(line) <= 120
        wrapped += [line] if short else textwrap.wrap(line, 120, break_long_words=False, break_on_hyphens=False)
    with open(args.doc, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text[:text.index(BEGIN)] + wrapped + text[text.index(END) + 1:]) + "\n")
    print(f"timing-doc: {args.doc} written from {args.run}")


if __name__ == "__main__":
    main()
