#!/usr/bin/env python3
"""Stressed-set figures of the adaptive and the static program, from the engine's completion records."""

import argparse
import math
import statistics
import sys

OUTCOMES = ["corrected", "rebuilt", "erased", "uncorrectable", "bad job", "timeout", "aborted", "DRAM error"]
REASONS = ["none", "program exhausted", "budget", "dead die", "RAID member", "field", "TLAST", "align", "unloaded",
           "die not in its stripe group", "bad step"]
PAGE_TYPES = ["lower", "middle", "upper"]
PERCENTILES = (50, 90, 99)


def read_results(path):
    """Rows of the file that the testbench writes with +RESULTS, one per job."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) == 7 and fields[6] == "none":
                raise ValueError(f"{path}:{number}: job {fields[0]} has no completion record")
            if len(fields) != 11 or fields[10] not in ("0", "1", "-", "?"):
                raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
            tag, channel, die, plane, page_type, wordline, outcome, reason, reads, latency = map(int, fields[:10])
            rows.append({"tag": tag, "channel": channel, "die": die, "plane": plane, "page_type": page_type,
                         "wordline": wordline, "outcome": outcome, "reason": reason, "reads": reads,
                         "latency": latency, "page": fields[10]})
    return rows


def nearest_rank(values, percent):
    ordered = sorted(values)
    return ordered[max(0, math.ceil(percent / 100.0 * len(ordered)) - 1)]


def log2_bin(latency):
    return max(0, latency).bit_length() - 1 if latency > 0 else 0


def figures(rows):
    if any(row["page"] == "?" for row in rows):
        raise ValueError("the case gives no expected page for some jobs, so recovery cannot be judged")
    # a page counts as recovered when the record says corrected or rebuilt and DRAM holds the page the job wrote
    recovered = [row for row in rows if row["outcome"] in (0, 1) and row["page"] == "1"]
    reads = [row["reads"] for row in recovered]
    latencies = [row["latency"] for row in rows]
    return {
        "pages": len(rows),
        "recovered": len(recovered),
        "misses": [row for row in rows if row not in recovered],
        "median_reads": float(statistics.median(reads)) if reads else None,
        "reads": {count: reads.count(count) for count in sorted(set(reads))},
        "latency": {percent: nearest_rank(latencies, percent) for percent in PERCENTILES},
        "latency_max": max(latencies),
        "latency_recovered": {percent: nearest_rank([row["latency"] for row in recovered], percent)
                              for percent in PERCENTILES} if recovered else None,
        "latency_bins": {k: sum(1 for value in latencies if log2_bin(value) == k)
                         for k in sorted({log2_bin(value) for value in latencies})},
    }


def median_text(value):
    return "none" if value is None else f"{value:g}"


def name(table, code):
    return table[code] if 0 <= code < len(table) else str(code)


def miss_line(row):
    page = "wrong page written" if row["outcome"] in (0, 1) else name(REASONS, row["reason"])
    return (f"  tag {row['tag']:3d}  channel {row['channel']:2d} die {row['die']}"
            f"  {name(PAGE_TYPES, row['page_type']):6s}  wordline {row['wordline']:2d}"
            f"  {name(OUTCOMES, row['outcome'])}, {page}, {row['reads']} reads")


def report(programs, results, goal_percent, goal_median, pages):
    lines = []
    first, second = programs
    a, b = results[first], results[second]
    width = 22

    def row(label, left, right):
        lines.append(f"{label:26s}{str(left):>{width}s}{str(right):>{width}s}")

    lines.append(f"Stressed set, {pages} pages, from the engine's completion records")
    row("", first, second)
    row("pages recovered", f"{a['recovered']} of {a['pages']} ({100.0 * a['recovered'] / a['pages']:.1f} %)",
        f"{b['recovered']} of {b['pages']} ({100.0 * b['recovered'] / b['pages']:.1f} %)")
    row("median reads per page", median_text(a["median_reads"]), median_text(b["median_reads"]))
    for count in sorted(set(a["reads"]) | set(b["reads"])):
        row(f"  recovered with {count} reads", a["reads"].get(count, 0), b["reads"].get(count, 0))
    for percent in PERCENTILES:
        row(f"latency p{percent} (cycles)", a["latency"][percent], b["latency"][percent])
    row("latency max (cycles)", a["latency_max"], b["latency_max"])
    if a["latency_recovered"] and b["latency_recovered"]:
        for percent in PERCENTILES:
            row(f"  recovered pages p{percent}", a["latency_recovered"][percent], b["latency_recovered"][percent])
    lines.append("latency histogram (pages per bin)")
    for k in range(min(list(a["latency_bins"]) + list(b["latency_bins"])),
                   max(list(a["latency_bins"]) + list(b["latency_bins"])) + 1):
        row(f"  {1 << k} to {(1 << (k + 1)) - 1}", a["latency_bins"].get(k, 0), b["latency_bins"].get(k, 0))

    percent = 100.0 * a["recovered"] / a["pages"]
    verdict_recovery = "met" if percent >= goal_percent else "MISSED"
    verdict_median = "met" if a["median_reads"] is not None and a["median_reads"] <= goal_median else "MISSED"
    lines.append(f"target recovery of at least {goal_percent:g} % ({first}): {verdict_recovery} at {percent:.1f} %")
    lines.append(f"target median of at most {goal_median:g} reads ({first}): {verdict_median} at {median_text(a['median_reads'])}")
    for program in programs:
        misses = results[program]["misses"]
        lines.append(f"misses of the {program} program: {len(misses)}")
        lines += [miss_line(miss) for miss in misses]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--program", nargs=2, action="append", metavar=("NAME", "RESULTS"), required=True,
                        help="program name and the results file its run wrote, twice")
    parser.add_argument("--pages", type=int, required=True, help="pages in the set")
    parser.add_argument("--recovered", type=float, default=97.0, help="target share of pages recovered, percent")
    parser.add_argument("--median", type=float, default=5.0, help="target median reads per recovered page")
    parser.add_argument("--out", help="also write the report here")
    args = parser.parse_args()
    if len(args.program) != 2:
        parser.error("give --program twice")

    results = {}
    try:
        for program, path in args.program:
            rows = read_results(path)
            if len(rows) != args.pages:
                raise ValueError(f"{path} holds {len(rows)} jobs, the set has {args.pages}")
            results[program] = figures(rows)
    except (OSError, ValueError) as error:
        print(f"targets: no figures, {error}")
        return 1

    lines = report([program for program, _ in args.program], results, args.recovered, args.median, args.pages)
    print("\n".join(lines))
    if args.out:
        with open(args.out, "w") as handle:
            handle.writelines(line + "\n" for line in lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
