#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, run them against their tests, and prove survivors with eqy."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
TEST_MAP = os.path.join(ROOT, "dv", "mutants", "tests.map")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "draw"]
SETTLED = {"equivalent", "waived"}
OUT_OF_TABLE = {"line gone", "no build"}
WAIVER_LIMIT = 2

# statement lines
DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|endmodule|function|"
    r"endfunction|task|endtask|generate|endgenerate|initial|always|end|begin|else\s*begin|default\s*:|`)\b"
)
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(|^case[xz]?\s*\(")
ASSIGNMENT = re.compile(r"^(assign\s+)?[A-Za-z_][\w.]*(\s*\[[^;]*?\])*\s*(<=|=)(?!=)")
CASE_ARM = re.compile(r"^[\w']+(\s*,\s*[\w']+)*\s*:\s*(?!begin)([A-Za-z_].*)$")
RESET_IF = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!?\s*(rst|rst_n|rst_por|reset)\b[^)]*\)")
TOKEN = re.compile(
    r"\s*(?:(?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*)"
    r"|(?P<name>[A-Za-z_$][\w$]*)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|[-+*/%<>!~&|^?:=(){}\[\],;.@#]))"
)

# control or data, by the words of the target's name
CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "done", "full", "empty", "count", "cnt", "ptr", "pointer", "grant", "mask",
    "req", "request", "ack", "enable", "en", "last", "first", "found", "any", "start", "stop", "abort", "err",
    "error", "flag", "pending", "active", "hit", "sel", "select", "phase", "iter", "layer", "step", "mode", "credit",
    "budget", "deadline", "timer", "cycle", "cycles", "stall", "stalls", "wait", "quarantine", "guard", "owed",
    "lock", "fire", "irq", "head", "tail", "tag", "gen", "we", "ce", "read", "write", "push", "pop", "retry",
    "accept", "live", "kill", "commit", "ok", "allow", "clear", "load", "hold", "idle", "run", "need", "owner",
}
DATA_WORDS = {
    "addr", "address", "data", "wdata", "rdata", "word", "words", "llr", "bin", "bins", "sum", "value", "payload",
    "crc", "syndrome", "hist", "offset", "shift", "sign", "min", "magnitude",
}
SWAPS = {"==": ("eq", "!="), "!=": ("eq", "=="), "&&": ("logic", "||"), "||": ("logic", "&&"),
         "<": ("relation", "<="), "<=": ("relation", "<"), ">": ("relation", ">="), ">=": ("relation", ">"),
         "&": ("bitwise", "|"), "|": ("bitwise", "&"), "+": ("arith", "-"), "-": ("arith", "+")}


def squeeze(text):
    return re.sub(r"\s+", "", text)


def read_lines(path):
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        return handle.read().split("\n")


def code_lines(lines):
    """The lines with their comments blanked."""
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group()), "\n".join(lines), flags=re.S)
    return [re.sub(r"//.*", "", line).rstrip() for line in text.split("\n")]


def flip_number(text):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if not match:
        return str(int(text.replace("_", "")) ^ 1) if re.fullmatch(r"\d[\d_]*", text) else None
    width, signed, base, digits = match.groups()
    digits = digits.replace("_", "")
    value = int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]) ^ 1
    body = {"b": format(value, "b").rjust(len(digits), "0"), "o": format(value, "o"), "d": str(value),
            "h": format(value, "x" if digits.islower() else "X")}[base.lower()]
    return "%s'%s%s%s" % (width, signed, base, body)


def mutations(code, is_condition):
    """Every one-token fault of a statement, as (operator, start, end, replacement)."""
    toks = []
    position = 0
    while code[position:].strip():
        match = TOKEN.match(code, position)
        if not match or match.end() == position:
            return []
        toks.append((match.lastgroup, match.group(match.lastgroup), match.start(match.lastgroup), match.end()))
        position = match.end()

    # replication counts, as in {(A - B) {1'b0}}, are left alone
    counts = set()
    for index, token in enumerate(toks):
        depth = 0
        for inner in range(index + 1, len(toks) if token[1] == "{" else 0):
            text = toks[inner][1]
            if depth == 0 and text in ("{", ",", "}"):
                if text == "{":
                    counts.update(range(index + 1, inner))
                break
            depth += (text in ("(", "[", "{")) - (text in (")", "]", "}"))

    found = []
    bracket = paren = 0
    assigned = is_condition
    for index, (kind, text, start, end) in enumerate(toks):
        before = toks[index - 1] if index else None
        after = toks[index + 1] if index + 1 < len(toks) else None
        operand_before = before is not None and (before[0] in ("name", "number") or before[1] in (")", "]", "}"))
        bracket += (text == "[") - (text == "]")
        paren += (text == "(") - (text == ")")
        if bracket or text == "]" or index in counts:
            continue
        if kind == "op" and text in ("<=", "=") and not assigned and paren == 0:
            assigned = True
        elif not assigned:
            continue
        elif kind == "number" and not (after and after[1] == "{") and flip_number(text) is not None:
            found.append(("const", start, end, flip_number(text)))
        elif kind == "op" and text in SWAPS and (operand_before or text not in ("&", "|", "+", "-")):
            found.append((SWAPS[text][0], start, end, SWAPS[text][1]))
        elif kind == "op" and text in ("~", "!") and not operand_before:
            found.append(("invert", start, end, ""))
    return found


def statement(code):
    """'condition', 'assignment' or None, and the target name of an assignment."""
    text = code.strip()
    if not text or re.match(r"^for\b", text):
        return None, ""
    if CONDITION.match(text):
        # generate branches and conditions on parameters alone shape the design, not its logic
        depth = 0
        for end, character in enumerate(text):
            depth += (character == "(") - (character == ")")
            if character == ")" and depth == 0:
                break
        constant_free = re.sub(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+", "", text[text.find("(") + 1:end])
        if re.search(r"\bbegin\s*:\s*g_\w+$", text) or not re.search(r"\b[a-z_][a-z0-9_]*\b", constant_free):
            return None, ""
        return "condition", ""
    if DECLARATION.match(text):
        return None, ""
    arm = CASE_ARM.match(text)
    text = arm.group(2) if arm else text
    if not (ASSIGNMENT.match(text) and text.endswith(";")):
        return None, ""
    return "assignment", re.match(r"(?:assign\s+)?([A-Za-z_][\w.]*)", text).group(1).split(".")[-1]


def candidates(path):
    """(line number, text, kind, faults) of every statement line of one RTL file that offers a fault."""
    lines = read_lines(path)
    result = []
    reset_indent = None
    in_initial = False
    for number, (text, code) in enumerate(zip(lines, code_lines(lines)), start=1):
        stripped = code.strip()
        indent = len(code) - len(code.lstrip())
        in_initial = in_initial or re.match(r"initial\b", stripped) is not None
        if in_initial:
            in_initial = not (indent <= 2 and stripped.startswith("end"))
            continue
        if RESET_IF.match(stripped):
            reset_indent = indent
            continue
        if reset_indent is not None and stripped and indent <= reset_indent:
            reset_indent = None
        kind, target = statement(code)
        if kind is None or "$" in stripped:
            continue
        faults = mutations(code, kind == "condition")
        if reset_indent is not None:
            faults = [("reset", s, e, r) for (op, s, e, r) in faults if op == "const"]
        if not faults:
            continue
        words = set(target.lower().split("_"))
        control = kind == "condition" or reset_indent is not None or (bool(words & CONTROL_WORDS)
                                                                      and not words & DATA_WORDS)
        result.append((number, text, "control" if control else "data", faults))
    return result


# table and test map

def read_table(path):
    with open(path, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle]
    head = [line for line in lines if line.startswith("#")]
    body = [line.split("\t") for line in lines if line.strip() and not line.startswith("#")]
    if not body or body[0] != COLUMNS or any(len(fields) != len(COLUMNS) for fields in body):
        sys.exit("mutants: %s needs the column line %s and rows of %d fields" % (path, " ".join(COLUMNS),
                                                                                  len(COLUMNS)))
    return head, [dict(zip(COLUMNS, fields)) for fields in body[1:]]


def write_table(path, head, rows):
    with open(path + ".new", "w", encoding="utf-8") as handle:
        for line in head + ["\t".join(COLUMNS)] + ["\t".join(str(row[c]) for c in COLUMNS) for row in rows]:
            handle.write(line + "\n")
    os.replace(path + ".new", path)


def tests_for(path):
    with open(TEST_MAP, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and fnmatch.fnmatch(path, words[0]):
                return words[1:]
    return []


def unit_files(unit, suffixes=(".v",)):
    folder = os.path.join(ROOT, "rtl", unit)
    if not os.path.isdir(folder):
        sys.exit("mutants: there is no folder rtl/%s" % unit)
    return ["rtl/%s/%s" % (unit, name) for name in sorted(os.listdir(folder)) if name.endswith(suffixes)]


# draws

def shuffled(items, seed, purpose):
    """The items in the order that shuf gives, fed by a SHA-256 stream of the seed so that a draw repeats."""
    os.makedirs(WORK, exist_ok=True)
    name = hashlib.sha256(("%s/%s" % (seed, purpose)).encode()).hexdigest()[:16]
    source = os.path.join(WORK, "random-%s.bin" % name)
    with open(source, "wb") as handle:
        for counter in range((64 * len(items) + 4096 + 31) // 32):
            handle.write(hashlib.sha256(("%s/%s/%d" % (seed, purpose, counter)).encode()).digest())
    result = subprocess.run(["shuf", "--random-source=" + source], input="".join(i + "\n" for i in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def draw(args):
    head, rows = read_table(args.table)
    files = [f for unit in args.units.split(",") if unit for f in unit_files(unit)]
    missing = [f for f in files if not tests_for(f)]
    if not files or missing or args.count < 1:
        sys.exit("mutants: draw needs a count and units whose files all have a test in %s (none for: %s)" % (
            os.path.relpath(TEST_MAP, ROOT), ", ".join(missing) or "-"))
    pool = {"%s:%d" % (f, c[0]): (f,) + c for f in files for c in candidates(f)}
    order = shuffled(sorted(pool, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))), args.seed, "lines")

    taken = {(row["file"], row["old"]) for row in rows}
    quota = {"control": args.count - args.count // 2, "data": args.count // 2}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for key in order:
        path, number, text, kind, faults = pool[key]
        if quota[kind] == 0 or (path, text.strip()) in taken:
            continue
        operator, start, end, replacement = faults[int(shuffled([str(i) for i in range(len(faults))], args.seed,
                                                                key)[0])]
        added.append({"id": "M%03d" % next_id, "unit": path.split("/")[1], "file": path, "line": number,
                      "kind": kind, "operator": operator, "old": text.strip(),
                      "new": (text[:start] + replacement + text[end:]).strip(), "test": ",".join(tests_for(path)),
                      "status": "not run", "draw": args.seed})
        taken.add((path, text.strip()))
        quota[kind] -= 1
        next_id += 1
    write_table(args.table, head, rows + added)
    for row in added:
        print("%s %s %s:%s %s %s" % (row["id"], row["kind"], row["file"], row["line"], row["operator"], row["test"]))
    print("mutants: %d rows added to %s" % (len(added), os.path.relpath(args.table, ROOT)))
    if any(quota.values()):
        print("mutants: the units are %d control and %d data lines short" % (quota["control"], quota["data"]))
        return 1
    return 0


# runs

def locate(row):
    """Places of the row's old text: the match nearest its recorded line in its own file, else every match in the
    unit's other files."""
    def hits(path):
        return [i for i, text in enumerate(read_lines(path)) if squeeze(text) == squeeze(row["old"])]
    if os.path.exists(os.path.join(ROOT, row["file"])) and hits(row["file"]):
        return [(row["file"], min(hits(row["file"]), key=lambda i: abs(i + 1 - int(row["line"]))))]
    return [(f, i) for f in unit_files(row["unit"], (".v", ".vh")) if f != row["file"] for i in hits(f)]


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    # Only the tracked files are copied. Runs of other targets leave compiler scratch files in the tree for a moment,
    # and a walk of the whole tree fails when one of them goes away under it.
    listed = subprocess.run(["git", "-C", ROOT, "ls-files", "-z", "--cached"], capture_output=True, check=True).stdout
    for name in sorted(set(filter(None, os.fsdecode(listed).split("\0")))):
        source, target = os.path.join(ROOT, name), os.path.join(destination, name)
        if not os.path.lexists(source):
            continue
        os.makedirs(os.path.dirname(target), exist_ok=True)
        if os.path.islink(source):
            os.symlink(os.readlink(source), target)
        else:
            shutil.copy2(source, target)


def run_test(folder, test, limit):
    """The result lines of make test-TEST in a copy, and the seconds it took."""
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "-C", folder, "--no-print-directory", "-j1", "test-" + test]
    started = time.time()
    output = subprocess.run(command + (["SIM_TIMEOUT_OVERRIDE=%d" % limit] if limit else []), env=environment,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True).stdout
    results_dir = os.path.join(folder, "build", "test", test)
    results = []
    for name in sorted(os.listdir(results_dir)) if os.path.isdir(results_dir) else []:
        if name.endswith(".result"):
            with open(os.path.join(results_dir, name), encoding="utf-8") as handle:
                results.append(handle.read().strip() or "FAIL %s: empty %s" % (test, name))
    if not results:
        results = ["ERROR %s: no result, make said: %s" % (test, (output.strip().splitlines() or ["nothing"])[-1])]
    return results, time.time() - started


def judge(results):
    """The verdict of one mutant from the result lines of its runs, with the line that decided it."""
    for verdict, pattern in (("no build", r": build error"),
                             ("killed", r"^FAIL .*: (simulator exit 1 |TEST FAILED|no TEST PASSED line)"),
                             ("time-out", r": time-out$"), ("error", r"^(?!PASS )")):
        decisive = [line for line in results if re.search(pattern, line)]
        if decisive:
            return verdict, decisive[0]
    return "survived", "%d runs passed" % len(results)


def run_mutant(row, baseline, keep):
    places = locate(row)
    if len(places) != 1:
        return ("error", "the line is in %d other files of the unit" % len(places), None) if places else \
            ("line gone", "no file of rtl/%s holds the line" % row["unit"], None)
    path, index = found = places[0]
    for test in row["test"].split(","):
        if baseline[test][0] != "passed":
            return "error", "%s fails without the mutant: %s" % (test, baseline[test][1]), found
    folder = os.path.join(WORK, row["id"])
    copy_tree(folder)
    lines = read_lines(path)
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    with open(os.path.join(folder, path), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    results = []
    for test in row["test"].split(","):
        results += run_test(folder, test, max(120, int(10 * baseline[test][2])))[0]
        if judge(results)[0] in ("killed", "no build"):
            break
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return judge(results) + (found,)


def uncommitted(chosen):
    """Why the chosen rows may not run: rows that differ from the committed table, or no committed table."""
    shown = subprocess.run(["git", "-C", ROOT, "show", "HEAD:dv/mutants/mutants.tsv"], capture_output=True, text=True)
    if shown.returncode != 0:
        return "git shows no committed table (%s)" % shown.stderr.strip()[:160]
    known = {tuple(line.split("\t")[i] for i in (0, 1, 6, 7, 8)) for line in shown.stdout.splitlines()
             if len(line.split("\t")) == len(COLUMNS)}
    fresh = [r["id"] for r in chosen if (r["id"], r["unit"], r["old"], r["new"], r["test"]) not in known]
    return "%s not in the committed table, which must come before any run" % ", ".join(fresh) if fresh else ""


def run(args):
    head, rows = read_table(args.table)
    units = set(filter(None, (args.units or "").split(",")))
    ids = set(filter(None, (args.ids or "").split(",")))
    chosen = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    waived = [r["id"] for r in rows if r["status"] == "waived"]
    refusal = uncommitted(chosen) if args.table == TABLE else ""
    if not chosen:
        refusal = "no row fits"
    elif len(waived) > WAIVER_LIMIT:
        refusal = "%s are waived, more than %d" % (", ".join(waived), WAIVER_LIMIT)
    if refusal:
        print("mutants: nothing was run, because %s" % refusal)
        return 1
    for row in chosen:
        if row["status"] in SETTLED | OUT_OF_TABLE:
            print("%s %-9s %s:%s, %s" % (row["id"], row["status"], row["file"], row["line"],
                                         "settled" if row["status"] in SETTLED else "out of the table"))
    pending = [r for r in chosen if r["status"] not in SETTLED | OUT_OF_TABLE]

    # The unchanged design must pass each test first. Every test gets a copy of its own, because the top-level
    # tests write their case files into the build folder.
    def run_baseline(test):
        folder = os.path.join(WORK, "baseline-" + test)
        copy_tree(folder)
        results, seconds = run_test(folder, test, None)
        shutil.rmtree(folder, ignore_errors=True)
        failed = [line for line in results if not line.startswith("PASS ")]
        return ("failed" if failed else "passed", "; ".join(failed)[:200], seconds)

    tests = sorted({t for r in pending for t in r["test"].split(",")})
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baseline = dict(zip(tests, pool.map(run_baseline, tests)))
        for test in tests:
            print("baseline %s: %s in %.0f s" % (test, baseline[test][0], baseline[test][2]))
        futures = {pool.submit(run_mutant, row, baseline, args.keep): row for row in pending}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, detail, found = future.result()
            verdicts[row["id"]] = verdict
            moved = ""
            if found and found != (row["file"], int(row["line"]) - 1):
                moved = " (now %s:%d)" % (found[0], found[1] + 1)
            print("%s %-9s %s:%s%s %s -> %s | %s" % (row["id"], verdict, row["file"], row["line"], moved, row["old"],
                                                     row["new"], detail))
            if args.record:
                row["status"] = verdict
                if found:
                    row["file"], row["line"] = found[0], str(found[1] + 1)
    if args.record:
        write_table(args.table, head, rows)

    counts = {}
    for verdict in verdicts.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: %d rows, %s, %d settled or out of the table" % (
        len(chosen), ", ".join("%d %s" % (n, v) for v, n in sorted(counts.items())) or "none run",
        len(chosen) - len(pending)))
    return 0 if all(v == "killed" for v in verdicts.values()) else 1


# equivalence

def design_read(folder, top, params, blackboxes, unit, wrapper=None):
    flist = "rtl/hd/erf_hd.f" if unit == "hd" else "rtl/erf.f"
    files = subprocess.run([sys.executable, os.path.join(ROOT, "tools", "flist.py"), flist], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    includes = " ".join("-I %s" % os.path.join(folder, d) for d in sorted({os.path.dirname(f) for f in files}))
    sources = " ".join(os.path.join(folder, f) for f in files)
    # A black box is turned inside out: its inputs become outputs of the module, which are compared, and its
    # outputs become inputs, which both designs share. The population counts unroll past slang's default limit.
    boxes = "".join(" --blackboxed-module %s" % name for name in blackboxes)
    evert = "expose -evert %s\n" % " ".join("t:%s" % name for name in blackboxes) if blackboxes else ""
    if wrapper:
        return "read_slang --unroll-limit 100000 %s%s --top erf_mutant_reset %s %s\n" \
            "prep -top erf_mutant_reset\nflatten\n%smemory_map\nopt -fast\n" % (includes, boxes, sources, wrapper,
                                                                                evert)
    return "read_slang --unroll-limit 100000 %s %s%s --top %s %s\nprep -top %s\n%smemory_map\nopt -fast\n" % (
        includes, " ".join("-G %s" % p for p in params), boxes, top, sources, top, evert)


def yosys_json(script, path):
    subprocess.run(["yosys", "-q", "-p", script + "write_json %s" % path], check=True,
                   env=dict(os.environ, TMPDIR="/tmp"))
    with open(path, encoding="utf-8") as handle:
        return json.load(handle)


def reset_wrappers(folder, top, params, blackboxes, unit):
    """Wrappers that hold the module's reset in the first cycle, so the proof starts from reset, one for each side.
    The ports are read once, from the reference, since the mutant changes no port."""
    # The black boxes only shorten the read here, so they are not turned inside out.
    script = design_read(ROOT, top, params, blackboxes, unit).replace("expose -evert", "# expose -evert")
    ports = yosys_json(script, os.path.join(folder, "ports.json"))["modules"][top]["ports"]
    return {side: reset_wrapper(folder, top, params, ports, side) for side in ("gold", "gate")}


def reset_wrapper(folder, top, params, ports, side):
    """The power-on flag is named after the side, so eqy never matches the two flags and each stays in its
    partitions."""
    flag = "power_on_" + side
    lines = ["module erf_mutant_reset (", ",\n".join("    " + name for name in ports), ");"]
    for name, port in ports.items():
        width = "[%d:0] " % (len(port["bits"]) - 1) if len(port["bits"]) > 1 else ""
        lines.append("  %s wire %s%s;" % (port["direction"], width, name))
        if port["direction"] == "output":
            lines.append("  wire %s%s_%s;" % (width, name, side))

    # Outputs read zero in the power-on cycle, which is a reset cycle and compares nothing.
    lines += ["  reg %s = 1'b1;" % flag, "  always @(posedge clk) %s <= 1'b0;" % flag]
    lines += ["  assign %s = %s ? 0 : %s_%s;" % (name, flag, name, side)
              for name, port in ports.items() if port["direction"] == "output"]
    lines += ["  %s #(%s) u_dut (" % (top, ", ".join(".%s(%s)" % tuple(p.split("=", 1)) for p in params)),
              ",\n".join("      .%s(%s)" % (name, "rst || " + flag if name == "rst" else
                                            name + "_" + side if port["direction"] == "output" else name)
                          for name, port in ports.items()),
              "  );", "endmodule", ""]
    path = os.path.join(folder, side + "_reset.v")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return path


def reset_values(folder, script, names):
    """Init values equal to each side's own reset values for the unmatched registers, which would otherwise start
    apart on the two sides and differ in the power-on cycle. Unmatched nets that are not registers need none."""
    module = yosys_json(script, os.path.join(folder, "reset_values.json"))["modules"]["erf_mutant_reset"]
    lines = ""
    for name in names:
        if name not in module["netnames"]:
            sys.exit("mutants: the wrapped design has no net %s" % name)
        bits = module["netnames"][name]["bits"]
        registers = [cell for cell in module["cells"].values()
                     if cell["type"].startswith("$sdff") and cell["connections"]["Q"] == bits]
        if len(registers) > 1:
            sys.exit("mutants: %s is more than one register" % name)
        if registers:
            value = registers[0]["parameters"]["SRST_VALUE"]
            lines += "setattr -set init %d'b%s erf_mutant_reset/w:%s\n" % (len(value), value, name)

    # Registers without a reset start at zero on both sides.
    return lines + "setundef -zero -init\n", [name for name, net in module["netnames"].items() if len(net["bits"]) > 1]


def prove(args):
    head, rows = read_table(args.table)
    chosen = [r for r in rows if r["id"] in args.ids.split(",")]
    if not chosen:
        print("mutants: no row has the ids %s, so nothing was proved" % args.ids)
        return 1
    proved = []
    for row in chosen:
        places = locate(row)
        if len(places) != 1:
            print("%s is in %d places, so nothing was proved" % (row["id"], len(places)))
            continue
        path, index = places[0]
        folder = os.path.join(WORK, row["id"] + "-eqy")
        copy_tree(os.path.join(folder, "gate"))
        lines = read_lines(path)
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
        with open(os.path.join(folder, "gate", path), "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        top = args.top or re.search(r"^\s*module\s+(\w+)", "\n".join(code_lines(read_lines(path))), re.M).group(1)
        homes = [f for f in unit_files(row["unit"]) if re.search(r"^\s*module\s+%s\b" % top,
                                                                 "\n".join(code_lines(read_lines(f))), re.M)]
        if len(homes) != 1:
            sys.exit("mutants: the module %s is defined in %d files of rtl/%s" % (top, len(homes), row["unit"]))
        source = "\n".join(code_lines(read_lines(homes[0])))
        match = ""
        if args.ports_only:
            # only ports and registers are matched, for a fault that changes internal nets alone
            ports = re.search(r"^\s*module\s+\w+\s*(?:#\s*\(.*?\)\s*)?\((.*?)\);", source, re.M | re.S).group(1)
            match = "\n[match *]\nnodefault\n%s\ngold-match /.*_reg.*/\n" % "\n".join(
                "gold-match %s" % name for name in re.findall(r"\b([A-Za-z_]\w*)\b", ports) + args.match)
        wrappers = reset_wrappers(folder, top, args.params, args.blackbox, row["unit"]) if args.from_reset else {}
        gold_read = design_read(ROOT, top, args.params, args.blackbox, row["unit"], wrappers.get("gold"))
        gate_read = design_read(os.path.join(folder, "gate"), top, args.params, args.blackbox, row["unit"],
                                wrappers.get("gate"))
        strategy = "[strategy sat]\nuse sat\ndepth %d\n" % args.depth
        collect = "\n[collect *]\ngroup *\n" if args.whole else ""
        if args.from_reset:
            # Both sides start from reset. The reset net and the named registers stay unmatched, so each side keeps
            # its own copy, starting at its own reset value, and PDR proves the copies together.
            unmatched = ["u_dut." + name for name in args.unmatch]
            gold_init, buses = reset_values(folder, gold_read, unmatched)
            gate_init = reset_values(folder, gate_read, unmatched)[0]
            gold_read += gold_init
            gate_read += gate_init
            match = "\n[match *]\n%s%s" % ("".join("gold-nomatch %s\n" % name for name in ["u_dut.rst"] + unmatched),
                                           match.replace("\n[match *]\n", "", 1))

            # Each bus is one partition, not one per bit, because every partition starts a proof of its own. The SAT
            # strategy is left out, because it passed a partition that fails from a chosen state: its induction
            # starts from undefined values, and the miter accepts any value where the reference is undefined.
            if not args.whole:
                collect = "\n[collect *]\n%s" % "".join("group /^%s$/\n" % re.escape(name) for name in buses)
            strategy = "[strategy pdr]\nuse sby\nengine abc pdr\nxprop off\ndepth %d\n" % args.depth
        config = os.path.join(folder, "mutant.eqy")
        with open(config, "w", encoding="utf-8") as handle:
            handle.write("[gold]\n%s\n[gate]\n%s%s%s\n%s" % (gold_read, gate_read, match, collect, strategy))
        result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(folder, "work"), config],
                                capture_output=True, text=True, env=dict(os.environ, TMPDIR="/tmp"))
        with open(os.path.join(folder, "eqy.log"), "w", encoding="utf-8") as handle:
            handle.write(result.stdout + result.stderr)
        passed = result.returncode == 0 and "Successfully proved" in result.stdout
        print("%s %s (eqy exit %d, log in %s)" % (row["id"], "equivalent" if passed else "not proved",
                                                   result.returncode, os.path.relpath(folder, ROOT)))
        if passed:
            proved.append(row["id"])
            row["status"] = "equivalent"
    if args.record:
        write_table(args.table, head, rows)
    return 0 if len(proved) == len(chosen) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    parse_draw = commands.add_parser("draw", help="add rows drawn with shuf")
    parse_draw.add_argument("--units", required=True, help="comma-separated folders under rtl/")
    parse_draw.add_argument("--count", type=int, required=True)
    parse_draw.add_argument("--seed", required=True, help="text from which shuf's random source is made")
    parse_run = commands.add_parser("run", help="run rows against their tests")
    parse_run.add_argument("--units", help="comma-separated units, all rows if left out")
    parse_run.add_argument("--ids", help="comma-separated row ids")
    parse_run.add_argument("--jobs", type=int, default=1)
    parse_run.add_argument("--record", action="store_true", help="write verdicts and moved lines into the table")
    parse_run.add_argument("--keep", action="store_true", help="keep each mutant's copy under build/mutants")
    parse_prove = commands.add_parser("prove", help="prove rows equivalent to the design with eqy")
    parse_prove.add_argument("--ids", required=True, help="comma-separated row ids")
    parse_prove.add_argument("--params", nargs="*", default=[], help="parameters of the module, as NAME=VALUE")
    parse_prove.add_argument("--blackbox", nargs="*", default=[],
                             help="modules kept as black boxes, whose outputs are then free in both designs")
    parse_prove.add_argument("--match", nargs="*", default=[],
                             help="further names or /regexes/ matched with --ports-only, such as black-box ports")
    parse_prove.add_argument("--depth", type=int, default=20, help="induction depth of each partition")
    parse_prove.add_argument("--jobs", type=int, default=1)
    parse_prove.add_argument("--whole", action="store_true", help="prove the module as one partition")
    parse_prove.add_argument("--ports-only", action="store_true", help="match only ports and registers")
    parse_prove.add_argument("--top", help="an enclosing module to prove instead of the row's own module")
    parse_prove.add_argument("--from-reset", action="store_true",
                             help="start both sides from reset and prove with PDR, for a fault that reset hides")
    parse_prove.add_argument("--unmatch", nargs="*", default=[],
                             help="registers and nets that --from-reset leaves unmatched, as paths below the module")
    parse_prove.add_argument("--record", action="store_true", help="write equivalent into the status column")
    args = parser.parse_args()
    args.table = os.path.abspath(args.table)
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
