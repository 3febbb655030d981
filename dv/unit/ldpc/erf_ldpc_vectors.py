#!/usr/bin/env python3
"""Decoder unit-test vectors from the reference model: code tables, per-cell classes and LLRs, expected results."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

from erf_model import code as code_module  # noqa: E402
from erf_model import crc, decoder, encode  # noqa: E402

# LLR tables, 16 classes of 5-bit signed values (class = 8 * neighbor + bin)
HARD_TABLE = [9, -9] + [0] * 14
SOFT7_TABLE = [13, 9, 5, 2, -2, -5, -9, -13, 11, 7, 4, 1, -3, -6, -10, -14]
SOFT3_TABLE = [11, 4, -4, -11, 0, 0, 0, 0, 10, 3, -5, -12, 0, 0, 0, 0]
# small magnitudes, so that row minima of 1, 2 and 3 meet the 3/4 scale
SMALL7_TABLE = [3, 2, 1, 1, -1, -1, -2, -3] + [0] * 8
SMALL3_TABLE = [3, 2, -1, -3] + [0] * 12
SMALL_SHARES = (0.02, 0.05, 0.93)
STRONG_TABLE = [15, -15] + [0] * 14
# strong, erased and weak-wrong classes, all within the bins of one read at SOFT_BITS 2
TRAP_TABLE = [15, -15, 0, -4] + [0] * 12

LLR_HARD = 0
LLR_SOFT3 = 1
LLR_SOFT7 = 3
LLR_NEIGHBOR = 5

# Pass-2 slot i of a layer is written 1 + PIPELINE_DEPTH + i cycles after the layer's last pass-1 read.
PIPELINE_DEPTH = 9

HEAVY_COLUMN = 0
HEAVY_WEIGHT = 8
TRAP_WEIGHT = 16

# Draw of the trapped channel, per case and circulant size: the first draw, counting from 0, on which the case converges
# and every raised pass-1 limit changes its result. The search takes minutes, so --find-trap-draws repeats it on
# demand and every run checks the committed draw again. The fine case is checked against 256 and 511 in a 9-bit Q,
# which can only hold them by wrapping, and against 511 in a wider Q.
TRAP_SEED = 37
TRAP_DRAWS = {"pass1_limit": {64: 30, 128: 169, 256: 703}, "pass1_fine_limit": {64: 30, 128: 576, 256: 16}}
TRAP_OFFSETS = {"pass1_limit": 0x01, "pass1_fine_limit": 0x21}
TRAP_ITERATIONS = 30
RAISED_LIMITS = {False: ((255, False),), True: ((256, True), (511, True), (511, False))}


def hazard_code(code, rng):
    """Same code, pass 1 shuffled within each layer and pass 2 in pass-1 order."""
    columns = code.columns.copy()
    shifts = code.shifts.copy()
    for layer in range(code_module.LAYERS):
        order = rng.permutation(code_module.PER_LAYER)
        columns[layer] = columns[layer][order]
        shifts[layer] = shifts[layer][order]
    write_order = np.tile(np.arange(code_module.PER_LAYER), (code_module.LAYERS, 1))
    return code_module.Code(code.z, columns, shifts, write_order)


def heavy_code(code, target=HEAVY_WEIGHT):
    """Same code with block column 0 moved into more layers, for a column weight of target."""
    columns = code.columns.copy()
    added = 0
    for layer in range(code_module.LAYERS):
        weight = int((columns == HEAVY_COLUMN).sum())
        if weight >= target:
            break
        if HEAVY_COLUMN in columns[layer]:
            continue
        columns[layer][added % code_module.PER_LAYER] = HEAVY_COLUMN
        added += 1
    if int((columns == HEAVY_COLUMN).sum()) != target:
        raise SystemExit(f"could not build the weight-{target} column")
    return code_module.Code(code.z, columns, code.shifts.copy(), code.write_order.copy())


def trapped_channel(code, rng):
    """All-zero word with wrong strong cells in block column 0, each held wrong by partners in its rows.

    Every partner has erased or weak cells in its own other rows, so the partners are corrected over several
    iterations and the messages into the column-0 cell turn one by one while its posterior sits at the limit.
    """
    z = code.z
    rows = code.cell_index().transpose(0, 2, 1).reshape(-1, code_module.PER_LAYER)
    rows_of = [[] for _ in range(code.n)]
    for number, row in enumerate(rows):
        for cell in row:
            rows_of[cell].append(number)
    noise = rng.uniform(0, 0.004)
    partner_share = rng.uniform(0.5, 1.0)
    weak_share = rng.uniform(0.2, 0.9)
    classes = (rng.random(code.n) < noise).astype(np.int64)
    for cell in rng.choice(np.arange(z), size=rng.integers(1, 4) * z // 64, replace=False):
        classes[cell] = 1
        for row in rows_of[cell]:
            if rng.random() >= partner_share:
                continue
            partner = rng.choice(rows[row][rows[row] >= z])
            classes[partner] = 1
            for other in rows_of[partner]:
                if other != row and rng.random() < weak_share:
                    others = rows[other][(rows[other] != partner) & (rows[other] >= z)]
                    classes[rng.choice(others)] = rng.integers(2, 4)
    return classes


class WidePass1:
    """Stands in for NumPy inside the model's decoder, with the pass-1 limit raised.

    The decoder's symmetric clips alternate between pass 1 (Q) and pass 2 (APP), so every other one gets the raised
    limit. With wrap set, Q is then kept in 9 bits as a register of that width would keep it.
    """

    def __init__(self, limit, wrap):
        self.limit = limit
        self.wrap = wrap
        self.pass1 = False

    def __getattr__(self, name):
        return getattr(np, name)

    def clip(self, values, low, high):
        if np.ndim(low) == 0 and low < 0 and low == -high:
            self.pass1 = not self.pass1
            if self.pass1:
                wide = np.clip(values, -self.limit, self.limit)
                if self.wrap:
                    wide = (wide.astype(np.int64) + 256) % 512 - 256
                return wide.astype(np.asarray(values).dtype)
        return np.clip(values, low, high)


def decode_wide_pass1(pass1_limit, wrap, *args, **kwargs):
    saved = decoder.np
    decoder.np = WidePass1(pass1_limit, wrap)
    try:
        return decoder.decode(*args, **kwargs)
    finally:
        decoder.np = saved


def same_result(first, second):
    return (first.converged == second.converged and first.iterations == second.iterations
            and np.array_equal(first.decisions, second.decisions))


def trap_fault(code, classes, offset, result=None):
    """Why a trapped channel misses its purpose, or None when it converges and every raised limit changes it."""
    arithmetic = decoder.register_arithmetic(offset)
    if result is None:
        result = decoder.decode(code, TRAP_TABLE, classes, reads=1, limit=TRAP_ITERATIONS, **arithmetic)
    if not result.converged:
        return "the trapped channel does not converge"
    for pass1_limit, wrap in RAISED_LIMITS[arithmetic["fine"]]:
        raised = decode_wide_pass1(pass1_limit, wrap, code, TRAP_TABLE, classes, reads=1, limit=TRAP_ITERATIONS,
                                   **arithmetic)
        if same_result(result, raised):
            return f"a pass-1 limit of {pass1_limit} gives the same result"
    return None


def trap_classes(code, z, draw):
    return trapped_channel(code, np.random.default_rng([TRAP_SEED, z, draw]))


def find_trap_draws(z, last=5000):
    """Searches the draws again and prints them beside the committed ones. Returns 1 if any differs."""
    status = 0
    code = heavy_code(code_module.build(z), TRAP_WEIGHT)
    for name, offset in TRAP_OFFSETS.items():
        found = None
        for draw in range(last):
            if trap_fault(code, trap_classes(code, z, draw), offset) is None:
                found = draw
                break
        committed = TRAP_DRAWS[name].get(z)
        print(f"{name} CIRC {z}: draw {found}, committed {committed}", flush=True)
        status |= int(found != committed)
    return status


def row_minima(code, llr):
    """Smallest channel LLR magnitude of every row."""
    return np.abs(llr[code.cell_index()]).min(axis=1).ravel()


def small_channel(word, p, table, reads, rng):
    """Classes whose LLRs have magnitude 1, 2 or 3, mostly 3, with the sign of the word flipped at rate p."""
    magnitude = rng.choice([1, 2, 3], size=word.size, p=SMALL_SHARES)
    flips = rng.random(word.size) < p
    wanted = np.where((word ^ flips) == 1, -magnitude, magnitude)
    values = np.asarray(table[:reads + 1])
    classes = np.empty(word.size, dtype=np.int64)
    for value in np.unique(wanted):
        same_sign = np.where(np.sign(values) == np.sign(value))[0]
        classes[wanted == value] = same_sign[np.argmin(np.abs(values[same_sign] - value))]
    return classes


def hard_channel(word, p, rng):
    flips = rng.random(word.size) < p
    return (word ^ flips).astype(np.int64)


def soft_channel(word, sigma, reads, rng):
    """BPSK over AWGN, folded into bins: the count of reads below the received value."""
    received = 1.0 - 2.0 * word + sigma * rng.standard_normal(word.size)
    steps = {3: (-0.5, 0.0, 0.5), 7: (-0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75)}[reads]
    bins = np.zeros(word.size, dtype=np.int64)
    for level in steps:
        bins += received < level
    return bins


def write_lines(path, values, digits):
    with open(path, "w") as handle:
        handle.writelines(f"{int(v):0{digits}x}\n" for v in values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--circ", type=int, default=64)
    parser.add_argument("--soft-bits", type=int, default=3)
    parser.add_argument("--raid", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--find-trap-draws", action="store_true",
                        help="search the draws of the trapped cases at --circ again and compare them")
    args = parser.parse_args()
    if args.find_trap_draws:
        return find_trap_draws(args.circ)
    if args.out is None:
        parser.error("--out is needed to write vectors")

    z = args.circ
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng([args.seed, z, args.soft_bits])
    shipped = code_module.build(z)
    hazard = hazard_code(shipped, rng)
    tables = (shipped, hazard, heavy_code(shipped), heavy_code(shipped, TRAP_WEIGHT))
    for number, table in enumerate(tables):
        write_lines(os.path.join(args.out, f"table{number}_p1.hex"), table.pass1_words(), 8)
        write_lines(os.path.join(args.out, f"table{number}_p2.hex"), table.pass2_words(), 8)

    enc = encode.encoder(z)
    n = shipped.n
    soft_reads = 7 if args.soft_bits == 3 else 3
    soft_table = SOFT7_TABLE if soft_reads == 7 else SOFT3_TABLE
    soft_sel = LLR_SOFT7 if soft_reads == 7 else LLR_SOFT3
    small_table = SMALL7_TABLE if soft_reads == 7 else SMALL3_TABLE

    # name, table, channel, noise, limit, first, synd limit (None: weight - 1, -1: weight), output, defect share,
    # neighbor, DEC_OFFSET, abort (cycle, -1 in the final pass, -2 reset instead), stale, valid CRC, member, rebuilt
    plan = [
        ("hard_clean", 0, "hard", 0.0015, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("hard_noisy", 0, "hard", 0.0045, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("soft", 0, "soft", 0.45, 30, 0, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("soft_offset2", 0, "soft", 0.44, 30, 0, 0xFFFF, 1, 0.0, 0, 2, 0, 0, 1),
        ("iteration_cap", 0, "hard", 0.02, 4, 0, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("early_escalation", 0, "hard", 0.02, 30, 1, None, 1, 0.0, 0, 1, 0, 0, 1),
        ("early_over_holds", 0, "stuck", 0.0, 30, 1, None, 1, 0.01, 0, 1, 0, 0, 1),
        ("weight_at_limit", 0, "hard", 0.02, 3, 1, -1, 1, 0.0, 0, 1, 0, 0, 1),
        ("erasures", 0, "soft", 0.42, 30, 0, 0xFFFF, 1, 0.03, 0, 1, 0, 0, 1),
        ("neighbor", 0, "soft", 0.44, 30, 0, 0xFFFF, 1, 0.0, 1, 1, 0, 0, 1),
        ("bad_crc", 0, "hard", 0.002, 30, 0, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 0),
        ("no_output", 0, "hard", 0.002, 30, 0, 0xFFFF, 0, 0.0, 0, 1, 0, 0, 1),
        ("abort_mid_layer", 0, "hard", 0.0045, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 1000, 0, 1),
        ("after_abort", 0, "hard", 0.004, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("stale_command", 0, "hard", 0.002, 30, 0, 0xFFFF, 1, 0.0, 0, 1, 0, 1, 1),
        ("abort_final_pass", 0, "hard", 0.002, 30, 0, 0xFFFF, 1, 0.0, 0, 1, -1, 0, 1),
        ("reset_mid_decode", 0, "hard", 0.0045, 30, 1, 0xFFFF, 1, 0.0, 0, 1, -2, 0, 1),
        ("after_reset", 0, "soft", 0.45, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("hazard_table", 1, "hard", 0.0045, 30, 1, 0xFFFF, 1, 0.0, 0, 1, 0, 0, 1),
        ("hazard_soft", 1, "soft", 0.45, 30, 0, 0xFFFF, 1, 0.02, 0, 1, 0, 0, 1),
        ("scaled_fine", 0, "soft", 0.47, 30, 1, 0xFFFF, 1, 0.0, 0, 0x30, 0, 0, 1),
        ("scaled_small_minima", 0, "small", 0.01, 30, 0, 0xFFFF, 1, 0.0, 0, 0x10, 0, 0, 1),
        ("fine_erasures", 0, "soft", 0.43, 30, 0, 0xFFFF, 1, 0.04, 0, 0x21, 0, 0, 1),
        ("fine_saturation", 2, "strong", 0.003, 30, 0, 0xFFFF, 0, 0.0, 0, 0x31, 0, 0, 1),
        ("pass1_saturation", 2, "strong_fixed", 0.005, 30, 0, 0xFFFF, 0, 0.0, 0, 0x01, 0, 0, 1),
        ("pass1_limit", 3, "trapped", 0.0, TRAP_ITERATIONS, 0, 0xFFFF, 0, 0.0, 0, TRAP_OFFSETS["pass1_limit"], 0, 0, 1),
        ("pass1_fine_limit", 3, "trapped", 0.0, TRAP_ITERATIONS, 0, 0xFFFF, 0, 0.0, 0, TRAP_OFFSETS["pass1_fine_limit"],
         0, 0, 1),
    ]
    plan = [entry + (0, 0) for entry in plan]
    if args.raid:
        # a member or a rebuilt page that is the job's first decode, its weight above the limit: neither escalates
        plan.append(("member_first", 0, "hard", 0.02, 4, 1, None, 1, 0.0, 0, 1, 0, 0, 1, 1, 0))
        plan.append(("rebuilt_first", 0, "hard", 0.0045, 30, 1, None, 1, 0.0, 0, 1, 0, 0, 1, 0, 1))

    steady_stalls = [code_module.scoreboard_stalls(t, depth=PIPELINE_DEPTH, iterations=3)[-1] for t in tables]
    lines = []
    summary = []
    for number, (name, table_id, channel, noise, limit, first, synd_limit, output, defect_share, neighbor, offset,
                 abort_at, stale, valid_crc, member, rebuilt) in enumerate(plan):
        if channel in ("strong", "strong_fixed", "trapped"):
            # the all-zero word satisfies any table, so the heavy tables need no encoder of their own
            word = np.zeros(n, dtype=np.int64)
        elif valid_crc:
            word = enc.encode_page(encode.random_page(z, rng))
        else:
            info = rng.integers(0, 2, size=128 * z, dtype=np.uint8)
            word = enc.encode_bits(info)
        word = np.asarray(word, dtype=np.int64)

        if channel in ("hard", "stuck"):
            reads, sel, table = 1, LLR_HARD, HARD_TABLE
            classes = hard_channel(word, noise, rng)
        elif channel == "strong":
            reads, sel, table = 1, LLR_HARD, STRONG_TABLE
            classes = hard_channel(word, noise, rng)
        elif channel == "strong_fixed":
            # A draw of its own, on which Q = APP - R_old saturates at 127 in pass 1 at Z = 64, 128 and 256. Few
            # inputs reach that limit, because the old message must oppose a posterior already near it.
            reads, sel, table = 1, LLR_HARD, STRONG_TABLE
            classes = hard_channel(word, noise, np.random.default_rng([7, z]))
        elif channel == "trapped":
            reads, sel, table = 1, LLR_HARD, TRAP_TABLE
            classes = trap_classes(tables[table_id], z, TRAP_DRAWS[name][z])
        elif channel == "small":
            reads, sel, table = soft_reads, soft_sel, small_table
            classes = small_channel(word, noise, table, reads, rng)
        else:
            reads, sel, table = soft_reads, soft_sel, soft_table
            classes = soft_channel(word, noise, reads, rng)
        if neighbor:
            sel = LLR_NEIGHBOR
            classes = classes + 8 * rng.integers(0, 2, size=n)
        defect = (rng.random(n) < defect_share) if defect_share > 0 else None
        if channel == "stuck":
            # Cells of stored 0 that read 1: the defect map erases them, so the posteriors are right from the start
            # and iteration 1 holds, but their hard decisions count in the first syndrome weight.
            defect &= word == 0
            classes = np.where(defect, 1, classes)
        defect_slot = 1 if defect is not None else 0

        code = tables[table_id]
        hard = decoder.hard_decisions(classes, reads)
        weight = int(code.syndrome(hard).sum())
        if synd_limit is None:
            synd_limit = max(weight - 1, 0)
        elif synd_limit == -1:
            synd_limit = weight
        # members and rebuilt pages never escalate, whatever the weight
        early_limit = synd_limit if first and not member and not rebuilt else None
        result = decoder.decode(code, table, classes, defect=defect, reads=reads, limit=limit,
                                early_limit=early_limit, **decoder.register_arithmetic(offset))
        early = int(result.escalated)
        crc_ok = 0
        if result.converged and output:
            crc_ok = int(crc.good(crc.page_from_bits(result.decisions[:128 * z])))

        llr = decoder.channel_llr(table, classes, defect).astype(np.int64)

        # the cases must reach what they are there for
        if channel == "small" and not {1, 2, 3} <= set(int(m) for m in row_minima(code, llr)):
            raise SystemExit(f"{name}: no rows with minima 1, 2 and 3")
        if channel == "strong" and int(np.abs(result.app).max()) != decoder.APP_MAX_FINE:
            raise SystemExit(f"{name}: the posteriors never reach the fine limit")
        if channel == "trapped":
            fault = trap_fault(code, classes, offset, result)
            if fault is not None:
                raise SystemExit(f"{name}: {fault}")
        if member and (result.escalated or result.first_weight <= synd_limit or result.converged):
            raise SystemExit(f"{name}: the member case needs a weight above the limit and no convergence")
        if rebuilt and (result.first_weight <= synd_limit or not result.converged or not crc_ok):
            raise SystemExit(f"{name}: the rebuilt case needs a weight above the limit and a good page")
        llr &= 0x1F
        write_lines(os.path.join(args.out, f"case{number}_class.hex"), classes, 1)
        write_lines(os.path.join(args.out, f"case{number}_llr.hex"), llr, 2)
        write_lines(os.path.join(args.out, f"case{number}_dec.hex"), result.decisions, 1)
        lines.append(" ".join(str(v) for v in (
            number, table_id, reads, sel, limit, first, synd_limit, output, defect_slot, offset, abort_at, stale,
            int(result.converged), result.iterations, result.first_weight, early, result.c01, result.c10, crc_ok,
            steady_stalls[table_id], member, rebuilt))
            + f" {name}")
        summary.append(f"case {number} {name}: converged {int(result.converged)} iterations {result.iterations} "
              f"weight {result.first_weight} early {early} c01 {result.c01} c10 {result.c10} crc {crc_ok}")

    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        handle.writelines(line + "\n" for line in summary)
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.writelines(line + "\n" for line in lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
