"""Command-line entry of the reference model."""

import argparse
import glob
import json
import os
import sys
import time

import numpy as np

from . import bp, cases, code, decoder, encode, flow, hd, hd_channel, hd_stream, hd_study, nand, stressed, targets


def command_code(args):
    table = code.build(args.circ)
    os.makedirs(args.out, exist_ok=True)
    prefix = os.path.join(args.out, f"code{args.circ}")
    table.write_hex(prefix)
    np.save(prefix + ".npy", table.as_record())
    print(f"wrote {prefix}_p1.hex, {prefix}_p2.hex, {prefix}.npy")
    print(f"length-4 cycles: {code.count_four_cycles(table)}")
    print("depth  stalls/iteration (shipped)  stalls/iteration (pass 2 in pass-1 order, shuffled pass 1)")
    rng = np.random.default_rng(1)
    shuffled = code.Code(args.circ, np.array([rng.permutation(row) for row in table.columns]), table.shifts,
                         np.tile(np.arange(code.PER_LAYER), (code.LAYERS, 1)))
    for depth in range(6, 13):
        shipped = code.scoreboard_stalls(table, depth, 4)
        poor = code.scoreboard_stalls(shuffled, depth, 4)
        print(f"{depth:5d}  {int(shipped[-1]):27d}  {int(poor[-1]):d}")


def command_case(args):
    for path in args.files:
        results = cases.run_file(path, args.out)
        name = os.path.splitext(os.path.basename(path))[0]
        outcomes = ", ".join(f"{r.completion.summary()['outcome']}/{r.completion.summary()['reason']}"
                             for r in results if isinstance(r, flow.JobResult)) or "measured, not compared"
        print(f"{name}: {len(results)} completions ({outcomes})")


def command_cases(args):
    args.files = sorted(glob.glob(os.path.join(args.folder, "*.json")))
    if not args.files:
        print(f"no case files in {args.folder}", file=sys.stderr)
        return 1
    command_case(args)
    return 0


def command_decode(args):
    enc = encode.encoder(args.circ)
    rng = np.random.default_rng(args.seed)
    word = enc.encode_page(encode.random_page(args.circ, rng))
    received = word ^ (rng.random(word.size) < args.ber).astype(np.uint8)
    table = np.array([args.llr, -args.llr] + [0] * 14)
    start = time.perf_counter()
    result = decoder.decode(enc.code, table, received, limit=args.limit, offset=args.offset,
                            trace=args.trace is not None)
    elapsed = time.perf_counter() - start
    print(f"errors {int((received != word).sum())} first_weight {result.first_weight} converged {result.converged} "
          f"iterations {result.iterations} c01 {result.c01} c10 {result.c10} "
          f"correct {bool((result.decisions == word).all())} seconds {elapsed:.3f}")
    if args.trace:
        decoder.write_trace(result, args.trace)


def command_measure(args):
    enc = encode.encoder(args.circ)
    rng = np.random.default_rng(7)
    table = np.array([10, -10] + [0] * 14)
    word = enc.encode_page(encode.random_page(args.circ, rng))
    noisy = word ^ (rng.random(word.size) < 0.02).astype(np.uint8)
    start = time.perf_counter()
    result = decoder.decode(enc.code, table, noisy, limit=10)
    print(f"Z={args.circ} decode of {result.iterations} iterations: {time.perf_counter() - start:.3f} s")
    print("raw BER   pages  converged  mean iterations  max iterations  (hard input, limit 30, offset 1)")
    for ber in args.ber:
        iterations, good = [], 0
        for _ in range(args.pages):
            received = word ^ (rng.random(word.size) < ber).astype(np.uint8)
            result = decoder.decode(enc.code, table, received, limit=30)
            if result.converged and (result.decisions == word).all():
                good += 1
                iterations.append(result.iterations)
        mean = f"{np.mean(iterations):.1f}" if iterations else "-"
        peak = f"{max(iterations)}" if iterations else "-"
        print(f"{ber:7.4f}  {args.pages:5d}  {good:9d}  {mean:>15}  {peak:>14}")
    print("floating-point sum-product, ideal soft-7 LLRs on a worn block (lower page)")
    params = nand.BlockParams(seed=5, wordlines=2, programmed=2, pe_cycles=4000, retention=40, coupling=8)
    block = nand.build_block(args.circ, params)
    voltage = block.images[0].astype(np.int64)
    for center in ([0, 0, 0, 0], [-2, -18, 0, 0]):
        bins = nand.soft_bins(voltage, nand.LOWER, center, 6, 7)
        llr = bp.ideal_bin_llrs(nand.LOWER, center, 6, 7, params.pe_cycles, params.retention, params.coupling)
        result = bp.decode(enc.code, llr[bins])
        errors = int(((bins >= 4) != block.codewords[(0, nand.LOWER)]).sum())
        print(f"center {center}: hard errors {errors}, converged {result.converged} in {result.iterations}")


def command_image(args):
    params = nand.BlockParams(seed=args.seed, wordlines=args.wordlines, programmed=args.programmed,
                              pe_cycles=args.pe_cycles, retention=args.retention, coupling=args.coupling)
    block = nand.build_block(args.circ, params, (args.channel, args.die, args.plane, args.block))
    os.makedirs(args.out, exist_ok=True)
    for wordline, image in enumerate(block.images):
        nand.write_image(os.path.join(args.out, f"wl{wordline}.hex"), image)
    for (wordline, page_type), page in sorted(block.pages.items()):
        with open(os.path.join(args.out, f"wl{wordline}_page{page_type}.bin"), "wb") as handle:
            handle.write(page)
    print(f"wrote {len(block.images)} wordline images to {args.out}")


def command_stressed(args):
    start = time.perf_counter()
    chosen, verdicts = stressed.select(args.circ, workers=args.jobs)
    selected = time.perf_counter()
    description = stressed.set_case(args.circ, chosen, verdicts)
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "stressed_set.json")
    with open(path, "w") as handle:
        json.dump(description, handle, indent=1)
        handle.write("\n")
    cases.run(description, os.path.join(args.out, "stressed_set"), "stressed_set")
    done = time.perf_counter()
    print(f"stressed set at Z={args.circ}: {verdicts['selected']} pages from {verdicts['candidates']} candidates "
          f"({verdicts['hard']} decoded hard, {verdicts['bound']} failed the bound)")
    print(f"wrote {path} and its case files; selection {selected - start:.1f} s, files {done - selected:.1f} s")


def command_stressed_reference(args):
    description = cases.load(args.file)
    start = time.perf_counter()
    rows = stressed.reference(description, args.limit, args.program)
    summary = stressed.report(rows)
    summary["seconds"] = round(time.perf_counter() - start, 1)
    print(json.dumps(summary))


def command_targets(args):
    summary = targets.generate(args.circ, args.out, workers=args.jobs)
    lines = targets.report_lines(summary)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.writelines(line + "\n" for line in lines)
    print("\n".join(lines))
    print(f"wrote {args.out}/adaptive, {args.out}/static and {args.out}/targets.json")


def command_oracle(args):
    chosen, verdicts = stressed.select(args.circ, workers=args.jobs)
    print(f"stressed set at Z={args.circ}: {verdicts['selected']} pages from {verdicts['candidates']} candidates")
    print("DEC_OFFSET  table scale  decoded  mean iterations  misses")
    for arithmetic, scale in ((0x1, targets.CALIBRATION_SCALE), (0x10, targets.CALIBRATION_SCALE),
                              (0x30, targets.CALIBRATION_SCALE), (0x10, targets.TABLE_SCALE),
                              (0x30, targets.TABLE_SCALE)):
        misses, iterations = targets.oracle(args.circ, chosen, arithmetic, scale, workers=args.jobs)
        print(f"{arithmetic:#10x}  {scale:11.3f}  {len(chosen) - len(misses):7d}  {iterations:15.2f}  {misses}")


def command_figures(args):
    chosen, verdicts = stressed.select(args.circ, workers=args.jobs)
    program = targets.PLAIN_PROGRAM if args.plain else None
    scale = targets.CALIBRATION_SCALE if args.arithmetic == 0x1 else targets.TABLE_SCALE
    for which in args.program:
        description = targets.target_case(args.circ, chosen, verdicts, which, program, args.arithmetic, scale)
        start = time.perf_counter()
        result = targets.model_figures(description, workers=args.jobs)
        histogram = " ".join(f"{reads}:{count}" for reads, count in result["read_histogram"].items())
        print(f"Z={args.circ} {which}{' without the neighbor read' if args.plain else ''}, DEC_OFFSET "
              f"{args.arithmetic:#x}, table scale {scale:.3f}: recovered {result['recovered']} "
              f"({result['recovered_percent']} %), median reads {result['median_reads']}, reads {histogram}, "
              f"{time.perf_counter() - start:.0f} s")
        print(f"  misses {[(miss['tag'], miss['reason'], miss['reads']) for miss in result['misses']]}")


def command_centering(args):
    chosen, _ = stressed.select(args.circ, workers=args.jobs)
    correlations, bound = targets.centering_study(args.circ, chosen, args.tags, workers=args.jobs)
    print(f"Z={args.circ}: bin asymmetry of a 7-read soft read at the typical center against each threshold's distance "
          f"from the best offset")
    for page_type, row in correlations.items():
        print(f"  page type {page_type}, {row['pages']} pages: correlation "
              f"{' '.join(f'{value:+.2f}' for value in row['correlation'])}, distance sd "
              f"{' '.join(f'{value:.1f}' for value in row['error_sd'])}, asymmetry sd {row['asymmetry_sd']:.3f}")
    for tag, row in bound.items():
        print(f"  tag {tag}: decoded at the typical center {row['typical']}, at the best offsets {row['best']}, "
              f"distance {row['distance']}")


def command_hd_table(args):
    words = hd.table_words(hd.column_table(args.circ))
    lines = [f"{int(word):03x}\n" for word in words]
    if args.out:
        with open(args.out, "w") as handle:
            handle.writelines(lines)
        print(f"wrote {len(lines)} column-table words to {args.out}")
    else:
        sys.stdout.writelines(lines)


def command_hd_decode(args):
    core = hd.Core(args.circ, stale=args.stale)
    received, word = hd_channel.frame(args.circ, args.seed, args.ber)
    schedule = tuple(args.schedule + [args.schedule[-1]] * hd.SCHEDULE_ENTRIES)[:hd.SCHEDULE_ENTRIES]
    start = time.perf_counter()
    frame = hd.decode_frame(core, received, hd.Settings(cap=args.cap, schedule=schedule), tag=args.seed & 0xFFFF)
    elapsed = time.perf_counter() - start
    print(f"errors {int((received != word).sum())} {frame.record.summary()} "
          f"right {bool((frame.decisions == word).all())} seconds {elapsed:.3f}")


def command_hd_stream(args):
    with open(args.stimulus) as handle:
        lines = handle.read().splitlines()
    circ = [int(line.split()[1]) for line in lines if line.startswith("circ ")]
    z = circ[0] if circ else args.circ
    block, _, expected, summary = hd_stream.run(z, hd_stream.parse_stimulus(lines), args.stale)
    os.makedirs(args.out, exist_ok=True)
    for name, body in (("expected.txt", expected), ("summary.txt", summary)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write(f"// generated by python3 -m erf_model hd stream from {args.stimulus}\n")
            handle.writelines(line + "\n" for line in body)
    print(f"Z={z}: {len(block.outputs)} packets, {block.regs.dropped} beats dropped, wrote {args.out}")


def command_hd_study(args):
    start = time.perf_counter()
    results = hd_study.run(256, args.codewords, args.chosen, args.jobs)
    print("\n".join(hd_study.format_results(results, args.codewords, args.chosen)))
    if args.against:
        print("\n".join(hd_study.compare([args.chosen, args.against], count=args.paired, workers=args.jobs)))
    print(f"{time.perf_counter() - start:.0f} s")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m erf_model")
    sub = parser.add_subparsers(dest="command", required=True)

    p = sub.add_parser("code", help="write the code table and count scoreboard stalls")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--out", default="build/model")
    p.set_defaults(handler=command_code)

    p = sub.add_parser("case", help="generate the files of test cases")
    p.add_argument("files", nargs="+")
    p.add_argument("--out", default="build/cases")
    p.set_defaults(handler=command_case)

    p = sub.add_parser("cases", help="generate every case in a folder")
    p.add_argument("folder", nargs="?", default="dv/tests/cases")
    p.add_argument("--out", default="build/cases")
    p.set_defaults(handler=command_cases)

    p = sub.add_parser("decode", help="decode one random page with hard input")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--ber", type=float, default=0.004)
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--limit", type=int, default=30)
    p.add_argument("--offset", type=int, default=1)
    p.add_argument("--llr", type=int, default=10)
    p.add_argument("--trace", help="write per-layer APP checksums to this file")
    p.set_defaults(handler=command_decode)

    p = sub.add_parser("measure", help="decoder speed and iterations against raw bit error rate")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--pages", type=int, default=20)
    p.add_argument("--ber", type=float, nargs="+", default=[0.001, 0.002, 0.004, 0.006, 0.008, 0.010])
    p.set_defaults(handler=command_measure)

    p = sub.add_parser("image", help="write the wordline images of one block")
    p.add_argument("--circ", type=int, default=64, choices=code.CIRC_SIZES)
    p.add_argument("--seed", type=int, default=1)
    for name, default in (("channel", 0), ("die", 0), ("plane", 0), ("block", 0), ("wordlines", 4),
                          ("programmed", 4), ("pe-cycles", 0), ("retention", 0), ("coupling", 0)):
        p.add_argument(f"--{name}", type=int, default=default)
    p.add_argument("--out", default="build/model/image")
    p.set_defaults(handler=command_image)

    p = sub.add_parser("stressed", help="select the stressed page set and write its case files")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--jobs", type=int, default=2, help="worker processes for the selection")
    p.add_argument("--out", default="build/stressed")
    p.set_defaults(handler=command_stressed)

    p = sub.add_parser("stressed-reference", help="run a case's jobs through the flow model and count recoveries")
    p.add_argument("file")
    p.add_argument("--limit", type=int, help="run only the first jobs")
    p.add_argument("--program", type=int, help="run every job with this program")
    p.set_defaults(handler=command_stressed_reference)

    p = sub.add_parser("targets", help="write the stressed set as job streams of the adaptive and static programs")
    p.add_argument("--circ", type=int, default=64, choices=code.CIRC_SIZES)
    p.add_argument("--jobs", type=int, default=2, help="worker processes")
    p.add_argument("--out", default="build/targets")
    p.set_defaults(handler=command_targets)

    p = sub.add_parser("oracle", help="decode the stressed set from the bound's input in the bit-exact decoder")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--jobs", type=int, default=2, help="worker processes")
    p.set_defaults(handler=command_oracle)

    p = sub.add_parser("figures", help="recovery figures of the target programs in the flow model alone")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--jobs", type=int, default=2, help="worker processes")
    p.add_argument("--program", nargs="+", default=["adaptive"], choices=list(targets.PROGRAMS))
    p.add_argument("--plain", action="store_true", help="the adaptive program without the neighbor read")
    p.add_argument("--arithmetic", type=lambda text: int(text, 0), default=targets.DECODER_ARITHMETIC,
                   help="DEC_OFFSET of the run; 0x1 also takes the soft tables at the calibration scale")
    p.set_defaults(handler=command_figures)

    p = sub.add_parser("centering", help="what re-centering a soft read from its bin counts could gain")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--jobs", type=int, default=2, help="worker processes")
    p.add_argument("--tags", type=int, nargs="*", default=[], help="pages to decode at both centers")
    p.set_defaults(handler=command_centering)

    hd_parser = sub.add_parser("hd", help="hard decoder: column table, one decode, stream expectations, study")
    hd_sub = hd_parser.add_subparsers(dest="hd_command", required=True)

    p = hd_sub.add_parser("table", help="column-table words, bits 11:8 layer and 7:0 shift, one per line")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--out", help="file to write, standard output by default")
    p.set_defaults(handler=command_hd_table)

    p = hd_sub.add_parser("decode", help="one frame of a channel seed with independent bit errors")
    p.add_argument("--circ", type=int, default=256, choices=code.CIRC_SIZES)
    p.add_argument("--ber", type=float, default=0.002)
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--stale", type=int, default=hd.STALE)
    p.add_argument("--cap", type=int, default=hd.ITER_CAP)
    p.add_argument("--schedule", type=int, nargs="+", default=list(hd.DEFAULT_SCHEDULE),
                   help="thresholds from iteration 0, the last repeated to fill 32 entries")
    p.set_defaults(handler=command_hd_decode)

    p = hd_sub.add_parser("stream", help="expected output packets of a stimulus file")
    p.add_argument("stimulus")
    p.add_argument("--circ", type=int, default=64, choices=code.CIRC_SIZES, help="when the file has no circ line")
    p.add_argument("--stale", type=int, default=hd.STALE)
    p.add_argument("--out", default="build/hd_stream")
    p.set_defaults(handler=command_hd_stream)

    p = hd_sub.add_parser("study", help="stale window and threshold schedules at Z = 256")
    p.add_argument("--codewords", type=int, default=300, help="codewords per point")
    p.add_argument("--chosen", default="4, then 3", choices=list(hd_study.CANDIDATES),
                   help="schedule of the stale-window sweep")
    p.add_argument("--against", default="3", choices=list(hd_study.CANDIDATES),
                   help="schedule compared with the chosen one on more codewords")
    p.add_argument("--paired", type=int, default=1000, help="codewords per rate of that comparison")
    p.add_argument("--jobs", type=int, default=2, help="worker processes")
    p.set_defaults(handler=command_hd_study)

    args = parser.parse_args(argv)
    return args.handler(args) or 0


if __name__ == "__main__":
    sys.exit(main())
