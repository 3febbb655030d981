#!/usr/bin/env python3
"""Sign-off check of one routed unit, read from the reports of OpenROAD-flow-scripts."""

import argparse
import itertools
import json
import os
import re
import sys

# 450 MHz, held apart from the SDC so that a slower clock there fails the check
CLOCK_PERIOD_PS = 2222
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing")
METRICS = {"cells": "finish__design__instance__count__stdcell", "macros": "finish__design__instance__count__macros",
           "area": "finish__design__instance__area", "utilization": "finish__design__instance__utilization",
           "die_area": "finish__design__die__area", "slew_violations": "finish__timing__drv__max_slew",
           "cap_violations": "finish__timing__drv__max_cap"}
COLUMNS = {"cells": "cells", "macros": "macros", "area": "area um2", "setup_WC": "WC setup", "hold_WC": "WC hold",
           "setup_BC": "BC setup", "hold_BC": "BC hold", "drc": "DRC", "open_nets": "open",
           "slew_violations": "slew", "cap_violations": "cap", "layout_s": "layout s"}


def read(path, pattern=r"(?s).*"):
    """The text of a file, or the groups of a pattern that must match it all."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        match = re.fullmatch(pattern, handle.read())
    if not match:
        raise ValueError(f"{path} is not understood")
    return match.groups() or match[0]


def sdc_commands(path):
    """Each command of an SDC, its continued lines joined, with the comment block nearest above it."""
    commands, comment = [], ""
    lines = read(path).replace("\\\n", " ").splitlines()
    for is_comment, group in itertools.groupby(lines, lambda line: line.strip().startswith("#")):
        if is_comment:
            comment = " ".join(text for text in (line.strip()[1:].strip() for line in group) if text)
        else:
            commands += [(" ".join(line.split()), comment) for line in group if line.strip()]
    return commands


def check_unit(args, summary, errors):
    results, reports, logs = (os.path.join(args.work, kind, "asap7", args.design, "base")
                              for kind in ("results", "reports", "logs"))
    exit_code, seconds = read(args.status_file, r"layout exit (\d+) after (\d+) s\s*")
    summary["layout_s"] = int(seconds)
    if exit_code != "0":
        raise ValueError(f"the layout run ended with exit {exit_code}")
    metrics = json.loads(read(os.path.join(logs, "6_report.json")))
    if not set(METRICS.values()) <= set(metrics):
        raise ValueError(f"6_report.json lacks {', '.join(sorted(set(METRICS.values()) - set(metrics)))}")
    summary.update({name: metrics[key] for name, key in METRICS.items()})
    for kind in ("slew", "cap"):
        if summary[f"{kind}_violations"]:
            errors.append(f"{summary[f'{kind}_violations']} maximum {kind} violations")

    # worst slack and failing endpoints per corner and check
    for corner, check in itertools.product(("WC", "BC"), ("setup", "hold")):
        name = os.path.join(reports, f"erf_{check}_{corner}")
        worst = re.findall(r"^\S+.*?\s(-?\d+\.\d+)\s+\((?:MET|VIOLATED)\)\s*$", read(name + ".rpt"), re.M)
        failing = read(name + "_failing.rpt")
        violated = len(re.findall(r"\(VIOLATED\)\s*$", failing, re.M))
        if len(worst) != 1 or not (violated or failing.strip() == "No paths found."):
            raise ValueError(f"{name}.rpt or its failing list is not understood")
        summary[f"{check}_{corner}"] = float(worst[0])
        if float(worst[0]) < 0 or violated:
            errors.append(f"{check} at {corner}: worst slack {worst[0]} ps, {violated} failing endpoints")

    # every net routed, and no DRC violation
    nets = read(os.path.join(reports, "erf_nets.rpt"), r"signal nets (\d+)\nnets without wires (\d+)\n(?:open \S+\n)*")
    summary["nets"], summary["open_nets"] = map(int, nets)
    if summary["nets"] == 0 or summary["open_nets"]:
        errors.append(f"{summary['open_nets']} of {summary['nets']} signal nets are not routed")
    summary["drc"] = int(read(os.path.join(logs, "5_2_route.log"), r"(?s).*Number of violations = (\d+).*")[0])
    if summary["drc"] or read(os.path.join(reports, "5_route_drc.rpt")).strip():
        errors.append(f"{summary['drc']} router DRC violations")

    # one clock at 450 MHz, a minimum and a maximum delay on every port but the clock, and no timing exception
    commands = [command for command, _ in sdc_commands(os.path.join(results, "6_final.sdc"))]
    clocks = [line for line in commands if line.split()[0] == "create_clock"]
    periods = [float(period) for line in clocks for period in re.findall(r"-period (\S+)", line)]
    if len(clocks) != 1 or periods != [CLOCK_PERIOD_PS] or "get_ports {clk}" not in clocks[0]:
        errors.append(f"the routed design is not timed at one clock of {CLOCK_PERIOD_PS} ps on clk: {clocks}")
    pins = re.search(r"^PINS \d+ ;(.*?)^END PINS", read(os.path.join(results, "6_final.def")), re.M | re.S)
    ports = {name.replace("\\", ""): direction for name, direction, use in re.findall(
        r"^\s*- (\S+) \+ NET \S+.*?\+ DIRECTION (\w+)(?: \+ USE (\w+))?", pins[1] if pins else "", re.M)
        if use not in ("POWER", "GROUND")}
    if not ports:
        raise ValueError("the DEF lists no signal pins")
    summary["ports"] = len(ports)
    delays = {(line.split()[0], bound, name.replace("\\", "")) for line in commands
              for group in re.findall(r"get_ports \{([^}]*)\}", line) for name in group.split()
              for bound in ({"-min", "-max"} & set(line.split()) or {"-min", "-max"})}
    needed = {"INPUT": "set_input_delay", "OUTPUT": "set_output_delay"}
    errors += [f"{name} has no {needed[direction]} {bound}" for name, direction in sorted(ports.items())
               for bound in ("-min", "-max") if direction in needed and name != "clk"
               and (needed[direction], bound, name) not in delays]
    errors += [f"timing exception left in the routed design: {line}" for line in commands
               if line.split()[0] in EXCEPTIONS]


def covered(summary, units, wiring):
    """Whether the units laid out are exactly the unit modules of the synthesized top, with its wiring modules
    taken as their own units' parents."""
    try:
        modules = {module for name, module, *_ in json.loads(read(summary))["units"]
                   if name not in ("(top)", "total")}
    except (OSError, ValueError, KeyError) as failure:
        print(f"pnr: the units of the block are not known: {failure}")
        return False
    missing, extra = sorted(modules - set(units) - set(wiring)), sorted(set(wiring) - modules)
    if not modules or missing or extra:
        print(f"pnr: {summary} has unit modules that are not laid out ({', '.join(missing) or 'none'}) or lacks "
              f"the wiring modules {', '.join(extra) or '(none)'}")
        return False
    return True


def summary_table(root, units):
    """One row per unit from its report.json and equivalence status, and whether all of them passed."""
    if not units:
        print("pnr: no unit given")
        return False
    row = "%-18s %7s %6s %9s %8s %8s %8s %8s %4s %5s %5s %4s %8s  %s"
    print(row % ("unit", *COLUMNS.values(), "equivalence"))
    passed = True
    for unit in units:
        try:
            result = json.loads(read(os.path.join(root, unit, "report.json")))
        except (OSError, ValueError):
            result = {"errors": ["no report"]}
        try:
            code, seconds = read(os.path.join(root, unit, "eq", "eq.status"),
                                 r"equivalence exit (\d+) after (\d+) s\s*")
            proof = ("equal" if code == "0" else f"exit {code}") + f" ({seconds} s)"
        except (OSError, ValueError) as failure:
            code, proof = None, "not run" if isinstance(failure, FileNotFoundError) else "not understood"
        passed = passed and not result["errors"] and code == "0"
        print(row % (unit, *(result.get(key, "-") for key in COLUMNS), proof))
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design")
    parser.add_argument("--work", help="WORK_HOME of the flow")
    parser.add_argument("--status-file")
    parser.add_argument("--summary", help="folder of all units' runs, to print their table")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--top-summary", help="synthesis summary of the whole block, whose units must be laid out")
    parser.add_argument("--wiring", nargs="*", default=[], help="modules of the block that hold only wiring and "
                        "whose own modules are among the units")
    args = parser.parse_args()
    if args.summary:
        passed = summary_table(args.summary, args.units)
        if args.top_summary:
            passed = covered(args.top_summary, args.units, args.wiring) and passed
        return 0 if passed else 1
    if not (args.design and args.work and args.status_file):
        parser.error("--design, --work and --status-file are needed for one unit")

    summary, errors = {"design": args.design}, []
    try:
        check_unit(args, summary, errors)
    except (OSError, ValueError) as failure:
        errors.append(str(failure))
    with open(os.path.join(os.path.dirname(args.status_file), "report.json"), "w", encoding="utf-8") as handle:
        json.dump({**summary, "errors": errors}, handle, indent=1)
    for line in [", ".join(f"{k} {v}" for k, v in summary.items() if k != "design")] + errors:
        print(f"{args.design}: {line}")
    print(f"pnr: {args.design} layout {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
