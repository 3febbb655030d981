"""Bit-exact layered offset min-sum decoder."""

from dataclasses import dataclass, field

import numpy as np

from .code import LAYERS, PER_LAYER

APP_MAX = 127
APP_MAX_FINE = 255
MSG_MAX = 31
CLASSES = 16

# DEC_OFFSET fields
OFFSET_MASK = 0x3
SCALE_BIT = 4
FINE_BIT = 5


@dataclass
class Result:
    converged: bool
    iterations: int
    decisions: np.ndarray
    hard: np.ndarray
    first_weight: int
    c01: int
    c10: int
    tally_cells: np.ndarray
    tally_ones: np.ndarray
    app: np.ndarray
    trace: list = field(default_factory=list)
    escalated: bool = False


def to_signed5(values):
    values = np.asarray(values, dtype=np.int64) & 0x1F
    return np.where(values >= 16, values - 32, values)


def channel_llr(table, classes, defect=None):
    table = to_signed5(table)
    if table.shape != (CLASSES,):
        raise ValueError("an LLR table holds 16 classes")
    llr = table[np.asarray(classes, dtype=np.int64)]
    if defect is not None:
        llr = np.where(np.asarray(defect, dtype=bool), 0, llr)
    return llr.astype(np.int16)


def hard_decisions(classes, reads):
    """Channel hard decision: bin at least (reads + 1) / 2, the bin being the low three bits of the class."""
    bins = np.asarray(classes, dtype=np.int64) & 7
    return (bins >= (reads + 1) // 2).astype(np.uint8)


def _checksum_line(iteration, layer, app, columns, z):
    column_sums = app.reshape(-1, z).astype(np.int64).sum(axis=1)
    per_column = " ".join(f"{int(column_sums[c]) & 0xFFFF:04x}" for c in columns)
    return (f"{iteration} {layer} {int(app.astype(np.int64).sum()) & 0xFFFFFFFF:08x} "
            f"{int((app < 0).sum()):d} {per_column}")


def check_magnitude(m, offset, scaled):
    """Check-message magnitude from a row minimum: optionally floor(3 m / 4), then the offset, then the 5-bit clamp."""
    if scaled:
        m = (m + (m << 1)) >> 2
    return np.clip(m - offset, 0, MSG_MAX)


def decode(code, table, classes, defect=None, reads=1, limit=30, offset=1, early_limit=None, trace=False,
           scaled=False, fine=False):
    """Decode one codeword.

    classes: per-cell class 0..15. defect: per-cell bool. early_limit: stop after the first iteration when the
    first syndrome weight exceeds it (the dead-die escalation), even when that iteration holds. The result then has
    escalated set, converged False, iterations 1, and the channel hard decisions as decisions. scaled and fine are
    the SCALE and FINE bits of DEC_OFFSET: check magnitudes scaled by 3/4, and channel LLRs doubled into APP values
    that saturate at 255 instead of 127.
    """
    if not 1 <= limit <= 30:
        raise ValueError("iteration limit 1 to 30")
    z = code.z
    app_max = APP_MAX_FINE if fine else APP_MAX
    classes = np.asarray(classes, dtype=np.int64)
    hard = hard_decisions(classes, reads)
    app = channel_llr(table, classes, defect).astype(np.int16)
    if fine:
        app = app << 1
    index = code.cell_index()
    first_weight = int(code.syndrome(hard).sum())

    messages = np.zeros((LAYERS, PER_LAYER, z), dtype=np.int16)
    positions = np.arange(PER_LAYER)[:, None]
    lines = []
    converged = False
    iterations = 0
    for iteration in range(1, limit + 1):
        iterations = iteration
        holds = True
        for layer in range(LAYERS):
            cells = index[layer]
            read = app[cells]
            q = np.clip(read - messages[layer], -app_max, app_max)

            # row minimum, runner-up and sign
            magnitude = np.abs(q)
            first = np.argmin(magnitude, axis=0)
            m1 = np.take_along_axis(magnitude, first[None, :], axis=0)[0]
            masked = magnitude.copy()
            np.put_along_axis(masked, first[None, :], app_max + 1, axis=0)
            m2 = masked.min(axis=0)
            negative = q < 0
            row_sign = np.bitwise_xor.reduce(negative, axis=0)

            # new messages and write-back
            chosen = np.where(positions == first[None, :], m2[None, :], m1[None, :])
            size = check_magnitude(chosen, offset, scaled).astype(np.int16)
            new = np.where(row_sign[None, :] ^ negative, -size, size)
            written = np.clip(q + new, -app_max, app_max).astype(np.int16)
            messages[layer] = new
            app[cells] = written

            if holds:
                read_negative = read < 0
                if np.bitwise_xor.reduce(read_negative, axis=0).any() or ((written < 0) != read_negative).any():
                    holds = False
            if trace:
                lines.append(_checksum_line(iteration, layer, app, code.columns[layer], z))
        if iteration == 1 and early_limit is not None and first_weight > early_limit:
            return _result(False, 1, hard.copy(), hard, first_weight, classes, defect, app, lines, True)
        if holds:
            converged = True
            break

    decisions = (app < 0).astype(np.uint8)
    return _result(converged, iterations, decisions, hard, first_weight, classes, defect, app, lines)


def _result(converged, iterations, decisions, hard, first_weight, classes, defect, app, lines, escalated=False):
    c01 = int(((hard == 0) & (decisions == 1)).sum())
    c10 = int(((hard == 1) & (decisions == 0)).sum())
    keep = np.ones(classes.shape, dtype=bool) if defect is None else ~np.asarray(defect, dtype=bool)
    tally_cells = np.bincount(classes[keep], minlength=CLASSES)[:CLASSES]
    tally_ones = np.bincount(classes[keep], weights=decisions[keep], minlength=CLASSES)[:CLASSES].astype(np.int64)
    return Result(converged, iterations, decisions, hard, first_weight, c01, c10, tally_cells, tally_ones, app, lines,
                  escalated)


def write_trace(result, path):
    with open(path, "w") as handle:
        handle.write("# iteration layer app_sum negatives column_sums_in_pass1_order\n")
        handle.writelines(line + "\n" for line in result.trace)


def register_arithmetic(value):
    """Decoder arguments from a DEC_OFFSET value."""
    return {"offset": value & OFFSET_MASK, "scaled": bool((value >> SCALE_BIT) & 1),
            "fine": bool((value >> FINE_BIT) & 1)}
