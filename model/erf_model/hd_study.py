"""Stale window and threshold schedule of the hard decoder: frame error rate and iterations at Z = 256."""

from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import hd, hd_channel

RATES = (0.001, 0.002, 0.003, 0.004)
STALE_RATES = 3
STALE_WINDOWS = (1, 2, 4, 6, 8)
CAP = 20


def schedule(*runs):
    """Thresholds from (threshold, iterations) runs, the last run filling the table."""
    entries = []
    for threshold, count in runs:
        entries += [threshold] * count
    return tuple((entries + [runs[-1][0]] * hd.SCHEDULE_ENTRIES)[:hd.SCHEDULE_ENTRIES])


CANDIDATES = {
    "4 x8, then 3": schedule((4, 8), (3, 24)),
    "4 x2, then 3": schedule((4, 2), (3, 30)),
    "4, then 3": schedule((4, 1), (3, 31)),
    "3": schedule((3, 32)),
    "5, 4, then 3": schedule((5, 1), (4, 1), (3, 30)),
    "4, 3 x9, then 2": schedule((4, 1), (3, 9), (2, 22)),
    "4": schedule((4, 32)),
}


def study_seeds(rate_index, count):
    start = hd_channel.STUDY_SEED_BASE + 10000 * rate_index
    return range(start, start + count)


def _point(job):
    z, rate_index, count, stale, thresholds = job
    core = hd.Core(z, stale=stale)
    iterations = []
    failures = 0
    for seed in study_seeds(rate_index, count):
        received, word = hd_channel.frame(z, seed, RATES[rate_index])
        if not core.syndrome(received).any():
            iterations.append(0)
            continue
        result = core.decode(received, thresholds, CAP)
        iterations.append(result.iterations)
        failures += int(not (result.decisions == word).all())
    iterations = np.array(iterations)
    return {"failures": failures, "frames": count, "mean": float(iterations.mean()),
            "over3": float((iterations > 3).mean()), "peak": int(iterations.max())}


def _paired(job):
    z, rate_index, seeds, names = job
    core = hd.Core(z)
    rows = []
    for seed in seeds:
        received, word = hd_channel.frame(z, seed, RATES[rate_index])
        row = []
        for name in names:
            result = core.decode(received, CANDIDATES[name], CAP)
            row.append((result.iterations, int(not (result.decisions == word).all())))
        rows.append(row)
    return rows


def compare(names, z=256, count=1000, workers=2):
    """Two schedules on the same codewords at 1e-3 and 2e-3, on seeds of their own."""
    jobs = []
    for rate_index in range(2):
        start = hd_channel.STUDY_SEED_BASE + 50000 + 10000 * rate_index
        half = count // 2
        jobs += [(z, rate_index, range(start, start + half), names),
                 (z, rate_index, range(start + half, start + count), names)]
    with ProcessPoolExecutor(max_workers=workers) as pool:
        parts = list(pool.map(_paired, jobs))
    lines = [f"'{names[0]}' against '{names[1]}' on the same {count} codewords: mean iterations, failed frames, "
             "mean paired difference and its standard error"]
    for rate_index in range(2):
        rows = np.array(parts[2 * rate_index] + parts[2 * rate_index + 1])
        iterations = rows[:, :, 0]
        difference = iterations[:, 0] - iterations[:, 1]
        lines.append(f"{RATES[rate_index]:g}: {iterations[:, 0].mean():.3f} / {iterations[:, 1].mean():.3f}, "
                     f"failed {rows[:, 0, 1].sum()} / {rows[:, 1, 1].sum()}, difference {difference.mean():+.3f} "
                     f"+- {difference.std() / np.sqrt(len(difference)):.3f}")
    return lines


def run(z=256, count=300, chosen="4, then 3", workers=2):
    """Schedules at D = 6, then D for the chosen schedule; returns the results by point."""
    jobs = []
    for name, thresholds in CANDIDATES.items():
        for rate_index in range(len(RATES)):
            jobs.append((("schedule", name, rate_index), (z, rate_index, count, hd.STALE, thresholds)))
    for stale in STALE_WINDOWS:
        for rate_index in range(STALE_RATES):
            jobs.append((("stale", stale, rate_index), (z, rate_index, count, stale, CANDIDATES[chosen])))
    with ProcessPoolExecutor(max_workers=workers) as pool:
        results = dict(zip([key for key, _ in jobs], pool.map(_point, [job for _, job in jobs])))
    return results


def format_results(results, count, chosen):
    lines = [f"{count} codewords per point at Z = 256, cap {CAP}, study seeds from {hd_channel.STUDY_SEED_BASE}",
             "",
             f"schedules at D = {hd.STALE}: failed frames / mean iterations / share over 3 iterations / most",
             f"{'schedule':18s}" + "".join(f"{rate:>26g}" for rate in RATES)]
    for name in CANDIDATES:
        cells = [results[("schedule", name, r)] for r in range(len(RATES))]
        lines.append(f"{name:18s}" + "".join(
            f"{c['failures']:>8d} {c['mean']:6.2f} {100 * c['over3']:5.1f}% {c['peak']:3d}" for c in cells))
    lines += ["", f"stale window D with '{chosen}'",
              f"{'D':18s}" + "".join(f"{rate:>26g}" for rate in RATES[:STALE_RATES])]
    for stale in STALE_WINDOWS:
        cells = [results[("stale", stale, r)] for r in range(STALE_RATES)]
        lines.append(f"{stale:<18d}" + "".join(
            f"{c['failures']:>8d} {c['mean']:6.2f} {100 * c['over3']:5.1f}% {c['peak']:3d}" for c in cells))
    return lines
