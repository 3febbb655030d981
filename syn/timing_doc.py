#!/usr/bin/env python3
"""Write the measured part of doc/timing.rst from one synthesis run and the timing exceptions of the SDC."""

import argparse
import os
import re
import sys
import textwrap

BEGIN = ".. begin generated part"
END = ".. end generated part"
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing")
ROW = re.compile(r"^(\S+)\s+(\S+)?\s+(\d+)\s+(\d+\.\d)\s+(\d+)\s+(-?\d+\.\d|-)\s*(\S*)$")


def number(value):
    return f"{value:,}"


def read_summary(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if len(lines) < 3 or not lines[0].startswith("unit ") or set(lines[1]) != {"-"}:
        sys.exit(f"{path}: no unit table at the top")
    units = []
    facts = {}
    for line in lines[2:]:
        if not line.strip():
            continue
        row = ROW.match(line)
        if row:
            units.append({"unit": row.group(1), "module": row.group(2) or "", "cells": int(row.group(3)),
                          "area": float(row.group(4)), "macros": int(row.group(5)), "slack": row.group(6),
                          "endpoint": row.group(7)})
            continue
        key, colon, value = line.partition(": ")
        if colon and key in ("RAM macros", "registers", "layout estimate",
                             "ideal clocks, wires by fan-out, before repair"):
            facts[key] = value
        elif not line.startswith(("The slack per unit", "warnings:", "cpu ")):
            sys.exit(f"{path}: line not understood: {line}")
    missing = {"RAM macros", "registers", "layout estimate"} - set(facts)
    if missing or not any(row["unit"] == "total" for row in units):
        sys.exit(f"{path}: no total row or no line for {', '.join(sorted(missing))}")
    return units, facts


def latest_path(path):
    with open(path, encoding="utf-8") as handle:
        match = re.search(r"^Path from (\S+) to (\S+): .*slack (-?\d+\.\d+)", handle.read(), re.M)
    if not match:
        sys.exit(f"{path}: no path")
    return match.group(1), match.group(2)


def sdc_exceptions(path):
    """Each exception command of the SDC with the comment block that stands nearest above it."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    found = []
    for index, line in enumerate(lines):
        words = line.split()
        if not words or words[0] not in EXCEPTIONS:
            continue
        comment = []
        for above in reversed(lines[:index]):
            if above.lstrip().startswith("#"):
                comment.insert(0, above.lstrip()[1:].strip())
            elif comment:
                break
        reason = " ".join(text for text in comment if text)
        if not reason:
            sys.exit(f"{path}:{index + 1}: {words[0]} has no reason written above it")
        found.append((line.strip(), reason))
    return found


def table(header, rows):
    out = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        out.append("   * - " + (row[0] or ""))
        out.extend("     - " + cell if cell else "     -" for cell in row[1:])
    return out


def generated(run, params, units, facts, path, exceptions, sdc):
    lines = [BEGIN,
             f".. Written by syn/timing_doc.py (make timing-doc) from one synthesis run and {sdc}. Edit the script, not",
             ".. this part.", ""]
    lines += ["Results", "-------", ""]
    lines += [f"Measured by one run of ``make synth`` ({', '.join(params)}). Each row is one unit instance of "
              "``erf_top``, and the slack is that of its worst endpoint with ideal clocks and wires by fan-out.", ""]
    rows = []
    for row in units:
        unit = row["unit"] if row["unit"] in ("total", "(top)") else f"``{row['unit']}``"
        module = f"``{row['module']}``" if row["module"] else ""
        slack = row["slack"] if row["slack"] == "-" else number(round(float(row["slack"])))
        endpoint = f"``{row['endpoint']}``" if row["endpoint"] else ""
        rows.append([unit, module, number(row["cells"]), number(round(row["area"])), number(row["macros"]), slack,
                     endpoint])
    lines += table(["unit", "module", "cells", "area (um\\ :sup:`2`)", "RAM macros", "worst slack (ps)",
                    "worst endpoint"], rows)
    estimate = re.fullmatch(r"clock (\d+) ps (met|MISSED) by (\d+) ps", facts["layout estimate"])
    if not estimate:
        sys.exit(f"layout estimate not understood: {facts['layout estimate']}")
    verdict = "meets" if estimate.group(2) == "met" else "misses"
    lines += ["", f"The RAM macros are {facts['RAM macros']}. The design holds {number(int(facts['registers']))} "
              f"registers. The layout estimate {verdict} the {number(int(estimate.group(1)))} ps clock by "
              f"{estimate.group(3)} ps, and its latest path runs from ``{path[0]}`` to ``{path[1]}``."]
    ideal = re.fullmatch(r"worst slack (-?[\d.]+) ps, total negative slack (-?[\d.]+) ps",
                         facts.get("ideal clocks, wires by fan-out, before repair", ""))
    if not ideal:
        sys.exit("no ideal-clock slack in the summary")
    lines += [f"With ideal clocks and wires by fan-out, before any repair, the worst slack is "
              f"{number(round(float(ideal.group(1))))} ps and the total negative slack "
              f"{number(round(float(ideal.group(2))))} ps."]
    lines += ["", "Timing exceptions", "-----------------", ""]
    if exceptions:
        lines += [f"These are all the exceptions in ``{sdc}``, each with the reason written beside it.", ""]
        lines += table(["exception", "reason"], [[f"``{command}``", reason] for command, reason in exceptions])
    else:
        lines += [f"``{sdc}`` holds no timing exception."]
    lines += ["", END]
    wrapped = []
    for line in lines:
        if line.startswith(("..", "   ", " ")) or len(line) <= 120:
            wrapped.append(line)
        else:
            wrapped.extend(textwrap.wrap(line, 120, break_long_words=False, break_on_hyphens=False))
    return wrapped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="report folder of the synthesis run")
    parser.add_argument("--params", nargs="+", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--doc", required=True)
    args = parser.parse_args()

    if not os.path.isfile(os.path.join(args.run, "summary.txt")):
        sys.exit(f"timing-doc: {args.run} holds no synthesis summary, so run make synth first")
    units, facts = read_summary(os.path.join(args.run, "summary.txt"))
    path = latest_path(os.path.join(args.run, "estimate.txt"))
    exceptions = sdc_exceptions(args.sdc)
    with open(args.doc, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    if text.count(BEGIN) != 1 or text.count(END) != 1 or text.index(BEGIN) > text.index(END):
        sys.exit(f"{args.doc}: needs one '{BEGIN}' line and one '{END}' line after it")
    part = generated(args.run, [p.replace("=", " ") for p in args.params], units, facts, path, exceptions, args.sdc)
    text = text[:text.index(BEGIN)] + part + text[text.index(END) + 1:]
    with open(args.doc, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print(f"timing-doc: {args.doc} written from {args.run}")


if __name__ == "__main__":
    main()
