#!/usr/bin/env python3
"""Sign-off check of one routed unit, read from the reports of OpenROAD-flow-scripts."""

import argparse
import json
import os
import re
import sys

EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing")
METRICS = {"cells": "finish__design__instance__count__stdcell", "macros": "finish__design__instance__count__macros",
           "area": "finish__design__instance__area", "utilization": "finish__design__instance__utilization",
           "die_area": "finish__design__die__area", "slew_violations": "finish__timing__drv__max_slew",
           "cap_violations": "finish__timing__drv__max_cap"}


class Failure(Exception):
    pass


def read(path, pattern=None):
    """The text of a file, or the groups of a pattern that must match it."""
    if not os.path.isfile(path):
        raise Failure(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if pattern is None:
        return text
    match = re.fullmatch(pattern, text)
    if not match:
        raise Failure(f"{path} is not understood")
    return match.groups()


def check_unit(args, summary, errors):
    base = os.path.join("asap7", args.design, "base")
    results, reports, logs = (os.path.join(args.work, kind, base) for kind in ("results", "reports", "logs"))
    exit_code, seconds = read(args.status_file, r"layout exit (\d+) after (\d+) s\s*")
    summary["layout_s"] = int(seconds)
    if exit_code != "0":
        raise Failure(f"the layout run ended with exit {exit_code}")
    metrics = json.loads(read(os.path.join(logs, "6_report.json")))
    for name, key in METRICS.items():
        if key not in metrics:
            raise Failure(f"6_report.json has no {key}")
        summary[name] = metrics[key]

    # timing at both corners, one endpoint row each and a list of failing endpoints
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            name = os.path.join(reports, f"erf_{check}_{corner}")
            rows = re.findall(r"^\S+.*?\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$", read(name + ".rpt"), re.M)
            failing = read(name + "_failing.rpt")
            violated = len(re.findall(r"\(VIOLATED\)\s*$", failing, re.M))
            if len(rows) != 1 or not (violated or failing.strip() == "No paths found."):
                raise Failure(f"{name}.rpt or its failing list is not understood")
            summary[f"{check}_{corner}"] = float(rows[0][0])
            if float(rows[0][0]) < 0 or violated:
                errors.append(f"{check} at {corner}: worst slack {rows[0][0]} ps, {violated} failing endpoints")

    nets, open_nets = read(os.path.join(reports, "erf_nets.rpt"),
                           r"signal nets (\d+)\nnets without wires (\d+)\n(?:open \S+\n)*")
    summary["nets"], summary["open_nets"] = int(nets), int(open_nets)
    if summary["nets"] == 0 or summary["open_nets"]:
        errors.append(f"{open_nets} of {nets} signal nets are not routed")
    counts = re.findall(r"Number of violations = (\d+)", read(os.path.join(logs, "5_2_route.log")))
    if not counts:
        raise Failure("the detailed route log gives no violation count")
    summary["drc"] = int(counts[-1])
    if summary["drc"] or read(os.path.join(reports, "5_route_drc.rpt")).strip():
        errors.append(f"{summary['drc']} router DRC violations")

    # a minimum and a maximum delay on every port but the clocks, and no timing exception
    commands = [" ".join(line.split()) for line in read(os.path.join(results, "6_final.sdc")).replace("\\\n", " ")
                .splitlines() if line.strip()]
    pins = re.search(r"^PINS \d+ ;(.*?)^END PINS", read(os.path.join(results, "6_final.def")), re.M | re.S)
    ports = {name.replace("\\", ""): direction for name, direction, use in re.findall(
        r"^\s*- (\S+) \+ NET \S+.*?\+ DIRECTION (\w+)(?: \+ USE (\w+))?", pins.group(1) if pins else "", re.M)
        if use not in ("POWER", "GROUND")}
    if not ports:
        raise Failure("the DEF lists no signal pins")
    summary["ports"] = len(ports)
    for command, direction in (("set_input_delay", "INPUT"), ("set_output_delay", "OUTPUT")):
        for bound in ("-min", "-max"):
            named = {name.replace("\\", "") for line in commands if line.startswith(command + " ")
                     and (bound in line.split() or not {"-min", "-max"} & set(line.split()))
                     for group in re.findall(r"get_ports \{([^}]*)\}", line) for name in group.split()}
            errors += [f"{name} has no {command} {bound}" for name, port_direction in sorted(ports.items())
                       if port_direction == direction and name not in args.clock and name not in named]
    errors += [f"timing exception left in the routed design: {line}" for line in commands
               if line.split()[0] in EXCEPTIONS]


def summary_table(root, units):
    """One row per unit from its report.json and equivalence status, and whether all of them passed."""
    keys = ("cells", "macros", "area", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "drc", "open_nets", "layout_s")
    rows = [["unit", "cells", "macros", "area um2", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "open",
             "layout s", "equivalence"]]
    passed = True
    for unit in units:
        try:
            result = json.loads(read(os.path.join(root, unit, "report.json")))
        except (Failure, ValueError):
            result = {"errors": ["no report"]}
        try:
            code, seconds = read(os.path.join(root, unit, "eq", "eq.status"),
                                 r"equivalence exit (\d+) after (\d+) s\s*")
            proof = ("equal" if code == "0" else f"exit {code}") + f" ({seconds} s)"
        except Failure as failure:
            code, proof = None, "not run" if "missing" in str(failure) else "not understood"
        passed = passed and not result["errors"] and code == "0"
        rows.append([unit] + [str(result.get(key, "-")) for key in keys] + [proof])
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.rjust(width) if i else cell.ljust(width) for i, (cell, width) in
                        enumerate(zip(row, widths))))
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design")
    parser.add_argument("--work", help="WORK_HOME of the flow")
    parser.add_argument("--status-file")
    parser.add_argument("--clock", action="append", default=["clk"])
    parser.add_argument("--summary", help="folder of all units' runs, to print their table")
    parser.add_argument("--units", nargs="*", default=[])
    args = parser.parse_args()
    if args.summary:
        return 0 if summary_table(args.summary, args.units) else 1
    if not (args.design and args.work and args.status_file):
        parser.error("--design, --work and --status-file are needed for one unit")

    summary = {"design": args.design}
    errors = []
    try:
        check_unit(args, summary, errors)
    except (Failure, ValueError) as failure:
        errors.append(str(failure))
    summary["errors"] = errors
    with open(os.path.join(os.path.dirname(args.status_file), "report.json"), "w", encoding="utf-8") as handle:
        json.dump(summary, handle, indent=1)
    print(f"{args.design}: " + ", ".join(f"{k} {v}" for k, v in summary.items() if k not in ("design", "errors")))
    for error in summary["errors"]:
        print(f"{args.design}: {error}")
    print(f"pnr: {args.design} layout {'FAILED' if summary['errors'] else 'passed'}")
    return 1 if summary["errors"] else 0


if __name__ == "__main__":
    sys.exit(main())
