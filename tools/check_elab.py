#!/usr/bin/env python3
"""Judge one gatesyn lint run from its log and its run record."""

import argparse
import json
import re
import sys

MESSAGE = re.compile(r"^(ERROR|Warning|Note): \[([A-Z]+-[0-9]+)(?:/r[0-9]+)?\] (.*)$")


def problems_of(args):
    """What fails the run, and the notes to print."""
    with open(args.log, encoding="utf-8", errors="replace") as handle:
        lines = [line for line in handle.read().splitlines() if line.strip()]
    problems = [] if lines else ["empty log"]
    notes = []
    if lines and not any(re.match(r"^generated-by: gatesyn \S+", line) for line in lines):
        problems.append("no banner line, so the log is not from the expected tool")
    for line in lines:
        # A line we cannot read may be a finding, so it fails the run.
        message = MESSAGE.match(line)
        if message and message.group(1) == "Note":
            notes.append("%s %s" % message.group(2, 3))
        elif message:
            problems.append("%s %s: %s" % message.groups())
        elif not line.startswith("generated-by: gatesyn "):
            problems.append("unparsed line: %s" % line)

    with open(args.record, encoding="utf-8") as handle:
        record = json.load(handle)
    checks = {check.get("name"): check.get("state") for check in record.get("checks", [])}
    expected = {"schema": "run-record/0", "step": "lint", "end": "pass", "exit_code": args.status,
                "check ran": "pass", "check lint_rules": "pass"}
    found = dict(record, **{"check " + name: state for name, state in checks.items()})
    problems += ["record %s is %r, not %r" % (key, found.get(key), value) for key, value in expected.items()
                 if found.get(key) != value]
    problems += ["record reason %s: %s" % (r.get("code"), r.get("detail")) for r in record.get("reasons", [])]
    words = record.get("settings", {}).get("words", [])
    problems += ["run lacked %s" % word for word in ("lint", "--rules", "chip", "--no-latches") if word not in words]
    problems += ["exit status %d" % args.status] if args.status else []
    return problems, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()
    try:
        problems, notes = problems_of(args)
    except (OSError, ValueError, AttributeError) as error:
        problems, notes = ["no readable log or run record: %s" % error], []
    for line in ["note " + note for note in notes] + problems + ["FAILED" if problems else "clean"]:
        print("elab: %s %s" % (args.name, line))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
