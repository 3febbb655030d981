#!/usr/bin/env python3
"""Write the measured part of doc/timing.rst from one synthesis run and the timing exceptions of the SDC."""

import argparse
import json
import re
import sys
import textwrap

BEGIN = ".. begin generated part"
END = ".. end generated part"
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing")


def table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines += ["   * - " + row[0]] + ["     - " + cell if cell else "     -" for cell in row[1:]]
    return lines


def sdc_exceptions(path):
    """Each exception command of the SDC with the comment block nearest above it, which must give its reason."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    found = []
    for index, line in enumerate(lines):
        if line.split()[:1] and line.split()[0] in EXCEPTIONS:
            comment = []
            for above in reversed(lines[:index]):
                if above.lstrip().startswith("#"):
                    comment.insert(0, above.lstrip()[1:].strip())
                elif comment:
                    break
            if not any(comment):
                sys.exit(f"{path}:{index + 1}: {line.split()[0]} has no reason written above it")
            found.append((line.strip(), " ".join(text for text in comment if text)))
    return found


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
        with open(f"{args.run}/estimate.txt", encoding="utf-8") as handle:
            path = re.search(r"^Path from (\S+) to (\S+): .*slack -?\d+\.\d+", handle.read(), re.M).groups()
        units = summary["units"]
        macros = ", ".join(f"{n} {kind}" for kind, n in sorted(summary["macros"].items())) or "none"
        ideal = [round(float(summary[key])) for key in ("ideal slack", "ideal negative slack")]
        facts = (summary["registers"], summary["period"], summary["slack"])
    except (OSError, ValueError, KeyError, AttributeError) as problem:
        sys.exit(f"timing-doc: {args.run} holds no readable synthesis summary or latest path ({problem!r}), so run "
                 "make synth first")
    with open(args.doc, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    if text.count(BEGIN) != 1 or text.count(END) != 1 or text.index(BEGIN) > text.index(END):
        sys.exit(f"{args.doc}: needs one '{BEGIN}' line and one '{END}' line after it")

    rows = []
    for unit, module, cells, area, count, slack, endpoint in units:
        rows.append([unit if unit in ("total", "(top)") else f"``{unit}``", f"``{module}``" if module else "",
                     f"{cells:,}", f"{round(area):,}", f"{count:,}", "-" if slack is None else f"{round(slack):,}",
                     f"``{endpoint}``" if endpoint else ""])
    params = ", ".join(p.replace("=", " ") for p in args.params)
    registers, period, slack = facts
    part = [BEGIN, f".. Written by syn/timing_doc.py (make timing-doc) from one synthesis run and {args.sdc}. Edit the "
            "script, not", ".. this part.", "", "Results", "-------", "",
            f"Measured by one run of ``make synth`` ({params}). Each row is one unit instance of ``erf_top``, and the "
            "slack is that of its worst endpoint with ideal clocks and wires by fan-out.", ""]
    part += table(["unit", "module", "cells", "area (um\\ :sup:`2`)", "RAM macros", "worst slack (ps)",
                   "worst endpoint"], rows)
    part += ["", f"The RAM macros are {macros}. The design holds {registers:,} registers. The layout estimate "
             f"{'meets' if slack >= 0 else 'misses'} the {round(period):,} ps clock by {round(abs(slack))} ps, and its "
             f"latest path runs from ``{path[0]}`` to ``{path[1]}``.",
             f"With ideal clocks and wires by fan-out, before any repair, the worst slack is {ideal[0]:,} ps and the "
             f"total negative slack {ideal[1]:,} ps.",
             "", "Timing exceptions", "-----------------", ""]
    exceptions = sdc_exceptions(args.sdc)
    if exceptions:
        part += [f"These are all the exceptions in ``{args.sdc}``, each with the reason written beside it.", ""]
        part += table(["exception", "reason"], [[f"``{command}``", reason] for command, reason in exceptions])
    else:
        part += [f"``{args.sdc}`` holds no timing exception."]
    part += ["", END]

    wrapped = []
    for line in part:
        short = line.startswith(("..", " ")) or len(line) <= 120
        wrapped += [line] if short else textwrap.wrap(line, 120, break_long_words=False, break_on_hyphens=False)
    text = text[:text.index(BEGIN)] + wrapped + text[text.index(END) + 1:]
    with open(args.doc, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print(f"timing-doc: {args.doc} written from {args.run}")


if __name__ == "__main__":
    main()
