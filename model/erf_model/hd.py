"""Hard decoder: column table, bit-flip core, frame classes and the status record."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import code as code_module
from . import crc

LAYERS = code_module.LAYERS
COLUMNS = code_module.COLUMNS
WEIGHT = code_module.WEIGHT
ENTRIES = COLUMNS * WEIGHT
GROUP_BITS = 1024
BEAT_BITS = 256

STALE = 6
SCHEDULE_ENTRIES = 32
DEFAULT_SCHEDULE = (4,) + (3,) * 31
ITER_CAP = 20
ERASED_LIMIT = 0x200
ZERO_LIMIT = 0x200

# outcomes
CLEAN, CORRECTED, UNCORRECTABLE, CRC_MISMATCH, ERASED, ALL_ZERO, LENGTH = range(7)
OUTCOME_NAMES = ("clean", "corrected", "uncorrectable", "crc_mismatch", "erased", "all_zero", "length")

# stop rules
STOP_NONE, STOP_ZERO, STOP_STUCK, STOP_CAP = range(4)
STOP_NAMES = ("none", "zero", "no_progress", "cap")

# status record fields, (low bit, width)
RECORD_FIELDS = {
    "tag": (0, 16),
    "outcome": (16, 3),
    "stop": (19, 2),
    "iterations": (21, 5),
    "weight_in": (32, 13),
    "weight_out": (48, 13),
    "flips_up": (64, 16),
    "flips_down": (80, 16),
    "beats": (96, 16),
}


def in_beats(z):
    return COLUMNS * z // BEAT_BITS


def out_beats(z):
    return code_module.INFO_COLUMNS * z // BEAT_BITS


def groups(z):
    return COLUMNS * z // GROUP_BITS


# column table

def column_table(z):
    """Entries of the shipped code, shape (576, 2) of (layer, shift), entry 4c + k ordered by layer in column c."""
    shipped = code_module.build(z)
    entries = [[] for _ in range(COLUMNS)]
    for layer in range(LAYERS):
        for position in range(code_module.PER_LAYER):
            column = int(shipped.columns[layer, position])
            entries[column].append((layer, int(shipped.shifts[layer, position])))
    table = np.array([sorted(column) for column in entries], dtype=np.int64)
    if table.shape != (COLUMNS, WEIGHT, 2):
        raise AssertionError("column weight of the shipped code")
    return table.reshape(ENTRIES, 2)


def table_words(table):
    """APB words of COLUMN[e]: bits 11:8 layer, 7:0 shift."""
    table = np.asarray(table, dtype=np.int64)
    return (table[:, 0] << 8) | table[:, 1]


def table_from_words(z, words):
    words = np.asarray(words, dtype=np.int64)
    return np.stack([(words >> 8) & 0xF, (words & 0xFF) % z], axis=1)


def check_rows(z, table):
    """Syndrome bit of each of the four checks of every cell, shape (N, 4); layer l is bits l Z to l Z + Z - 1."""
    table = np.asarray(table, dtype=np.int64).reshape(COLUMNS, WEIGHT, 2)
    cell = np.arange(COLUMNS * z)
    column = cell // z
    row = cell % z
    layer = table[column, :, 0]
    shift = table[column, :, 1]
    return layer * z + (row[:, None] - shift) % z


def syndrome(checks, bits, z):
    ones = np.flatnonzero(np.asarray(bits, dtype=np.uint8))
    return (np.bincount(checks[ones].reshape(-1), minlength=LAYERS * z) & 1).astype(np.uint8)


# bit-flip core

@dataclass
class CoreResult:
    decisions: np.ndarray
    syndrome: np.ndarray
    iterations: int
    stop: int
    steps: int                  # steps whose commits were applied
    trace: list = field(default_factory=list)   # (flips, syndrome weight after the commit) per applied step

    @property
    def weight(self):
        return int(self.syndrome.sum())

    @property
    def zero(self):
        return not self.syndrome.any()


class Core:
    """Bit flipping over groups of 1,024 cells with a syndrome D steps stale."""

    def __init__(self, z, table=None, stale=STALE):
        self.z = z
        self.n = COLUMNS * z
        self.groups = groups(z)
        self.stale = stale
        if not 1 <= stale < self.groups:
            raise ValueError(f"stale window {stale} must be 1 to {self.groups - 1}")
        self.table = column_table(z) if table is None else np.asarray(table, dtype=np.int64)
        self.checks = check_rows(z, self.table)
        self.by_group = np.ascontiguousarray(
            self.checks.reshape(self.groups, GROUP_BITS, WEIGHT).transpose(0, 2, 1)).astype(np.intp)

    def syndrome(self, bits):
        return syndrome(self.checks, bits, self.z)

    def decode(self, received, schedule=DEFAULT_SCHEDULE, cap=ITER_CAP, arrival=None, trace=False):
        if not 1 <= cap <= 31:
            raise ValueError("iteration cap must be 1 to 31")
        received = np.asarray(received, dtype=np.uint8)
        decisions = received.copy()
        now = self.syndrome(received) if arrival is None else np.array(arrival, dtype=np.uint8)
        seen = now.copy()
        pending = deque()
        recent = deque([0] * self.stale, maxlen=self.stale)
        steps = []
        for iteration in range(cap):
            threshold = schedule[iteration]
            quiet = sum(recent) == 0
            for group in range(self.groups):
                while len(pending) >= self.stale:
                    np.bitwise_xor.at(seen, pending.popleft(), 1)

                rows = self.by_group[group]
                base = group * GROUP_BITS
                energy = (seen[rows[0]] + seen[rows[1]] + seen[rows[2]] + seen[rows[3]]
                          + (decisions[base:base + GROUP_BITS] ^ received[base:base + GROUP_BITS]))
                flips = np.flatnonzero(energy >= threshold)

                touched = rows[:, flips].reshape(-1)
                decisions[base + flips] ^= 1
                np.bitwise_xor.at(now, touched, 1)
                pending.append(touched)
                recent.append(flips.size)
                quiet = quiet and flips.size == 0
                if trace:
                    steps.append((int(flips.size), int(now.sum())))
                if not now.any():
                    step = iteration * self.groups + group + 1
                    return CoreResult(decisions, now, iteration + 1, STOP_ZERO, step, steps)

            rest = schedule[iteration + 1:cap]
            if quiet and iteration + 1 < cap and all(threshold <= later for later in rest):
                return CoreResult(decisions, now, iteration + 1, STOP_STUCK, (iteration + 1) * self.groups, steps)
        return CoreResult(decisions, now, cap, STOP_CAP, cap * self.groups, steps)


# frames and records

@dataclass
class Settings:
    cap: int = ITER_CAP
    erased_limit: int = ERASED_LIMIT
    zero_limit: int = ZERO_LIMIT
    schedule: tuple = DEFAULT_SCHEDULE


@dataclass
class Record:
    tag: int = 0
    outcome: int = CLEAN
    stop: int = STOP_NONE
    iterations: int = 0
    weight_in: int = 0
    weight_out: int = 0
    flips_up: int = 0
    flips_down: int = 0
    beats: int = 0

    def pack(self):
        value = 0
        for name, (low, width) in RECORD_FIELDS.items():
            field_value = getattr(self, name)
            if not 0 <= field_value < 1 << width:
                raise ValueError(f"record field {name} = {field_value} out of range")
            value |= field_value << low
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: (value >> low) & ((1 << width) - 1) for name, (low, width) in RECORD_FIELDS.items()})

    def summary(self):
        return (f"tag {self.tag:#06x} {OUTCOME_NAMES[self.outcome]} stop {STOP_NAMES[self.stop]} "
                f"iterations {self.iterations} weight {self.weight_in}->{self.weight_out} "
                f"up {self.flips_up} down {self.flips_down} beats {self.beats}")


@dataclass
class Frame:
    record: Record
    info: np.ndarray        # the K information bits that leave
    decisions: np.ndarray   # all N final bits
    core: CoreResult = None


def crc_good(z, bits):
    return crc.good(crc.page_from_bits(np.asarray(bits[:code_module.INFO_COLUMNS * z], dtype=np.uint8)))


def decode_frame(core, received, settings=None, tag=0, beats=None, length_error=False, trace=False):
    """One frame from its N received bits (missing beats of a short packet already zero)."""
    settings = settings or Settings()
    z = core.z
    received = np.asarray(received, dtype=np.uint8)
    arrival = core.syndrome(received)
    weight_in = int(arrival.sum())
    record = Record(tag=tag, beats=min(in_beats(z) if beats is None else beats, 0xFFFF),
                    weight_in=weight_in, weight_out=weight_in)
    ones = int(received.sum())
    decisions = received
    result = None
    if length_error:
        record.outcome = LENGTH
    elif core.n - ones < settings.erased_limit:
        record.outcome = ERASED
    elif ones < settings.zero_limit:
        record.outcome = ALL_ZERO
    elif weight_in == 0:
        record.outcome = CLEAN if crc_good(z, received) else CRC_MISMATCH
    else:
        result = core.decode(received, settings.schedule, settings.cap, arrival, trace)
        decisions = result.decisions
        record.stop = result.stop
        record.iterations = result.iterations
        record.weight_out = result.weight
        record.flips_up = int((decisions & ~received & 1).sum())
        record.flips_down = int((~decisions & received & 1).sum())
        if not result.zero:
            record.outcome = UNCORRECTABLE
        else:
            record.outcome = CORRECTED if crc_good(z, decisions) else CRC_MISMATCH
    info = decisions[:code_module.INFO_COLUMNS * z].copy()
    return Frame(record, info, decisions, result)


# bit and hex helpers

def bits_to_int(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes(), "little")


def int_to_bits(value, width):
    raw = int(value).to_bytes((width + 7) // 8, "little")
    return np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")[:width].copy()


def hex_words(bits, width=BEAT_BITS):
    """Hex lines of width bits each, the first line holding bits 0 to width - 1, bit 0 rightmost."""
    bits = np.asarray(bits, dtype=np.uint8)
    digits = width // 4
    return [f"{bits_to_int(bits[k:k + width]):0{digits}x}" for k in range(0, bits.size, width)]


def schedule_word(schedule):
    """The 32 thresholds as one 96-bit value, entry i in bits 3i + 2 to 3i."""
    value = 0
    for index, threshold in enumerate(schedule):
        value |= (int(threshold) & 7) << (3 * index)
    return value
