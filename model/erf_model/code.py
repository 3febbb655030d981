"""Shipped QC-LDPC code: structure, shifts, layer orders and code-table words."""

import itertools
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import gf2

LAYERS = 16
COLUMNS = 144
INFO_COLUMNS = 128
PARITY_COLUMNS = COLUMNS - INFO_COLUMNS
PER_LAYER = 36
WEIGHT = 4
CIRCULANTS = LAYERS * PER_LAYER
CIRC_SIZES = (64, 128, 256)

STRUCTURE_SEED = 0x45524601
SHIFT_SEED = 0x51C0DE


@dataclass
class Code:
    z: int
    columns: np.ndarray      # (16, 36) block column at each pass-1 position
    shifts: np.ndarray       # (16, 36) shift at each pass-1 position
    write_order: np.ndarray  # (16, 36) pass-1 position written in each pass-2 slot

    @property
    def n(self):
        return COLUMNS * self.z

    @property
    def k(self):
        return INFO_COLUMNS * self.z

    @property
    def rows(self):
        return LAYERS * self.z

    def cell_index(self):
        """Cell connected to row r of circulant (l, p), shape (16, 36, Z)."""
        return _cell_index(self.z, np.ascontiguousarray(self.columns, dtype=np.int64).tobytes(),
                           np.ascontiguousarray(self.shifts, dtype=np.int64).tobytes())

    def syndrome(self, bits):
        """Per-row parity of a codeword, shape (16, Z)."""
        bits = np.asarray(bits, dtype=np.uint8)
        return (bits[self.cell_index()].sum(axis=1) & 1).astype(np.uint8)

    def pass1_words(self):
        last = (np.arange(CIRCULANTS) % PER_LAYER == PER_LAYER - 1).astype(np.uint32)
        return (self.columns.reshape(-1).astype(np.uint32)
                | (self.shifts.reshape(-1).astype(np.uint32) << 8)
                | (last << 16))

    def pass2_words(self):
        return self.write_order.reshape(-1).astype(np.uint32)

    def as_record(self):
        """Code table as a NumPy structured array in pass-1 order."""
        record = np.zeros(CIRCULANTS, dtype=[("layer", "u1"), ("position", "u1"), ("column", "u1"),
                                             ("shift", "u2"), ("last", "u1"), ("write_slot", "u1")])
        record["layer"] = np.repeat(np.arange(LAYERS), PER_LAYER)
        record["position"] = np.tile(np.arange(PER_LAYER), LAYERS)
        record["column"] = self.columns.reshape(-1)
        record["shift"] = self.shifts.reshape(-1)
        record["last"] = record["position"] == PER_LAYER - 1
        slots = np.argsort(self.write_order, axis=1)
        record["write_slot"] = slots.reshape(-1)
        return record

    def write_hex(self, prefix):
        for name, words in (("p1", self.pass1_words()), ("p2", self.pass2_words())):
            with open(f"{prefix}_{name}.hex", "w") as handle:
                handle.writelines(f"{int(w):08x}\n" for w in words)

    def apb_writes(self):
        """(byte address, data) pairs that load both code-table windows."""
        writes = [(0x2000 + 4 * i, int(w)) for i, w in enumerate(self.pass1_words())]
        writes += [(0x3000 + 4 * i, int(w)) for i, w in enumerate(self.pass2_words())]
        return writes


@lru_cache(maxsize=None)
def _cell_index(z, columns_bytes, shifts_bytes):
    columns = np.frombuffer(columns_bytes, dtype=np.int64).reshape(LAYERS, PER_LAYER)
    shifts = np.frombuffer(shifts_bytes, dtype=np.int64).reshape(LAYERS, PER_LAYER)
    rows = np.arange(z)
    index = columns[:, :, None] * z + (rows[None, None, :] + shifts[:, :, None]) % z
    index.setflags(write=False)
    return index


# layer structure

def _necklaces():
    """Gap patterns of four layers on the 16-cycle, every gap at least 2, one per rotation class."""
    seen = set()
    patterns = []
    for gaps in itertools.product(range(2, 11), repeat=4):
        if sum(gaps) != LAYERS:
            continue
        rotations = [gaps[i:] + gaps[:i] for i in range(4)]
        canonical = min(rotations)
        if canonical in seen:
            continue
        seen.add(canonical)
        if len(set(rotations)) == 4:
            patterns.append(canonical)
    return patterns


def _layer_sets(rng):
    """Nine gap patterns, each at all 16 starting layers, give 36 columns per layer."""
    patterns = _necklaces()
    chosen = rng.choice(len(patterns), size=COLUMNS // LAYERS, replace=False)
    sets = []
    for index in chosen:
        gaps = patterns[index]
        for start in range(LAYERS):
            offsets = np.cumsum((0,) + gaps[:3])
            sets.append(tuple(sorted((start + offsets) % LAYERS)))
    return sets


def _base_matrix(sets):
    base = np.zeros((LAYERS, len(sets)), dtype=np.uint8)
    for column, layers in enumerate(sets):
        base[list(layers), column] = 1
    return base


def _structure(rng):
    # Parity columns need a base matrix of rank 15 mod 2, or the lifted parity part loses more than one rank.
    sets = _layer_sets(rng)
    while True:
        order = rng.permutation(COLUMNS)
        placed = [sets[i] for i in order]
        if gf2.rank(_base_matrix(placed[INFO_COLUMNS:])) == LAYERS - 1:
            return placed


# shifts

def _assign_shifts(sets, z, rng, fixed=None):
    """Greedy shift choice that avoids length-4 cycles where a free value exists."""
    members = [[c for c in range(COLUMNS) if l in sets[c]] for l in range(LAYERS)]
    shift = {} if fixed is None else dict(fixed)
    edges = [(l, c) for c in range(COLUMNS) for l in sets[c] if (l, c) not in shift]
    rng.shuffle(edges)
    conflicts = 0
    for layer, column in edges:
        forbidden = np.zeros(z, dtype=bool)
        for other_layer in sets[column]:
            if other_layer == layer or (other_layer, column) not in shift:
                continue
            for other in members[layer]:
                if other == column or other_layer not in sets[other]:
                    continue
                if (layer, other) in shift and (other_layer, other) in shift:
                    value = shift[(layer, other)] - shift[(other_layer, other)] + shift[(other_layer, column)]
                    forbidden[value % z] = True
        free = np.flatnonzero(~forbidden)
        if free.size == 0:
            conflicts += 1
            free = np.arange(z)
        shift[(layer, column)] = int(rng.choice(free))
    return shift, conflicts


def count_four_cycles(code):
    """Number of length-4 cycles in the lifted graph, counted per block pair of layers and columns."""
    z = code.z
    where = {}
    for l in range(LAYERS):
        for p in range(PER_LAYER):
            where[(l, int(code.columns[l, p]))] = int(code.shifts[l, p])
    cycles = 0
    for l1, l2 in itertools.combinations(range(LAYERS), 2):
        shared = [c for c in range(COLUMNS) if (l1, c) in where and (l2, c) in where]
        for c1, c2 in itertools.combinations(shared, 2):
            if (where[(l1, c1)] - where[(l1, c2)] + where[(l2, c2)] - where[(l2, c1)]) % z == 0:
                cycles += z
    return cycles


# layer orders

def _orders(sets, rng):
    """Pass-1 and pass-2 column orders per layer.

    Layer L writes first the columns that layer L + 2 reads, and layer L + 2 reads those columns last, in the
    order they were written, so a column written in slot i is read at position 36 - k + i (k shared columns).
    """
    in_layer = [[c for c in range(COLUMNS) if l in sets[c]] for l in range(LAYERS)]
    writes = []
    for layer in range(LAYERS):
        ahead = set(in_layer[(layer + 2) % LAYERS])
        shared = [c for c in in_layer[layer] if c in ahead]
        rest = [c for c in in_layer[layer] if c not in ahead]
        writes.append([shared[i] for i in rng.permutation(len(shared))]
                      + [rest[i] for i in rng.permutation(len(rest))])
    reads = []
    for layer in range(LAYERS):
        behind = (layer - 2) % LAYERS
        late = [c for c in writes[behind] if layer in sets[c]]
        early = [c for c in in_layer[layer] if c not in late]
        reads.append([early[i] for i in rng.permutation(len(early))] + late)
    return reads, writes


def _parity_rank(code):
    index = code.cell_index()
    m = code.rows
    dense = np.zeros((m, m), dtype=np.uint8)
    rows = np.broadcast_to(np.arange(LAYERS)[:, None, None] * code.z + np.arange(code.z)[None, None, :], index.shape)
    parity = index >= code.k
    dense[rows[parity], index[parity] - code.k] = 1
    return gf2.rank(dense)


@lru_cache(maxsize=None)
def build(z=256):
    """The shipped code for circulant size z."""
    if z not in CIRC_SIZES:
        raise ValueError(f"circulant size {z} not in {CIRC_SIZES}")
    rng = np.random.default_rng(STRUCTURE_SEED)
    sets = _structure(rng)
    reads, writes = _orders(sets, rng)
    shift_rng = np.random.default_rng([SHIFT_SEED, z])
    info_shift, _ = _assign_shifts([s if c < INFO_COLUMNS else () for c, s in enumerate(sets)], z, shift_rng)

    # Redraw parity shifts until the parity part has rank 16 Z - 1, the rank of H.
    for attempt in range(64):
        shift, _ = _assign_shifts(sets, z, shift_rng, fixed=info_shift)
        columns = np.array(reads, dtype=np.int64)
        shifts = np.array([[shift[(l, c)] for c in reads[l]] for l in range(LAYERS)], dtype=np.int64)
        position = [{c: p for p, c in enumerate(reads[l])} for l in range(LAYERS)]
        write_order = np.array([[position[l][c] for c in writes[l]] for l in range(LAYERS)], dtype=np.int64)
        code = Code(z, columns, shifts, write_order)
        if _parity_rank(code) == code.rows - 1:
            return code
    raise RuntimeError("no full-rank parity part found")


def from_words(z, pass1_words, pass2_words):
    """Code from the 576 + 576 words of the two code-table windows."""
    pass1 = np.asarray(pass1_words, dtype=np.int64)
    columns = (pass1 & 0xFF).reshape(LAYERS, PER_LAYER)
    shifts = ((pass1 >> 8) & 0xFF).reshape(LAYERS, PER_LAYER)
    write_order = (np.asarray(pass2_words, dtype=np.int64) & 0x3F).reshape(LAYERS, PER_LAYER)
    return Code(z, columns, shifts, write_order)


def check(code):
    """Structural rules of the shipped code; returns a list of violations."""
    problems = []
    weights = np.bincount(code.columns.reshape(-1), minlength=COLUMNS)
    if weights.max() != WEIGHT or weights.min() != WEIGHT:
        problems.append("column weight")
    for l in range(LAYERS):
        if len(set(code.columns[l].tolist())) != PER_LAYER:
            problems.append(f"layer {l} repeats a column")
        if sorted(code.write_order[l].tolist()) != list(range(PER_LAYER)):
            problems.append(f"layer {l} pass-2 order is not a permutation")
        if set(code.columns[l].tolist()) & set(code.columns[(l + 1) % LAYERS].tolist()):
            problems.append(f"layers {l} and {(l + 1) % LAYERS} share a column")
    if code.shifts.min() < 0 or code.shifts.max() >= code.z:
        problems.append("shift range")
    return problems


# read-after-write scoreboard

def scoreboard_stalls(code, depth=8, iterations=10):
    """Stall cycles per iteration of the APP scoreboard.

    Pass-1 reads issue one per cycle. Pass-2 slot i of a layer writes at last_read + 1 + depth + i. A read of a
    column with a write still pending waits until the cycle after that write.
    """
    written_at = np.full(COLUMNS, -1, dtype=np.int64)
    cycle = -1
    per_iteration = []
    for _ in range(iterations):
        stalls = 0
        for layer in range(LAYERS):
            for column in code.columns[layer]:
                earliest = cycle + 1
                if written_at[column] >= earliest:
                    stalls += int(written_at[column]) + 1 - earliest
                    earliest = int(written_at[column]) + 1
                cycle = earliest
            slots = code.columns[layer][code.write_order[layer]]
            written_at[slots] = cycle + 1 + depth + np.arange(PER_LAYER)
        per_iteration.append(stalls)
    return per_iteration


def naive_orders(code):
    """Same code with pass 2 in pass-1 order, for comparison."""
    write_order = np.tile(np.arange(PER_LAYER), (LAYERS, 1))
    return Code(code.z, code.columns, code.shifts, write_order)
