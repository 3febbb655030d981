#!/usr/bin/env python3
"""Judge one gatesyn lint run from its log and its run record."""

import argparse
import json
import re
import sys

BANNER = re.compile(r"^generated-by: gatesyn \S+")
MESSAGE = re.compile(r"^(ERROR|Warning|Note): \[([A-Z]+-[0-9]+(?:/r[0-9]+)?)\] (.*)$")

# Warning codes that are not findings, each with its reason. None so far.
ALLOWED_WARNINGS = {}

REQUIRED_WORDS = ["lint", "--rules", "chip", "--no-latches"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()

    problems = []
    notes = []

    # log
    try:
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        lines = []
        problems.append(f"no log: {error}")
    if not lines:
        problems.append("empty log")
    banner_seen = False
    for line in lines:
        if not line.strip():
            continue
        if BANNER.match(line):
            banner_seen = True
            continue
        # A line we cannot read may be a finding, so it fails the run.
        match = MESSAGE.match(line)
        if not match:
            problems.append(f"unparsed line: {line}")
            continue
        level, code, text = match.groups()
        if level == "Note":
            notes.append(f"{code} {text}")
        elif level == "Warning" and code.split("/")[0] in ALLOWED_WARNINGS:
            notes.append(f"{code} (allowed: {ALLOWED_WARNINGS[code.split('/')[0]]}) {text}")
        else:
            problems.append(f"{level} {code}: {text}")
    if lines and not banner_seen:
        problems.append("no banner line, so the log is not from the expected tool")

    # run record
    record = None
    try:
        with open(args.record, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        problems.append(f"no readable run record: {error}")
    if record is not None:
        if record.get("schema") != "run-record/0":
            problems.append(f"unknown record schema {record.get('schema')!r}")
        if record.get("step") != "lint":
            problems.append(f"record is of step {record.get('step')!r}, not lint")
        if record.get("end") != "pass":
            problems.append(f"record ends {record.get('end')!r} ({record.get('native')})")
        if record.get("exit_code") != args.status:
            problems.append(f"record exit code {record.get('exit_code')} differs from exit status {args.status}")
        for reason in record.get("reasons", []):
            problems.append(f"record reason {reason.get('code')}: {reason.get('detail')}")
        checks = {check.get("name"): check.get("state") for check in record.get("checks", [])}
        for name in ("ran", "lint_rules"):
            if checks.get(name) != "pass":
                problems.append(f"record check {name} is {checks.get(name)!r}")
        words = record.get("settings", {}).get("words", [])
        for word in REQUIRED_WORDS:
            if word not in words:
                problems.append(f"run lacked {word}")
    if args.status != 0:
        problems.append(f"exit status {args.status}")

    for note in notes:
        print(f"elab: {args.name} note {note}")
    if problems:
        for problem in problems:
            print(f"elab: {args.name} {problem}")
        print(f"elab: {args.name} FAILED")
        return 1
    print(f"elab: {args.name} clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
