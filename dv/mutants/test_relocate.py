#!/usr/bin/env python3
"""Check mutate.py relocate on a copy of the RTL in which rows' lines are moved, reformatted, repeated and deleted."""

import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def read_rows(table):
    with open(table, encoding="utf-8") as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#") and line.strip()]
    head = lines[0]
    return {fields[0]: dict(zip(head, fields)) for fields in lines[1:]}


def edit(root, path, change):
    full = os.path.join(root, path)
    with open(full, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines = change(lines)
    with open(full, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def main():
    failures = []
    work = tempfile.mkdtemp(prefix="erf-relocate-")
    try:
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
        shutil.copytree(os.path.join(ROOT, "dv", "mutants"), os.path.join(work, "dv", "mutants"))
        table = os.path.join(work, "dv", "mutants", "mutants.tsv")
        script = os.path.join(work, "dv", "mutants", "mutate.py")

        # start from a table whose every row is in place
        first = subprocess.run([sys.executable, script, "relocate", "--write"], capture_output=True, text=True)
        if first.returncode != 0:
            print(first.stdout + first.stderr)
            print("FAIL the table does not relocate cleanly before any edit")
            return 1
        rows = read_rows(table)
        picks = {}
        for row in rows.values():
            if row["status"] in ("line gone", "no build"):
                continue
            picks.setdefault(row["file"], []).append(row)
        files = [f for f in sorted(picks) if len(picks[f]) == 1]
        if len(files) < 4:
            print("FAIL fewer than four RTL files hold exactly one row, so the edits below cannot be made")
            return 1
        shifted, reformatted, repeated, deleted = (picks[f][0] for f in files[:4])
        moved = next((r for f in sorted(picks) for r in picks[f]
                      if r["file"] not in files[:4] and len([x for x in os.listdir(os.path.join(work, "rtl",
                                                                                            r["unit"]))
                                                              if x.endswith(".v")]) > 1), None)
        if moved is None:
            print("FAIL no row sits in a unit with two or more files")
            return 1
        others = sorted("rtl/%s/%s" % (moved["unit"], x) for x in os.listdir(os.path.join(work, "rtl", moved["unit"]))
                        if x.endswith(".v"))
        others = [f for f in others if f != moved["file"] and f not in files[:4]]
        if not others:
            print("FAIL the unit of %s has no other file to move its line into" % moved["id"])
            return 1
        target = others[0]

        # three lines in front of one row
        edit(work, shifted["file"], lambda lines: ["", "", ""] + lines)

        # one row's line reformatted in place
        def respace(lines):
            index = int(reformatted["line"]) - 1
            lines[index] = lines[index].replace(" ", "  ").replace("(", "( ")
            return lines
        edit(work, reformatted["file"], respace)

        # one row's line copied to the end of its file, and the file shifted by a line
        def repeat(lines):
            index = int(repeated["line"]) - 1
            return [""] + lines + [lines[index]]
        edit(work, repeated["file"], repeat)

        # one row's line deleted
        def delete(lines):
            index = int(deleted["line"]) - 1
            return lines[:index] + lines[index + 1:]
        edit(work, deleted["file"], delete)

        # one row's line taken into another file of its unit, as a module split does
        carried = []

        def cut(lines):
            index = int(moved["line"]) - 1
            carried.append(lines[index])
            return lines[:index] + lines[index + 1:]
        edit(work, moved["file"], cut)
        edit(work, target, lambda lines: lines[:1] + carried + lines[1:])

        result = subprocess.run([sys.executable, script, "relocate", "--write"], capture_output=True, text=True)
        print(result.stdout + result.stderr, end="")
        after = read_rows(table)

        def expect(condition, text):
            print("%s %s" % ("PASS" if condition else "FAIL", text))
            if not condition:
                failures.append(text)

        expect(result.returncode == 1, "relocate fails while a line is gone or repeated (exit %d)" % result.returncode)
        expect(after[shifted["id"]]["line"] == str(int(shifted["line"]) + 3)
               and after[shifted["id"]]["file"] == shifted["file"],
               "%s moves three lines down in %s" % (shifted["id"], shifted["file"]))
        expect(after[reformatted["id"]]["line"] == reformatted["line"] and after[reformatted["id"]]["status"] ==
               reformatted["status"], "%s stays in place after its line is respaced" % reformatted["id"])
        expect(after[repeated["id"]]["line"] == repeated["line"] and after[repeated["id"]]["status"] ==
               repeated["status"] and "%s ambiguous" % repeated["id"] in result.stdout,
               "%s is reported as ambiguous and left as it was" % repeated["id"])
        expect(after[deleted["id"]]["status"] == "line gone" and "%s gone" % deleted["id"] in result.stdout,
               "%s is marked line gone" % deleted["id"])
        expect(after[moved["id"]]["file"] == target and after[moved["id"]]["line"] == "2",
               "%s moves from %s to %s:2" % (moved["id"], moved["file"], target))
        untouched = [i for i in rows if i not in (shifted["id"], reformatted["id"], repeated["id"], deleted["id"],
                                                  moved["id"])]
        changed = [i for i in untouched if after[i] != rows[i] and after[i]["file"] not in (shifted["file"],
                                                                                           repeated["file"],
                                                                                           deleted["file"],
                                                                                           moved["file"], target)]
        expect(not changed, "rows in files that were not edited keep their place (%s)" % (", ".join(changed) or
                                                                                          "none moved"))

        again = subprocess.run([sys.executable, script, "run", "--ids", repeated["id"]], capture_output=True,
                               text=True)
        expect(again.returncode != 0 and "ambiguous" in again.stdout,
               "run refuses %s while its line is repeated" % repeated["id"])
    finally:
        shutil.rmtree(work, ignore_errors=True)
    print("relocate test: %s" % ("passed" if not failures else "%d failures" % len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
