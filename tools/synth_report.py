#!/usr/bin/env python3
"""Check the reports of one synth.tcl run and summarize them per unit."""

import argparse
import json
import os
import re
import sys

MACRO = re.compile(r"^(fakeram\w*|fakeregfile\w*)$")
FLOW_040 = re.compile(
    r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is "
    r"(met with|missed by) ([\d.]+) ps"
)
MESSAGE = re.compile(r"^(ERROR|Warning|Note): \[([A-Z]+-\d+)(?:/\w+)?\]")


class Unparsed(Exception):
    pass


def read_lines(path):
    if not os.path.exists(path):
        raise Unparsed("missing report %s" % os.path.basename(path))
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    if not any(line.strip() for line in lines):
        raise Unparsed("empty report %s" % os.path.basename(path))
    return lines


def parse_log(path):
    """FLOW-040 figures and the count of each warning code."""
    estimate = None
    warnings = {}
    for line in read_lines(path):
        match = FLOW_040.match(line)
        if match:
            cells, registers, area, period, verdict, slack = match.groups()
            slack = float(slack) if verdict == "met with" else -float(slack)
            estimate = {"cells": int(cells), "registers": int(registers), "area": float(area),
                        "period": float(period), "slack": slack}
        match = MESSAGE.match(line)
        if match and match.group(1) in ("Warning", "ERROR"):
            warnings[match.group(2)] = warnings.get(match.group(2), 0) + 1
    if estimate is None:
        raise Unparsed("synth.log has no FLOW-040 line that this script reads")
    return estimate, warnings


def parse_results(path):
    fields = {}
    patterns = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": r"area ([\d.]+)",
        "worst slack": r"worst slack (-?[\d.]+|none)",
        "total negative slack": r"total negative slack (-?[\d.]+)",
        "cpu": r"cpu ([\d.]+) s",
        "peak memory": r"peak memory (\d+) MB",
    }
    for line in read_lines(path):
        if not line.strip() or line.startswith("#") or line.startswith("slacks are by ideal clocks"):
            continue
        for name, pattern in patterns.items():
            match = re.fullmatch(pattern, line.strip())
            if match:
                fields[name] = match.group(1)
                break
        else:
            raise Unparsed("results.txt: unknown line: %s" % line)
    missing = [name for name in patterns if name not in fields]
    if missing:
        raise Unparsed("results.txt lacks %s" % ", ".join(missing))
    return fields


def parse_cells(path):
    """Per module: own cells, area, macros by kind and submodules; and the whole design."""
    modules = {}
    current = None
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"=== (.+) ===", text)
        if match:
            current = {"cells": None, "area": None, "macros": {}, "submodules": {}, "in_submodules": False}
            modules[match.group(1)] = current
            continue
        if current is None:
            raise Unparsed("cells.txt: line before the first module: %s" % line)
        match = re.fullmatch(r"(\d+)\s+-\s+(ports|port bits)", text)
        if match:
            continue
        match = re.fullmatch(r"(\d+)\s+([\d.]+)\s+cells", text)
        if match:
            current["cells"] = int(match.group(1))
            current["area"] = float(match.group(2))
            continue
        match = re.fullmatch(r"(\d+)\s+-\s+submodules", text)
        if match:
            current["in_submodules"] = True
            continue
        match = re.fullmatch(r"(\d+)\s+-\s+(\S+)", text)
        if match and current["in_submodules"]:
            current["submodules"][match.group(2)] = int(match.group(1))
            continue
        match = re.fullmatch(r"(\d+)\s+([\d.]+)\s+(\S+)", text)
        if match:
            if MACRO.match(match.group(3)):
                current["macros"][match.group(3)] = int(match.group(1))
            continue
        if re.fullmatch(r"Chip area for (top )?module '\\?\S+': [\d.]+", text):
            continue
        if re.fullmatch(r"of which used for sequential elements: [\d.]+ \([\d.]+%\)", text):
            continue
        raise Unparsed("cells.txt: unknown line: %s" % line)
    # a design without kept modules has one section and no hierarchy summary
    if "design hierarchy" not in modules:
        if len(modules) != 1:
            raise Unparsed("cells.txt has no design hierarchy section")
        modules["design hierarchy"] = dict(next(iter(modules.values())))
    for name, module in modules.items():
        if module["cells"] is None:
            raise Unparsed("cells.txt: module %s has no cell count" % name)
    return modules


def parse_instances(path, top, modules):
    """Instance name to module name, for the modules that the top instantiates."""
    if not os.path.exists(path):
        raise Unparsed("missing netlist.v")
    instances = {}
    in_top = False
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if line.startswith("module "):
                in_top = re.match(r"module\s+\\?(\S+?)\s*\(", line).group(1) == top
                continue
            if in_top:
                if line.startswith("endmodule"):
                    break
                match = re.match(r"\s+\\?(\S+)\s+\\?(\S+)\s*\($", line)
                if match and match.group(1) in modules:
                    instances[match.group(2)] = match.group(1)
    return instances


def parse_paths(path):
    units = {}
    current = None
    for line in read_lines(path):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"=== (\S+)", line.strip())
        if match:
            current = []
            units[match.group(1)] = current
            continue
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", line.strip())
        if match and current is not None:
            current.append((float(match.group(2)), match.group(1), match.group(3) or "-"))
            continue
        if line.strip() == "no path is found" and current is not None and not current:
            current.append((float("inf"), "no timed endpoint", "-"))
            continue
        raise Unparsed("paths.txt: unknown line: %s" % line)
    for unit, paths in units.items():
        if not paths:
            raise Unparsed("paths.txt: no timed path through %s" % unit)
    return units


def total(modules, name, field):
    """A module's figure with those of its submodules, counted once per instance."""
    module = modules[name]
    if field == "macros":
        result = dict(module["macros"])
        for sub, count in module["submodules"].items():
            for kind, number in total(modules, sub, "macros").items():
                result[kind] = result.get(kind, 0) + count * number
        return result
    value = module[field]
    for sub, count in module["submodules"].items():
        value += count * total(modules, sub, field)
    return value


def slack_text(slack):
    return "none" if slack == float("inf") else "%.1f" % slack


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()
    folder = args.dir

    if args.status != 0:
        print("synth: gatesyn ended with exit %d" % args.status)
        try:
            for line in read_lines(os.path.join(folder, "synth.log")):
                if line.startswith("ERROR") or line.startswith("  at "):
                    print("  " + line)
        except Unparsed as problem:
            print("  %s" % problem)
        print("synth: FAILED")
        return 1

    try:
        with open(os.path.join(folder, "synth.json"), encoding="utf-8") as handle:
            record = json.load(handle)
        if record.get("end") != "pass" or record.get("exit_code") != 0:
            raise Unparsed("run record ends %r with exit %r" % (record.get("end"), record.get("exit_code")))
        estimate, warnings = parse_log(os.path.join(folder, "synth.log"))
        results = parse_results(os.path.join(folder, "results.txt"))
        modules = parse_cells(os.path.join(folder, "cells.txt"))
        if args.top not in modules:
            raise Unparsed("cells.txt has no section for %s" % args.top)
        instances = parse_instances(os.path.join(folder, "netlist.v"), args.top, modules)
        paths = parse_paths(os.path.join(folder, "paths.txt"))
        read_lines(os.path.join(folder, "memories.txt"))
        read_lines(os.path.join(folder, "estimate.txt"))
    except (OSError, ValueError, Unparsed) as problem:
        print("synth: %s" % problem)
        print("synth: FAILED")
        return 1

    problems = []
    whole = modules["design hierarchy"]
    if abs(whole["cells"] - estimate["cells"]) > 0 or abs(whole["area"] - estimate["area"]) > 0.1 + 1e-3 * whole["area"]:
        problems.append("cells.txt (%d cells, area %.1f) and FLOW-040 (%d, %.1f) disagree" % (
            whole["cells"], whole["area"], estimate["cells"], estimate["area"]))
    unit_area = sum(total(modules, m, "area") for m in instances.values()) + modules[args.top]["area"]
    if abs(unit_area - whole["area"]) > 1e-3 * whole["area"] + 0.1:
        problems.append("unit areas add up to %.1f, not %.1f" % (unit_area, whole["area"]))
    whole_paths = paths.pop("(all)", None)
    if whole_paths is None:
        problems.append("paths.txt has no section for the whole design")
    if sorted(instances) != sorted(paths):
        problems.append("units with cells %s and with paths %s differ" % (sorted(instances), sorted(paths)))

    # table
    rows = []
    header = "%-12s %-22s %9s %11s %7s %10s  %s" % ("unit", "module", "cells", "area um2", "macros",
                                                    "slack ps", "worst endpoint")
    rows.append(header)
    rows.append("-" * len(header))
    for instance in sorted(instances):
        module = instances[instance]
        macros = sum(total(modules, module, "macros").values())
        worst = min(paths.get(instance, [(float("nan"), "-", "-")]))
        rows.append("%-12s %-22s %9d %11.1f %7d %10s  %s" % (
            instance, module.split("__")[0], total(modules, module, "cells"), total(modules, module, "area"),
            macros, slack_text(worst[0]), worst[1]))
    top_macros = sum(modules[args.top]["macros"].values())
    rows.append("%-12s %-22s %9d %11.1f %7d %10s" % ("(top)", args.top, modules[args.top]["cells"],
                                                     modules[args.top]["area"], top_macros, "-"))
    all_macros = total(modules, args.top, "macros")
    worst = min(whole_paths or [(float("nan"), "-", "-")])
    rows.append("%-12s %-22s %9d %11.1f %7d %10s  %s" % ("total", "", whole["cells"], whole["area"],
                                                        sum(all_macros.values()), slack_text(worst[0]), worst[1]))
    rows.append("")
    rows.append("RAM macros: %s" % (", ".join("%d %s" % (n, k) for k, n in sorted(all_macros.items())) or "none"))
    rows.append("registers: %d" % estimate["registers"])
    rows.append("layout estimate: clock %.0f ps %s by %.0f ps" % (
        estimate["period"], "met" if estimate["slack"] >= 0 else "MISSED", abs(estimate["slack"])))
    rows.append("ideal clocks, wires by fan-out, before repair: worst slack %s ps, total negative slack %s ps" % (
        results["worst slack"], results["total negative slack"]))
    rows.append("The slack per unit is that of its worst endpoint, timed the second way. Nets of "
                "high fan-out count there unbuffered.")
    if warnings:
        rows.append("warnings: %s" % ", ".join("%s x%d" % (c, n) for c, n in sorted(warnings.items())))
    rows.append("cpu %s s, peak memory %s MB" % (results["cpu"], results["peak memory"]))

    with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(rows) + "\n")
    print("\n".join(rows))

    if estimate["slack"] < 0:
        problems.append("the layout estimate misses the %.0f ps clock by %.0f ps" % (estimate["period"],
                                                                                    -estimate["slack"]))
    if problems:
        for problem in problems:
            print("synth: %s" % problem)
        print("synth: FAILED")
        return 1
    print("synth: %s passed, reports in %s" % (args.top, folder))
    return 0


if __name__ == "__main__":
    sys.exit(main())
