#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from Verilator's merged coverage data."""

import argparse
import glob
import os
import re
import sys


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
    failures = []

    # exclusions, each with its reason
    rules = []
    with open(args.exclusions, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            words = line.split(None, 2)
            if words and not words[0].startswith("#"):
                if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
                    sys.exit("coverage: %s:%d needs a file, a line or range and a reason" % (args.exclusions, number))
                first, _, last = words[1].partition("-")
                rules.append((words[0], int(first), int(last or first), words[2].strip(), number))
    used = set()

    def excluded(source, line):
        """The reason of the exclusion that holds the line, if any, which then counts as used."""
        for rule_source, first, last, reason, number in rules:
            if rule_source == source and first <= line <= last:
                used.add(number)
                return reason
        return None

    # lines, the highest count of each
    lines = {}
    source = None
    with open(args.info, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("SF:"):
                source = text[3:].strip()
            elif text.startswith("DA:") and source:
                number, count = text[3:].split(",")[:2]
                lines[(source, int(number))] = max(lines.get((source, int(number)), 0), int(count))

    # branch arms and cover points, each summed over instances
    arms = {}
    covers = {}
    with open(args.data, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            point = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not point:
                if number == 1 and text.startswith("# SystemC::Coverage"):
                    continue
                sys.exit("coverage: line %d of %s is not a coverage point: %s" % (number, args.data, text[:80]))
            fields = dict(item.partition("\002")[::2] for item in point.group(1).split("\001")[1:])
            if fields.get("t") == "user":
                key = (fields.get("f", ""), fields.get("l", ""), fields.get("o", ""), fields.get("h", ""))
                covers[key] = covers.get(key, 0) + int(point.group(2))
            elif fields.get("t") == "branch" and unit_of(fields.get("f", "")) in units:
                key = (fields["f"], int(fields.get("l", "0")), fields.get("n"), fields.get("o"), fields.get("S"))
                arms[key] = arms.get(key, 0) + int(point.group(2))

    # hit, counted and excluded lines and branch arms per unit
    figures = {u: {"lines": [0, 0, 0], "branches": [0, 0, 0]} for u in units}
    for kind, counts in (("lines", lines), ("branches", arms)):
        for key, count in counts.items():
            if unit_of(key[0]) in figures:
                figure = figures[unit_of(key[0])][kind]
                if excluded(key[0], key[1]) is not None:
                    figure[2] += 1
                else:
                    figure[0] += count > 0
                    figure[1] += 1

    runs = [open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "" for path in args.results]
    failures += [text or "no result in %s" % path for path, text in zip(args.results, runs)
                 if not text.startswith("PASS ")]
    print("runs: %d of %d passed" % (sum(text.startswith("PASS ") for text in runs), len(runs)))
    print("%-8s %18s %18s %10s" % ("unit", "lines", "branches", "excluded"))
    for unit, figure in figures.items():
        (line_hit, line_total, line_out), (arm_hit, arm_total, arm_out) = figure["lines"], figure["branches"]
        line_share = 100.0 * line_hit / line_total if line_total else 0.0
        arm_share = 100.0 * arm_hit / arm_total if arm_total else 0.0
        print("%-8s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%% %4d %4d" % (unit, line_hit, line_total, line_share, arm_hit,
                                                                  arm_total, arm_share, line_out, arm_out))
        sources = "\n".join(open(f, encoding="utf-8").read() for f in sorted(glob.glob("rtl/%s/*.v*" % unit)))
        if not line_total and not arm_total and not re.search(r"^\s*(always|initial)\b", sources, re.M):
            print("%-8s holds no procedural code, so it has no lines or branches to cover" % unit)
        elif not line_total or not arm_total:
            failures.append("%s: no coverage data" % unit)
        elif min(line_share, arm_share) < args.limit:
            failures.append("%s: lines %.1f%%, branches %.1f%%, under %.0f%%" % (unit, line_share, arm_share,
                                                                               args.limit))

    # Cover points of the testbench and checkers. An excluded one still counts, and is printed with its reason.
    left_out = []
    for (source, line, _, where), count in sorted(covers.items()):
        reason = excluded(source, int(line)) if count == 0 and line.isdigit() else None
        if count == 0 and reason is not None:
            left_out.append("excluded cover point, never hit: %s:%s in %s (%s)" % (source, line, where, reason))
        elif count == 0:
            failures.append("cover point never hit: %s:%s in %s" % (source, line, where))
    print("cover points: %d of %d hit, %d excluded" % (sum(c > 0 for c in covers.values()), len(covers),
                                                        len(left_out)))
    for point in left_out:
        print(point)

    failures += ["exclusion on line %d of %s matches no coverage point" % (rule[4], args.exclusions)
                 for rule in rules if rule[4] not in used]
    for failure in failures:
        print("FAIL " + failure)
    print("coverage: %s" % ("passed" if not failures else "%d failures" % len(failures)))
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
