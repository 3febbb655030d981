#!/usr/bin/env python3
"""Check the reports of one synth.tcl run and summarize them per unit."""

import argparse
import json
import os
import re
import sys

FLOW_040 = (r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is "
            r"(met with|missed by) ([\d.]+) ps")
RESULTS = {"figure": r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (-?[\d.]+|none)"
                     r"(?: s| MB)?", "note": r"#.*|slacks are by ideal clocks.*"}
CELLS = {"section": r"=== (.+) ===", "note": r"\d+\s+-\s+(?:ports|port bits|submodules)|Chip area for (?:top )?module "
         r"'\\?\S+': [\d.]+|of which used for sequential elements: .*", "total": r"(\d+)\s+([\d.]+)\s+cells",
         "submodule": r"(\d+)\s+-\s+(\S+)", "cell": r"(\d+)\s+[\d.]+\s+(\S+)"}
PATHS = {"section": r"=== (.+)", "endpoint": r"Endpoint (\S+), slack (-?[\d.]+)(?:, from \S+)?",
         "none": r"no path is found", "note": r"#.*"}


def report(folder, name, patterns={"line": r"(.*)"}):
    """The kind and groups of each line of a report but its notes, by section, "" being the lines before the first."""
    with open(os.path.join(folder, name), encoding="utf-8", errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if not lines:
        raise ValueError(f"{name}: empty report")
    section = []
    sections = {"": section}
    for line in lines:
        kind, groups = next(((kind, match.groups()) for kind, pattern in patterns.items()
                             for match in [re.fullmatch(pattern, line)] if match), (None, None))
        if kind is None:
            raise ValueError(f"{name}: unknown line: {line}")
        if kind == "section":
            section = sections[groups[0]] = []
        elif kind != "note":
            section.append((kind, groups))
    return sections


def figures(modules, name, deep=True):
    """Cells, area and RAM macros of a module, with all its submodules if deep."""
    module = modules[name]
    result = (module["cells"], module["area"], sum(module["macros"].values()))
    for sub, count in module["submodules"].items() if deep else ():
        result = tuple(mine + count * theirs for mine, theirs in zip(result, figures(modules, sub)))
    return result


def check(folder, top, status):
    log = "\n".join(line for _, (line,) in report(folder, "synth.log")[""])
    if status != 0:
        raise ValueError("\n".join([f"gatesyn ended with exit {status}"] + re.findall(r"^ERROR.*", log, re.M)))
    with open(os.path.join(folder, "synth.json"), encoding="utf-8") as handle:
        record = json.load(handle)
    headline = re.search(FLOW_040, log, re.M)
    results = dict(groups for _, groups in report(folder, "results.txt", RESULTS)[""])
    estimate = "\n".join(line for _, (line,) in report(folder, "estimate.txt")[""])
    latest = re.search(r"^Path from (\S+) to (\S+): ", estimate, re.M)
    for missing, problem in ((record.get("end") != "pass" or record.get("exit_code") != 0,
                              f"run record ends {record.get('end')!r} with exit {record.get('exit_code')!r}"),
                             (not headline, "synth.log has no FLOW-040 line that this script reads"),
                             (len(results) != 7, "results.txt lacks a figure"),
                             (not latest, "estimate.txt shows no path")):
        if missing:
            raise ValueError(problem)
    report(folder, "memories.txt")

    # each module's own cells, area and macros, and its submodules with their counts
    sections = report(folder, "cells.txt", CELLS)
    stray, modules = sections.pop(""), {}
    for name, lines in sections.items():
        by_kind = {kind: [groups for line_kind, groups in lines if line_kind == kind] for kind in CELLS}
        if len(by_kind["total"]) != 1:
            raise ValueError(f"cells.txt gives no cell count for {name}")
        rams = {cell: int(count) for count, cell in by_kind["cell"] if cell.startswith(("fakeram", "fakeregfile"))}
        modules[name] = {"cells": int(by_kind["total"][0][0]), "area": float(by_kind["total"][0][1]), "macros": rams,
                         "submodules": {sub: int(count) for count, sub in by_kind["submodule"]}}
    if len(modules) == 1:
        modules["design hierarchy"] = next(iter(modules.values()))
    if stray or top not in modules or "design hierarchy" not in modules or \
            not all(set(module["submodules"]) <= set(modules) for module in modules.values()):
        raise ValueError(f"cells.txt lacks the design hierarchy, {top} or the cells of a submodule")

    # worst endpoints of the design and of each unit
    paths = report(folder, "paths.txt", PATHS)
    if paths.pop("") or "(all)" not in paths or not all(paths.values()) or \
            any(len(lines) > 1 and ("none", ()) in lines for lines in paths.values()):
        raise ValueError("paths.txt lacks the whole design or a timed path in a unit")
    paths = {name: [(float(groups[1]), groups[0]) if kind == "endpoint" else (float("inf"), "none")
                    for kind, groups in lines] for name, lines in paths.items()}

    # instances of the kept modules in the top
    with open(os.path.join(folder, "netlist.v"), encoding="utf-8", errors="replace") as handle:
        body = re.search(r"^module\s+\\?%s\s*\((.*?)^endmodule" % re.escape(top), handle.read(), re.M | re.S)
    pairs = re.findall(r"^\s+\\?(\S+)\s+\\?(\S+)\s*\($", body[1] if body else "", re.M)
    instances = {instance: module for module, instance in pairs if module in modules}

    # cross-checks and the clock
    cells, registers, area, period, verdict, slack = headline.groups()
    slack = float(slack) if verdict == "met with" else -float(slack)
    whole, macros = modules["design hierarchy"], modules["design hierarchy"]["macros"]
    area_sum = sum(figures(modules, module)[1] for module in instances.values()) + modules[top]["area"]
    tolerance = 0.1 + 1e-3 * whole["area"]
    problems = [problem for failed, problem in (
        (whole["cells"] != int(cells) or abs(whole["area"] - float(area)) > tolerance,
         f"cells.txt ({whole['cells']} cells, area {whole['area']:.1f}) and FLOW-040 ({cells}, {area}) disagree"),
        (abs(area_sum - whole["area"]) > tolerance, f"unit areas add up to {area_sum:.1f}, not {whole['area']:.1f}"),
        (sorted(instances) != sorted(set(paths) - {"(all)"}),
         f"units with cells {sorted(instances)} and with paths {sorted(paths)} differ"),
        (slack < 0, f"the layout estimate misses the {period} ps clock by {-slack:.0f} ps")) if failed]

    # summary
    units = [[unit, module.split("__")[0], *figures(modules, module), *min(paths.get(unit, [(float("nan"), "-")]))]
             for unit, module in sorted(instances.items())]
    units += [["(top)", top, *figures(modules, top, deep=False), None, ""],
              ["total", "", *figures(modules, "design hierarchy"), *min(paths["(all)"])]]
    layout = "%-12s %-22s %9s %11s %7s %10s  %s"
    rows = [layout % ("unit", "module", "cells", "area um2", "macros", "slack ps", "worst endpoint")]
    rows.append("-" * len(rows[0]))
    for name, module, unit_cells, unit_area, count, worst, endpoint in units:
        worst = "-" if worst is None else "none" if worst == float("inf") else f"{worst:.1f}"
        rows.append((layout % (name, module, unit_cells, f"{unit_area:.1f}", count, worst, endpoint)).rstrip())
    warnings = re.findall(r"^(?:ERROR|Warning): \[([A-Z]+-\d+)", log, re.M)
    rows += ["", "RAM macros: " + (", ".join(f"{n} {kind}" for kind, n in sorted(macros.items())) or "none"),
             f"registers: {registers}", f"layout estimate: clock {float(period):.0f} ps "
             f"{'met' if slack >= 0 else 'MISSED'} by {abs(slack):.0f} ps, latest path {latest[1]} to {latest[2]}",
             f"ideal clocks, wires by fan-out, before repair: worst slack {results['worst slack']} ps, total negative "
             f"slack {results['total negative slack']} ps", f"cpu {results['cpu']} s, peak memory "
             f"{results['peak memory']} MB"]
    rows += ["warnings: " + ", ".join(f"{c} x{warnings.count(c)}" for c in sorted(set(warnings)))] if warnings else []
    with open(os.path.join(folder, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(rows) + "\n")
    with open(os.path.join(folder, "summary.json"), "w", encoding="utf-8") as handle:
        json.dump({"units": units, "macros": macros, "registers": int(registers), "period": float(period),
                   "slack": slack, "latest path": latest.groups(), "ideal slack": results["worst slack"],
                   "ideal negative slack": results["total negative slack"]}, handle, indent=1)
    return rows, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()
    try:
        rows, problems = check(args.dir, args.top, args.status)
    except (OSError, ValueError) as problem:
        rows, problems = [], [problem]
    print("\n".join(rows + [f"synth: {p}" for p in problems]))
    print("synth: FAILED" if problems else f"synth: {args.top} passed, reports in {args.dir}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
