#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from Verilator's merged coverage data."""

import argparse
import glob
import os
import re
import sys
from collections import Counter


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) == 3 and parts[0] == "rtl" and parts[1] != "asap7" else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--info", required=True, help="lcov file written from the same data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True, help="comma-separated units under rtl/")
    parser.add_argument("--limit", type=float, required=True, help="percent each unit must reach")
    parser.add_argument("--results", nargs="*", default=[], help="result files of the runs")
    args = parser.parse_args()
    units = [u for u in args.units.split(",") if u]

    # exclusions, each with its reason
    rules = {}
    with open(args.exclusions, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            if line.strip() and not line.lstrip().startswith("#"):
                rule = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", line.strip())
                if not rule:
                    sys.exit(f"coverage: {args.exclusions}:{number} needs a file, a line or range and a reason")
                rules[number] = (rule[1], int(rule[2]), int(rule[3] or rule[2]), rule[4])
    used = set()

    def excluded(source, line):
        """The reason of the exclusion that holds the line, if any, which then counts as used."""
        hits = [number for number, (file, first, last, _) in rules.items() if file == source and first <= line <= last]
        used.update(hits[:1])
        return rules[hits[0]][3] if hits else None

    # lines, the highest count of each over instances
    lines, source = Counter(), ""
    with open(args.info, encoding="utf-8") as handle:
        for text in handle:
            source = text[3:].strip() if text.startswith("SF:") else source
            if text.startswith("DA:"):
                number, count = map(int, text[3:].split(",")[:2])
                lines[source, number] = max(lines[source, number], count)

    # branch arms and cover points, each summed over instances
    arms, covers = Counter(), Counter()
    with open(args.data, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            point = re.fullmatch(r"C '(.*)' (\d+)\s*", text)
            if not point and not (number == 1 and text.startswith("# SystemC::Coverage")):
                sys.exit(f"coverage: line {number} of {args.data} is not a coverage point: {text[:80]}")
            field = dict.fromkeys("tflnoSh", "")
            field.update(item.partition("\002")[::2] for item in (point[1] if point else "").split("\001")[1:])
            if field["t"] == "user":
                covers[field["f"], field["l"], field["o"], field["h"]] += int(point[2])
            elif field["t"] == "branch" and unit_of(field["f"]) in units:
                arms[field["f"], int(field["l"] or 0), field["n"], field["o"], field["S"]] += int(point[2])

    runs = {path: open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "" for path in args.results}
    failures = [text or f"no result in {path}" for path, text in runs.items() if not text.startswith("PASS ")]
    print(f"runs: {len(runs) - len(failures)} of {len(runs)} passed")

    # hit and counted lines and branch arms per unit, and those excluded
    print("%-8s %18s %18s %10s" % ("unit", "lines", "branches", "excluded"))
    for unit in units:
        row, left, shares = [unit], [], []
        for counts in (lines, arms):
            keys = [key for key in counts if unit_of(key[0]) == unit]
            kept = [counts[key] for key in keys if excluded(key[0], key[1]) is None]
            shares.append(100.0 * sum(count > 0 for count in kept) / len(kept) if kept else None)
            row += [sum(count > 0 for count in kept), len(kept), shares[-1] or 0.0]
            left.append(len(keys) - len(kept))
        print("%-8s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%% %4d %4d" % (*row, *left))
        sources = [open(path, encoding="utf-8").read() for path in glob.glob(f"rtl/{unit}/*.v*")]
        if shares == [None, None] and not re.search(r"^\s*(always|initial)\b", "\n".join(sources), re.M):
            print(f"{unit:<8} holds no procedural code, so it has no lines or branches to cover")
        elif None in shares:
            failures.append(f"{unit}: no coverage data")
        elif min(shares) < args.limit:
            failures.append(f"{unit}: lines {shares[0]:.1f}%, branches {shares[1]:.1f}%, under {args.limit:.0f}%")

    # Cover points of the testbench and checkers. An excluded one still counts, and is printed with its reason.
    missed = [(key, excluded(key[0], int(key[1])) if key[1].isdigit() else None)
              for key, count in sorted(covers.items()) if count == 0]
    left_out = [f"excluded cover point, never hit: {file}:{line} in {where} ({reason})"
                for (file, line, _, where), reason in missed if reason is not None]
    failures += [f"cover point never hit: {file}:{line} in {where}" for (file, line, _, where), reason in missed
                 if reason is None]
    print(f"cover points: {sum(c > 0 for c in covers.values())} of {len(covers)} hit, {len(left_out)} excluded")
    failures += [f"exclusion on line {number} of {args.exclusions} matches no coverage point"
                 for number in rules if number not in used]
    print("\n".join(left_out + ["FAIL " + failure for failure in failures]
                    + ["coverage: " + (f"{len(failures)} failures" if failures else "passed")]))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
