#!/usr/bin/env python3
"""Check the reports of one synth.tcl run and summarize them per unit."""

import argparse
import json
import os
import re
import sys

FLOW_040 = r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is " \
    r"(met with|missed by) ([\d.]+) ps"
RESULTS = r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (-?[\d.]+|none)( s| MB)?"
CELL_LINES = {"module": r"=== (.+) ===", "ports": r"\d+\s+-\s+(ports|port bits)", "total": r"(\d+)\s+([\d.]+)\s+cells",
              "submodules": r"\d+\s+-\s+submodules", "count": r"(\d+)\s+-\s+(\S+)", "cell": r"(\d+)\s+[\d.]+\s+(\S+)",
              "area": r"Chip area for (top )?module '\\?\S+': [\d.]+|of which used for sequential elements: .*"}


class Failure(Exception):
    pass


def report(folder, name):
    """The non-blank lines of one report, which must exist and hold something."""
    if not os.path.isfile(os.path.join(folder, name)):
        raise Failure("missing report %s" % name)
    with open(os.path.join(folder, name), encoding="utf-8", errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if not lines:
        raise Failure("empty report %s" % name)
    return lines


def parse_cells(lines):
    """Per module: its own cells and area, its RAM macros by kind, and its submodules with their counts."""
    modules = {}
    for line in lines:
        kind, match = next(((k, re.fullmatch(p, line)) for k, p in CELL_LINES.items() if re.fullmatch(p, line)),
                           (None, None))
        if kind == "module":
            module = modules[match.group(1)] = {"cells": None, "area": 0.0, "macros": {}, "submodules": None}
        elif not modules or kind is None or (kind == "count" and module["submodules"] is None):
            raise Failure("cells.txt: unknown line: %s" % line)
        elif kind == "total":
            module["cells"], module["area"] = int(match.group(1)), float(match.group(2))
        elif kind == "submodules":
            module["submodules"] = {}
        elif kind == "count":
            module["submodules"][match.group(2)] = int(match.group(1))
        elif kind == "cell" and re.match(r"fake(ram|regfile)", match.group(2)):
            module["macros"][match.group(2)] = int(match.group(1))
    if len(modules) == 1:
        modules["design hierarchy"] = dict(next(iter(modules.values())))
    if "design hierarchy" not in modules or any(m["cells"] is None for m in modules.values()):
        raise Failure("cells.txt lacks the design hierarchy or a module's cell count")
    return modules


def total(modules, name):
    """Cells, area and macros of a module with all its submodules."""
    module = modules[name]
    cells, area, macros = module["cells"], module["area"], dict(module["macros"])
    for sub, count in (module["submodules"] or {}).items():
        sub_cells, sub_area, sub_macros = total(modules, sub)
        cells, area = cells + count * sub_cells, area + count * sub_area
        for kind, number in sub_macros.items():
            macros[kind] = macros.get(kind, 0) + count * number
    return cells, area, macros


def read_run(folder, top):
    with open(os.path.join(folder, "synth.json"), encoding="utf-8") as handle:
        record = json.load(handle)
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise Failure("run record ends %r with exit %r" % (record.get("end"), record.get("exit_code")))
    log = "\n".join(report(folder, "synth.log"))
    estimate = re.search(FLOW_040, log, re.M)
    if not estimate:
        raise Failure("synth.log has no FLOW-040 line that this script reads")
    warnings = re.findall(r"^(?:ERROR|Warning): \[([A-Z]+-\d+)", log, re.M)

    results = {}
    for line in report(folder, "results.txt"):
        match = re.fullmatch(RESULTS, line)
        if not match and not line.startswith(("#", "slacks are by ideal clocks")):
            raise Failure("results.txt: unknown line: %s" % line)
        results.update([match.group(1, 2)] if match else [])
    if len(results) != 7:
        raise Failure("results.txt lacks a figure")

    modules = parse_cells(report(folder, "cells.txt"))
    if top not in modules:
        raise Failure("cells.txt has no section for %s" % top)
    paths = {}
    for line in report(folder, "paths.txt"):
        endpoint = re.fullmatch(r"Endpoint (\S+), slack (-?[\d.]+)(?:, from \S+)?", line)
        if line.startswith("=== "):
            section = paths[line[4:]] = []
        elif paths and (endpoint or (line == "no path is found" and not section)):
            section.append((float(endpoint.group(2)), endpoint.group(1)) if endpoint else (float("inf"), "none"))
        elif not line.startswith("#"):
            raise Failure("paths.txt: unknown line: %s" % line)
    if "(all)" not in paths or not all(paths.values()):
        raise Failure("paths.txt lacks the whole design or a timed path in a unit")
    report(folder, "memories.txt")
    report(folder, "estimate.txt")

    # instances of the kept modules in the top
    with open(os.path.join(folder, "netlist.v"), encoding="utf-8", errors="replace") as handle:
        body = re.search(r"^module\s+\\?%s\s*\((.*?)^endmodule" % re.escape(top), handle.read(), re.M | re.S)
    instances = {instance: module for module, instance in re.findall(r"^\s+\\?(\S+)\s+\\?(\S+)\s*\($",
                                                                     body.group(1) if body else "", re.M)
                 if module in modules}
    return estimate.groups(), warnings, results, modules, paths, instances


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()
    try:
        if args.status != 0:
            print("synth: gatesyn ended with exit %d" % args.status)
            errors = [line for line in report(args.dir, "synth.log") if line.startswith("ERROR")]
            raise Failure("\n".join(errors) or "synth.log holds no ERROR line")
        estimate, warnings, results, modules, paths, instances = read_run(args.dir, args.top)
    except (OSError, ValueError, Failure) as problem:
        print("synth: %s\nsynth: FAILED" % problem)
        return 1

    cells, registers, area, period, verdict, slack = estimate
    slack = float(slack) if verdict == "met with" else -float(slack)
    whole = modules["design hierarchy"]
    unit_area = sum(total(modules, m)[1] for m in instances.values()) + modules[args.top]["area"]
    problems = []
    if whole["cells"] != int(cells) or abs(whole["area"] - float(area)) > 0.1 + 1e-3 * whole["area"]:
        problems.append("cells.txt (%d cells, area %.1f) and FLOW-040 (%s, %s) disagree" % (
            whole["cells"], whole["area"], cells, area))
    if abs(unit_area - whole["area"]) > 0.1 + 1e-3 * whole["area"]:
        problems.append("unit areas add up to %.1f, not %.1f" % (unit_area, whole["area"]))
    if sorted(instances) != sorted(set(paths) - {"(all)"}):
        problems.append("units with cells %s and with paths %s differ" % (sorted(instances), sorted(paths)))
    if slack < 0:
        problems.append("the layout estimate misses the %s ps clock by %.0f ps" % (period, -slack))

    # summary
    units = [[i, instances[i].split("__")[0]] + list(total(modules, instances[i]))
             + list(min(paths.get(i, [(float("nan"), "-")]))) for i in sorted(instances)]
    units.append(["(top)", args.top, modules[args.top]["cells"], modules[args.top]["area"],
                  modules[args.top]["macros"], None, ""])
    all_macros = total(modules, args.top)[2]
    units.append(["total", "", whole["cells"], whole["area"], all_macros] + list(min(paths["(all)"])))
    for unit in units:
        unit[4] = sum(unit[4].values())
    summary = {"units": units, "macros": all_macros, "registers": int(registers), "period": float(period),
               "slack": slack, "ideal slack": results["worst slack"],
               "ideal negative slack": results["total negative slack"]}
    with open(os.path.join(args.dir, "summary.json"), "w", encoding="utf-8") as handle:
        json.dump(summary, handle, indent=1)

    rows = ["%-12s %-22s %9s %11s %7s %10s  %s" % ("unit", "module", "cells", "area um2", "macros", "slack ps",
                                                    "worst endpoint")]
    rows.append("-" * len(rows[0]))
    for unit, module, unit_cells, unit_area, macros, worst, endpoint in units:
        worst = "-" if worst is None else "none" if worst == float("inf") else "%.1f" % worst
        rows.append(("%-12s %-22s %9d %11.1f %7d %10s  %s" % (unit, module, unit_cells, unit_area, macros, worst,
                                                              endpoint)).rstrip())
    rows += ["", "RAM macros: %s" % (", ".join("%d %s" % (n, k) for k, n in sorted(all_macros.items())) or "none"),
             "registers: %s" % registers,
             "layout estimate: clock %.0f ps %s by %.0f ps" % (float(period), "met" if slack >= 0 else "MISSED",
                                                               abs(slack)),
             "ideal clocks, wires by fan-out, before repair: worst slack %s ps, total negative slack %s ps" % (
                 results["worst slack"], results["total negative slack"]),
             "The slack per unit is that of its worst endpoint, timed the second way. Nets of high fan-out count "
             "there unbuffered."]
    if warnings:
        rows.append("warnings: %s" % ", ".join("%s x%d" % (c, warnings.count(c)) for c in sorted(set(warnings))))
    rows.append("cpu %s s, peak memory %s MB" % (results["cpu"], results["peak memory"]))
    with open(os.path.join(args.dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(rows) + "\n")
    print("\n".join(rows + ["synth: %s" % p for p in problems]))
    print("synth: FAILED" if problems else "synth: %s passed, reports in %s" % (args.top, args.dir))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
