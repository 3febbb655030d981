#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from Verilator's merged coverage data."""

import argparse
import os
import re
import sys

POINT = re.compile(r"^C '(?P<keys>.*)' (?P<count>\d+)\s*$")


def read_points(path):
    """Every coverage point of the data file as a dict of its fields and its count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, start=1):
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit("coverage: line %d of %s is not a coverage point: %s" % (number, path, line[:80]))
            fields = {}
            for item in match.group("keys").split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            points.append((fields, int(match.group("count"))))
    return points


def read_lines(path):
    """Line counts of the lcov file that verilator_coverage writes, as {(file, line): count}."""
    counts = {}
    source = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                source = line[3:]
            elif line.startswith("DA:") and source:
                number, count = line[3:].split(",")[:2]
                key = (source, int(number))
                counts[key] = max(counts.get(key, 0), int(count))
    return counts


def read_exclusions(path):
    """(file, first, last, reason) of every exclusion. A line without a reason stops the report."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
                sys.exit("coverage: %s:%d needs a file, a line or range and a reason" % (path, number))
            first, _, last = words[1].partition("-")
            rules.append((words[0], int(first), int(last or first), words[2], number))
    return rules


def unit_of(source):
    parts = source.split("/")
    if len(parts) == 3 and parts[0] == "rtl" and parts[1] != "asap7":
        return parts[1]
    return None


def procedural(unit):
    """True if a Verilog file of the unit holds an always or initial block."""
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
        if name.endswith((".v", ".vh")):
            with open(os.path.join(folder, name), encoding="utf-8") as handle:
                if re.search(r"^\s*(always|initial)\b", handle.read(), re.M):
                    return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--info", required=True, help="lcov file written from the same data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True, help="comma-separated units under rtl/")
    parser.add_argument("--limit", type=float, required=True, help="percent each unit must reach")
    parser.add_argument("--results", nargs="*", default=[], help="result files of the runs")
    args = parser.parse_args()

    failures = []
    units = [u for u in args.units.split(",") if u]
    rules = read_exclusions(args.exclusions)
    used = set()

    def excluded(source, line):
        for source_rule, first, last, _, number in rules:
            if source_rule == source and first <= line <= last:
                used.add(number)
                return True
        return False

    # lines
    line_total = {u: 0 for u in units}
    line_hit = {u: 0 for u in units}
    line_out = {u: 0 for u in units}
    for (source, line), count in sorted(read_lines(args.info).items()):
        unit = unit_of(source)
        if unit not in line_total:
            continue
        if excluded(source, line):
            line_out[unit] += 1
            continue
        line_total[unit] += 1
        line_hit[unit] += count > 0

    # branches, one point per arm, hit if any instance took it
    arms = {}
    covers = {}
    for fields, count in read_points(args.data):
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            key = (source, fields.get("l"), fields.get("o"), fields.get("h"))
            covers[key] = covers.get(key, 0) + count
            continue
        unit = unit_of(source)
        if kind != "branch" or unit not in line_total:
            continue
        key = (source, int(fields.get("l", "0")), fields.get("n"), fields.get("o"), fields.get("S"))
        arms[key] = arms.get(key, 0) + count
    branch_total = {u: 0 for u in units}
    branch_hit = {u: 0 for u in units}
    branch_out = {u: 0 for u in units}
    for (source, line, _, _, _), count in arms.items():
        unit = unit_of(source)
        if excluded(source, line):
            branch_out[unit] += 1
            continue
        branch_total[unit] += 1
        branch_hit[unit] += count > 0

    # runs
    passed = 0
    for path in args.results:
        text = open(path, encoding="utf-8").read().strip() if os.path.exists(path) else ""
        if text.startswith("PASS "):
            passed += 1
        else:
            failures.append(text or "no result in %s" % path)
    print("runs: %d of %d passed" % (passed, len(args.results)))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print("%-8s %18s %18s %10s" % ("unit", "lines", "branches", "excluded"))
    for unit in units:
        lines = percent(line_hit[unit], line_total[unit])
        branches = percent(branch_hit[unit], branch_total[unit])
        print("%-8s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%% %4d %4d" % (
            unit, line_hit[unit], line_total[unit], lines, branch_hit[unit], branch_total[unit], branches,
            line_out[unit], branch_out[unit]))
        if not line_total[unit] and not branch_total[unit] and not procedural(unit):
            print("%-8s holds no procedural code, so it has no lines or branches to cover" % unit)
        elif not line_total[unit] or not branch_total[unit]:
            failures.append("%s: no coverage data" % unit)
        elif lines < args.limit or branches < args.limit:
            failures.append("%s: lines %.1f%%, branches %.1f%%, under %.0f%%" % (unit, lines, branches, args.limit))

    # cover points of the testbench and checkers; an excluded point is still counted, and printed with its reason
    hit = sum(1 for count in covers.values() if count > 0)
    left_out = []
    for (source, line, _, where), count in sorted(covers.items()):
        if count == 0 and line and line.isdigit() and excluded(source, int(line)):
            left_out.append("%s:%s in %s" % (source, line, where))
        elif count == 0:
            failures.append("cover point never hit: %s:%s in %s" % (source, line, where))
    print("cover points: %d of %d hit, %d excluded" % (hit, len(covers), len(left_out)))
    for point in left_out:
        reason = next(r for f, first, last, r, _ in rules if point.startswith("%s:" % f)
                      and first <= int(point.split(":")[1].split()[0]) <= last)
        print("excluded cover point, never hit: %s (%s)" % (point, reason))

    for _, _, _, _, number in rules:
        if number not in used:
            failures.append("exclusion on line %d of %s matches no coverage point" % (number, args.exclusions))

    for failure in failures:
        print("FAIL " + failure)
    print("coverage: %s" % ("passed" if not failures else "%d failures" % len(failures)))
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
