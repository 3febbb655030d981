#!/usr/bin/env python3
"""Target sets of the hard decoder and their report (make hd-targets)."""

import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from erf_model import bp, encode, hd, hd_channel  # noqa: E402
from erf_model import hd_stream as st  # noqa: E402
from hd_cases import Builder, write_lines  # noqa: E402

Z = 256
BP_LIMIT = 50

# set name: raw bit error rate, and whether the input streams or waits for every earlier packet to leave
SETS = {
    "r0": (0.0, "streaming"),
    "r1": (0.001, "streaming"),
    "r2": (0.002, "spaced"),
    "r3": (0.003, "spaced"),
    "r4": (0.004, "spaced"),
    "r5": (0.005, "spaced"),
    "r6": (0.006, "spaced"),
}

LINE_RATE_MIN = 99.0
CORRECTION_MIN = 99.0
CORRECTION_SET = "r2"
LATENCY_BASE = 32
LATENCY_PER_ITERATION = 36


def seeds_of(name, count):
    # The error-free set sends the codewords of the 1e-3 set without their errors.
    rate = SETS[name][0] or 0.001
    return list(hd_channel.TARGET_SEEDS[rate])[:count]


def write_set(name, count, out):
    rate = SETS[name][0]
    builder = Builder(Z, 900 + int(name[1:]))
    builder.load(cap=hd.ITER_CAP)
    sent = []
    for seed in seeds_of(name, count):
        received, word = hd_channel.frame(Z, seed, rate)
        builder.packet(received)
        sent.append((seed, received, word))
    builder.check()
    block, stimulus, expected, summary = st.run(Z, builder.actions)
    if len(block.outputs) != len(sent):
        raise SystemExit(f"{name}: {len(sent)} packets in, {len(block.outputs)} out of the model")

    code = encode.encoder(Z).code
    frames = []
    for (seed, received, word), packet in zip(sent, block.outputs):
        record = packet.record
        good = record.outcome in (hd.CLEAN, hd.CORRECTED) and (packet.info == word[:packet.info.size]).all()
        frame = {"seed": seed, "outcome": hd.OUTCOME_NAMES[record.outcome], "iterations": record.iterations,
                 "decoded": bool(good)}
        if rate > 0:
            llr = np.log((1.0 - rate) / rate) * (1.0 - 2.0 * received.astype(np.float64))
            result = bp.decode(code, llr, limit=BP_LIMIT)
            frame["bp_decoded"] = bool(result.converged and (result.decisions == word).all())
            frame["bp_iterations"] = result.iterations
        frames.append(frame)

    folder = os.path.join(out, name)
    os.makedirs(folder, exist_ok=True)
    write_lines(os.path.join(folder, "stimulus.txt"), [f"circ {Z}"] + stimulus)
    write_lines(os.path.join(folder, "expected.txt"), expected)
    write_lines(os.path.join(folder, "summary.txt"), summary)
    with open(os.path.join(folder, "frames.json"), "w") as handle:
        json.dump({"rate": rate, "timing": SETS[name][1], "frames": frames}, handle)
    print(f"{name}: {len(frames)} codewords at {rate:g}, {sum(f['decoded'] for f in frames)} decoded by the model")


def read_timing(path):
    line = None
    packets = []
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words[0] == "line":
                line = (int(words[1]), int(words[2]))
            elif words[0] == "packet":
                packets.append(tuple(int(w) for w in words[2:5]))
    return line, packets


def passed(path):
    try:
        with open(path) as handle:
            return handle.read().startswith("PASS")
    except OSError:
        return False


def table(headers, rows):
    widths = [max(len(str(c)) for c in column) for column in zip(headers, *rows)]
    lines = ["  ".join(str(c).rjust(w) for c, w in zip(headers, widths))]
    lines.append("  ".join("-" * w for w in widths))
    lines += ["  ".join(str(c).rjust(w) for c, w in zip(row, widths)) for row in rows]
    return lines


def verdict(ok):
    return "met" if ok else "MISSED"


def report(cases, runs, names):
    lines = []
    status = 0
    sets = {}
    for name in names:
        with open(os.path.join(cases, name, "frames.json")) as handle:
            sets[name] = json.load(handle)
        result = os.path.join(runs, f"hd_target_{name}", "seed1.result")
        timing = os.path.join(runs, f"hd_target_{name}", "seed1.timing")
        sets[name]["passed"] = passed(result)
        if not sets[name]["passed"] or not os.path.exists(timing):
            status = 1
            sets[name]["line"], sets[name]["packets"] = None, []
        else:
            sets[name]["line"], sets[name]["packets"] = read_timing(timing)

    lines += [f"Hard decoder targets at CIRC {Z}, default schedule, cap {hd.ITER_CAP}", ""]
    rows = []
    for name in names:
        s = sets[name]
        rows.append((f"{s['rate']:g}", len(s["frames"]), s["timing"],
                     "PASS" if s["passed"] else "FAIL"))
    lines += ["Runs (the scoreboard compares every output bit and status field with the model)"]
    lines += table(("rate", "codewords", "input", "scoreboard"), rows) + [""]

    rows = []
    for name in names:
        s = sets[name]
        if s["timing"] != "streaming":
            continue
        if s["line"] is None:
            rows.append((f"{s['rate']:g}", len(s["frames"]), "-", "-", "-", "not measured"))
            continue
        taken, span = s["line"]
        share = 100.0 * taken / span
        rows.append((f"{s['rate']:g}", len(s["frames"]), taken, span, f"{share:.2f} %",
                     verdict(share >= LINE_RATE_MIN)))
    lines += [f"Line rate: input always valid, output always ready, target {LINE_RATE_MIN:g} % of cycles"]
    lines += table(("rate", "codewords", "beats", "cycles", "share", "target"), rows) + [""]

    s = sets.get(CORRECTION_SET)
    if s is not None:
        decoded = sum(f["decoded"] for f in s["frames"])
        share = 100.0 * decoded / len(s["frames"])
        ok = s["passed"] and share >= CORRECTION_MIN
        lines += [f"Correction at {s['rate']:g}: {decoded} of {len(s['frames'])} codewords decoded ({share:.1f} %), "
                  f"target {CORRECTION_MIN:g} %, {verdict(ok)}", ""]

    rows = []
    for name in names:
        s = sets[name]
        if s["rate"] == 0:
            continue
        frames = s["frames"]
        count = len(frames)
        fer = sum(not f["decoded"] for f in frames) / count
        bp_fer = sum(not f["bp_decoded"] for f in frames) / count
        rows.append((f"{s['rate']:g}", count, f"{fer:.4f}", f"{np.mean([f['iterations'] for f in frames]):.2f}",
                     f"{bp_fer:.4f}", f"{np.mean([f['bp_iterations'] for f in frames]):.2f}"))
    lines += [f"Frame error rate and mean iterations: the block (cap {hd.ITER_CAP}) beside floating-point "
              f"belief propagation on hard-decision LLRs (limit {BP_LIMIT}), on the same codewords"]
    lines += table(("rate", "codewords", "block FER", "block iter", "BP FER", "BP iter"), rows) + [""]

    # A frame found the core and the output free when the packet before it had left before its own last beat.
    by_iterations = {}
    worst = None
    free_count = 0
    busy_count = 0
    for name in names:
        s = sets[name]
        previous_out = None
        for frame, (last_in, first_out, last_out) in zip(s["frames"], s["packets"]):
            free = previous_out is None or previous_out < last_in
            previous_out = last_out
            if not free:
                busy_count += 1
                continue
            free_count += 1
            latency = first_out - last_in
            iterations = frame["iterations"]
            excess = latency - (LATENCY_BASE + LATENCY_PER_ITERATION * iterations)
            by_iterations.setdefault(iterations, []).append(latency)
            if worst is None or excess > worst[0]:
                worst = (excess, name, frame["seed"], iterations, latency)
    rows = []
    for iterations in sorted(by_iterations):
        values = np.array(by_iterations[iterations])
        bound = LATENCY_BASE + LATENCY_PER_ITERATION * iterations
        rows.append((iterations, len(values), values.min(), f"{np.median(values):g}", values.max(), bound,
                     values.max() - bound))
    lines += [f"Latency from the last input beat to the first output beat, in cycles, for {free_count} frames that "
              f"found the core and the output free ({busy_count} others left out), "
              f"target {LATENCY_BASE} + {LATENCY_PER_ITERATION} I"]
    lines += table(("I", "frames", "least", "median", "most", "bound", "excess"), rows)
    if worst is None:
        lines.append("latency: not measured")
        status = 1
    else:
        lines.append(f"worst excess {worst[0]:+d} cycles ({worst[1]} seed {worst[2]}, {worst[3]} iterations, "
                     f"{worst[4]} cycles), {verdict(worst[0] <= 0)}")
    return lines, status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    write = commands.add_parser("cases", help="write one set from the model")
    write.add_argument("name", choices=list(SETS))
    write.add_argument("--count", type=int, default=1000)
    write.add_argument("--out", required=True)
    summary = commands.add_parser("report", help="print the targets from the runs")
    summary.add_argument("--cases", required=True)
    summary.add_argument("--runs", required=True)
    summary.add_argument("--out", required=True)
    summary.add_argument("names", nargs="+", choices=list(SETS))
    args = parser.parse_args()
    if args.command == "cases":
        write_set(args.name, args.count, args.out)
        return 0
    lines, status = report(args.cases, args.runs, args.names)
    with open(args.out, "w") as handle:
        handle.writelines(line + "\n" for line in lines)
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
