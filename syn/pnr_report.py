#!/usr/bin/env python3
"""Sign-off check of one routed unit, read from the reports of OpenROAD-flow-scripts."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing")


class Failure(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Failure(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def worst_slack(path):
    """Slack of the single endpoint in a report_checks -format end listing."""
    text = read(path)
    rows = re.findall(r"^\S+.*?\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$", text, re.M)
    if len(rows) != 1:
        raise Failure(f"{path} holds {len(rows)} endpoint rows, not one")
    return float(rows[0][0])


def failing_endpoints(path):
    text = read(path)
    if text.strip() == "No paths found.":
        return 0
    rows = re.findall(r"\(VIOLATED\)\s*$", text, re.M)
    if not rows:
        raise Failure(f"{path} is neither empty of paths nor a list of violations")
    return len(rows)


def sdc_commands(text):
    return [" ".join(line.split()) for line in text.replace("\\\n", " ").splitlines() if line.strip()]


def port_names(def_text):
    """Signal pins of the DEF, as {name: direction}."""
    section = re.search(r"^PINS \d+ ;(.*?)^END PINS", def_text, re.M | re.S)
    if not section:
        raise Failure("the DEF has no PINS section")
    ports = {}
    for name, direction, use in re.findall(r"^\s*- (\S+) \+ NET \S+.*?\+ DIRECTION (\w+)(?: \+ USE (\w+))?",
                                           section.group(1), re.M):
        if use in ("POWER", "GROUND"):
            continue
        ports[name.replace("\\", "")] = direction
    if not ports:
        raise Failure("the DEF lists no signal pins")
    return ports


def delayed_ports(commands, command):
    """Ports named by each kind of delay command, as {'-min': set, '-max': set}."""
    found = {"-min": set(), "-max": set()}
    for line in commands:
        if not line.startswith(command + " "):
            continue
        names = set()
        for group in re.findall(r"get_ports \{([^}]*)\}", line):
            names.update(name.replace("\\", "") for name in group.split())
        for bound in found:
            if bound in line.split() or not ({"-min", "-max"} & set(line.split())):
                found[bound] |= names
    return found


def check_ports(results, clocks):
    commands = sdc_commands(read(os.path.join(results, "6_final.sdc")))
    ports = port_names(read(os.path.join(results, "6_final.def")))
    problems = []
    for kind, direction in (("set_input_delay", "INPUT"), ("set_output_delay", "OUTPUT")):
        found = delayed_ports(commands, kind)
        for name, port_direction in sorted(ports.items()):
            if port_direction != direction or name in clocks:
                continue
            for bound in ("-min", "-max"):
                if name not in found[bound]:
                    problems.append(f"{name} has no {kind} {bound}")
    exceptions = [line for line in commands if line.split()[0] in EXCEPTIONS]
    return len(ports), problems, exceptions


def route_violations(log_text):
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        raise Failure("the detailed route log gives no violation count")
    return int(counts[-1])


def summary_table(root, units):
    """One row per unit from its report.json and equivalence status, and whether all of them passed."""
    header = ("unit", "cells", "macros", "area um2", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "open",
              "layout s", "equivalence")
    rows = []
    passed = True
    for unit in units:
        try:
            with open(os.path.join(root, unit, "report.json"), encoding="utf-8") as handle:
                result = json.load(handle)
        except (OSError, ValueError):
            result = {"errors": ["no report"]}
        try:
            with open(os.path.join(root, unit, "eq", "eq.status"), encoding="utf-8") as handle:
                match = re.fullmatch(r"equivalence exit (\d+) after (\d+) s\s*", handle.read())
            proof = "not understood" if not match else \
                ("equal" if match.group(1) == "0" else f"exit {match.group(1)}") + f" ({match.group(2)} s)"
        except OSError:
            match = None
            proof = "not run"
        passed = passed and not result["errors"] and bool(match) and match.group(1) == "0"
        rows.append([unit] + [str(result.get(key, "-")) for key in (
            "cells", "macros", "area", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "drc", "open_nets",
            "layout_s")] + [proof])
    widths = [max(len(row[i]) for row in rows + [list(header)]) for i in range(len(header))]
    for row in [list(header)] + rows:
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

    base = os.path.join("asap7", args.design, "base")
    results = os.path.join(args.work, "results", base)
    reports = os.path.join(args.work, "reports", base)
    logs = os.path.join(args.work, "logs", base)
    summary = {"design": args.design}
    errors = []

    try:
        status = re.fullmatch(r"layout exit (\d+) after (\d+) s\s*", read(args.status_file))
        if not status:
            raise Failure(f"{args.status_file} is not understood")
        summary["layout_s"] = int(status.group(2))
        if status.group(1) != "0":
            raise Failure(f"the layout run ended with exit {status.group(1)}")

        metrics = json.loads(read(os.path.join(logs, "6_report.json")))
        for key, name in (("finish__design__instance__count__stdcell", "cells"),
                          ("finish__design__instance__count__macros", "macros"),
                          ("finish__design__instance__area", "area"),
                          ("finish__design__instance__utilization", "utilization"),
                          ("finish__design__die__area", "die_area"),
                          ("finish__timing__drv__max_slew", "slew_violations"),
                          ("finish__timing__drv__max_cap", "cap_violations")):
            if key not in metrics:
                raise Failure(f"6_report.json has no {key}")
            summary[name] = metrics[key]

        for corner in CORNERS:
            for check in CHECKS:
                name = f"erf_{check}_{corner}"
                slack = worst_slack(os.path.join(reports, name + ".rpt"))
                failing = failing_endpoints(os.path.join(reports, name + "_failing.rpt"))
                summary[f"{check}_{corner}"] = slack
                if slack < 0 or failing:
                    errors.append(f"{check} at {corner}: worst slack {slack} ps, {failing} failing endpoints")

        nets = re.fullmatch(r"signal nets (\d+)\nnets without wires (\d+)\n(?:open \S+\n)*",
                            read(os.path.join(reports, "erf_nets.rpt")))
        if not nets:
            raise Failure("erf_nets.rpt is not understood")
        summary["nets"] = int(nets.group(1))
        summary["open_nets"] = int(nets.group(2))
        if summary["nets"] == 0 or summary["open_nets"]:
            errors.append(f"{summary['open_nets']} of {summary['nets']} signal nets are not routed")

        drc_report = read(os.path.join(reports, "5_route_drc.rpt"))
        summary["drc"] = route_violations(read(os.path.join(logs, "5_2_route.log")))
        if summary["drc"] or drc_report.strip():
            errors.append(f"{summary['drc']} router DRC violations")

        port_count, problems, exceptions = check_ports(results, set(args.clock))
        summary["ports"] = port_count
        errors.extend(problems)
        errors.extend(f"timing exception left in the routed design: {line}" for line in exceptions)
    except (Failure, ValueError) as failure:
        errors.append(str(failure))

    summary["errors"] = errors
    with open(os.path.join(os.path.dirname(args.status_file), "report.json"), "w", encoding="utf-8") as handle:
        json.dump(summary, handle, indent=1)

    figures = [f"{key} {summary[key]}" for key in summary if key not in ("design", "errors")]
    print(f"{args.design}: " + ", ".join(figures))
    for error in errors:
        print(f"{args.design}: {error}")
    print(f"pnr: {args.design} layout {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
