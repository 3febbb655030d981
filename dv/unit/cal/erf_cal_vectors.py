#!/usr/bin/env python3
"""Threshold calibration unit-test vectors from the reference model: bias requests, valley fits and LLR tables."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

from erf_model import calib, flow, regs  # noqa: E402

BIAS_BASE = 0x0B00
COUNT_MAX = 0xFFFF

# fit case kinds, printed by the testbench
NORMAL, FLAT, EDGE_LOW, EDGE_HIGH, TIE, RANDOM, SATURATE, SMALL_CURVE = range(8)


def counts_from_bins(bins, start, rng, dips=0):
    """Ones counts whose rises are the given bins; dips adds a few falls, which the fit reads as empty bins."""
    bins = [int(b) for b in bins]
    for _ in range(dips):
        bins[int(rng.integers(0, 15))] = -int(rng.integers(1, 200))
    counts = [int(start)]
    for b in bins:
        counts.append(counts[-1] + b)
    low = min(counts)
    if low < 0:
        counts = [c - low for c in counts]
    high = max(counts)
    if high > COUNT_MAX:
        counts = [c - (high - COUNT_MAX) for c in counts]
        counts = [max(0, c) for c in counts]
    return counts


def parabola(rng, center, curve, floor, noise):
    i = np.arange(15)
    bins = curve * (i - center) ** 2 + floor + rng.integers(0, noise + 1, 15)
    return np.minimum(bins, 4000).astype(np.int64)


def fit_cases(rng):
    cases = []

    def add(kind, counts, limit, center=None, step=None):
        center = int(rng.integers(-128, 128)) if center is None else center
        step = int(rng.integers(0, 256)) if step is None else step
        counts = [int(c) for c in counts]
        assert all(0 <= c <= COUNT_MAX for c in counts) and len(counts) == 16
        valley = calib.fit_valley(counts, center, step, limit)
        cases.append((limit, center, step, counts, valley.offset, int(valley.edge), kind, int(valley.flat)))

    # normal valleys at several curvatures and positions
    for curve in (1, 2, 5, 20, 100):
        for _ in range(20):
            where = rng.uniform(1.0, 13.0)
            bins = parabola(rng, where, curve, int(rng.integers(0, 300)), int(rng.integers(0, 4)))
            add(NORMAL, counts_from_bins(bins, rng.integers(0, 20000), rng), 0, step=int(rng.integers(1, 16)))
    for _ in range(30):
        bins = parabola(rng, rng.uniform(1.0, 13.0), int(rng.integers(1, 50)), int(rng.integers(0, 100)), 20)
        add(NORMAL, counts_from_bins(bins, rng.integers(0, 20000), rng, dips=1), 0)

    # valleys at the edges
    for _ in range(15):
        bins = parabola(rng, rng.uniform(-6.0, 0.3), int(rng.integers(1, 30)), int(rng.integers(0, 100)), 2)
        add(EDGE_LOW, counts_from_bins(bins, rng.integers(0, 10000), rng), int(rng.choice([0, 100])))
        bins = parabola(rng, rng.uniform(13.7, 20.0), int(rng.integers(1, 30)), int(rng.integers(0, 100)), 2)
        add(EDGE_HIGH, counts_from_bins(bins, rng.integers(0, 10000), rng), int(rng.choice([0, 100])))
    add(EDGE_LOW, [1000] * 16, 0)
    add(EDGE_LOW, list(range(0, 1600, 100)), 50)

    # flat valleys: a run of equal smallest bins, judged flat or fitted by the limit
    for run in (1, 2, 3, 5, 8) * 3:
        for limit in (0, 40, 2000):
            start = int(rng.integers(1, 14 - run + 1))
            floor = int(rng.integers(10, 500))
            bins = [floor + int(rng.integers(1, 30)) * (1 + abs(i - start)) for i in range(15)]
            for i in range(start, min(start + run, 14)):
                bins[i] = floor
            add(FLAT, counts_from_bins(bins, rng.integers(0, 10000), rng), limit)
    # the smallest curvature a valley off the edge can have, fitted at a limit of 0 and flat at 1
    bins = [400, 300, 200, 100, 51, 50, 50, 50, 120, 200, 300, 400, 500, 600, 700]
    for limit in (0, 1):
        add(SMALL_CURVE, counts_from_bins(bins, 0, rng), limit, 0, 4)

    # ties between separate smallest bins: the lower index wins
    for _ in range(12):
        bins = list(rng.integers(100, 400, 15))
        a, b = sorted(rng.choice(np.arange(1, 14), 2, replace=False))
        bins[a] = bins[b] = 20
        add(TIE, counts_from_bins(bins, rng.integers(0, 1000), rng), int(rng.choice([0, 500])))

    # random counts, falls included, at the count limit, and saturated offsets
    for _ in range(40):
        add(RANDOM, rng.integers(0, COUNT_MAX + 1, 16), int(rng.choice([0, 1000, 65535])))
    add(RANDOM, [COUNT_MAX] * 8 + [0] * 8, 0)
    add(RANDOM, [0] * 8 + [COUNT_MAX] * 8, 0)
    for center, step in ((127, 255), (-128, 255), (120, 200), (-120, 200), (0, 255), (127, 0)):
        bins = parabola(rng, rng.uniform(0.0, 14.0), 10, 5, 3)
        add(SATURATE, counts_from_bins(bins, 0, rng), 0, center, step)

    order = rng.permutation(len(cases))
    cases = [cases[i] for i in order]
    # the testbench changes the flat limit between batches, so group the cases by limit
    cases.sort(key=lambda case: case[0])
    return cases


def llr_cases(rng):
    cases = []
    for number in range(200):
        neighbor = int(rng.integers(0, 2))
        cells, ones = [], []
        for c in range(16):
            style = rng.integers(0, 6)
            if style == 0:
                n = 0
            elif style == 1:
                n = int(rng.integers(0, 20))
            elif style == 2:
                n = int(rng.integers(0, 36865))
            else:
                n = int(rng.integers(0, COUNT_MAX + 1))
            pick = rng.integers(0, 5)
            k = 0 if pick == 0 else n if pick == 1 else int(rng.integers(0, n + 1))
            cells.append(n)
            ones.append(k)
        if number == 0:
            cells = [COUNT_MAX] * 8 + [0] * 4 + [1, 1, 100, 91]
            ones = [0, COUNT_MAX, 1, COUNT_MAX - 1, 32767, 32768, 0, 65000] + [0] * 4 + [0, 1, 10, 81]
        table = calib.llr_table(cells, ones)
        cases.append((neighbor, cells, ones, table))
    return cases


def bias_vectors(rng):
    registers = regs.Registers(64)
    words = [int(w) for w in rng.integers(0, 1 << 32, 64, dtype=np.uint64)]
    for index, word in enumerate(words):
        registers.write(BIAS_BASE + 4 * index, word)
    requests = []
    for _ in range(60):
        page_type = int(rng.integers(0, 4))
        offsets = [int(o) for o in rng.integers(-128, 128, 4)]
        c01, c10 = (int(c) for c in rng.choice([0, 1, 2, 3, 100, 5000, 65535], 2)) if rng.random() < 0.3 else \
            (int(c) for c in rng.integers(0, COUNT_MAX + 1, 2))
        r = flow.bias_bin(c01, c10)
        moved = [max(-128, min(127, offsets[k] + int(registers.bias[page_type, k, r]))) for k in range(4)]
        requests.append((page_type, offsets, c01, c10, moved))
    return words, requests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    fits = fit_cases(rng)
    with open(os.path.join(args.out, "fits.txt"), "w") as file:
        file.write(f"{len(fits)}\n")
        for limit, center, step, counts, offset, edge, kind, flat in fits:
            file.write(f"{limit} {center} {step} {' '.join(map(str, counts))} {offset} {edge} {kind} {flat}\n")

    tables = llr_cases(rng)
    with open(os.path.join(args.out, "llr.txt"), "w") as file:
        file.write(f"{len(tables)}\n")
        for neighbor, cells, ones, table in tables:
            file.write(f"{neighbor} {' '.join(map(str, cells))} {' '.join(map(str, ones))} "
                       f"{' '.join(map(str, table))}\n")

    words, requests = bias_vectors(rng)
    with open(os.path.join(args.out, "bias.txt"), "w") as file:
        file.write(" ".join(str(w) for w in words) + "\n")
        file.write(f"{len(requests)}\n")
        for page_type, offsets, c01, c10, moved in requests:
            file.write(f"{page_type} {' '.join(map(str, offsets))} {c01} {c10} {' '.join(map(str, moved))}\n")

    kinds = [case[6] for case in fits]
    flats = sum(case[7] for case in fits)
    edges = sum(case[5] for case in fits)
    print(f"vectors: {len(fits)} fits ({flats} flat, {edges} at an edge, {len(set(kinds))} kinds), "
          f"{len(tables)} LLR tables, {len(requests)} bias requests in {args.out}")


if __name__ == "__main__":
    main()
