"""Soft assembler, valley fit and LLR calibration, in the integer rules of the calibration document."""

from dataclasses import dataclass

import numpy as np

from . import nand

# sweep and valley fit
SWEEP_SENSES = 16
SWEEP_CENTER = 8
HISTOGRAM_BINS = SWEEP_SENSES - 1
FIT_FRACTION = 4
COUNT_MAX = 0xFFFF

# LLR calibration
SMOOTHING = 1
MANTISSA_BITS = 4
LOG_FRACTION = 5
SCALE_MULTIPLIER = 3
SCALE_SHIFT = 6
LLR_LIMIT = 15
LOG2_TABLE = tuple(int(np.floor((1 << LOG_FRACTION) * np.log2(1 + m / (1 << MANTISSA_BITS)) + 0.5))
                   for m in range(1 << MANTISSA_BITS))

NEIGHBOR_LEVEL = 4
CLASSES = 16


def saturate_offset(value):
    return max(-128, min(127, int(value)))


# soft and sweep series

def soft_steps(first, count):
    """Multipliers of delta for reads first .. first + count - 1 of a soft series."""
    return [(0, 1, -1, 2, -2, 3, -3)[i] for i in range(first, first + count)]


def soft_series(center, delta, first, count):
    """Offsets of soft reads first .. first + count - 1 around center; every slot moves."""
    return [[saturate_offset(c + delta * k) for c in center] for k in soft_steps(first, count)]


def sweep_series(center, sweep_step):
    """Slot-0 offsets of the 16 level senses of one swept threshold."""
    return [saturate_offset(center + sweep_step * (i - SWEEP_CENTER)) for i in range(SWEEP_SENSES)]


# soft assembler

@dataclass
class SoftBuffer:
    """One soft buffer: bins per cell, the map of words written, arrivals and bin counts."""

    cells: int
    soft_bits: int = 3
    bins: np.ndarray = None
    written: np.ndarray = None
    arrivals: int = 0
    total: int = 0
    bin_counts: np.ndarray = None

    def __post_init__(self):
        self.bins = np.zeros(self.cells, dtype=np.int64)
        self.written = np.zeros(self.cells // 256, dtype=bool)

    def setup(self, total, clear):
        """A step starts on the buffer: arrivals that complete it, and whether it loads afresh."""
        if clear:
            self.written[:] = False
            self.arrivals = 0
        self.total = total
        self.bin_counts = None

    def fold(self, bits, beats=None):
        """Fold one response. beats: beats that reached the buffer (short packet), all by default.

        A word is loaded by its first write since the map was cleared and added to afterwards, whatever the order in
        which reads arrive. Only whole words are written.
        """
        bits = np.asarray(bits, dtype=np.int64)
        words = self.cells // 256 if beats is None else beats // 2
        top = (1 << self.soft_bits) - 1
        for word in range(words):
            cells = slice(256 * word, 256 * word + 256)
            if self.written[word]:
                self.bins[cells] = np.minimum(self.bins[cells] + bits[cells], top)
            else:
                self.bins[cells] = bits[cells]
                self.written[word] = True
        if beats is None:
            self.arrivals += 1
            if self.arrivals == self.total:
                self.bin_counts = np.bincount(self.bins, minlength=8)[:8]


# valley fit

def histogram(counts):
    """The 15 bins of a sweep: rises of the ones count between neighboring senses, negative rises as 0."""
    counts = np.asarray(counts, dtype=np.int64)
    return np.maximum(counts[1:] - counts[:-1], 0)


def smallest_bin(bins):
    """Compare tree over the bins; of two equal values the lower index wins."""
    nodes = [(int(v), i) for i, v in enumerate(bins)]
    while len(nodes) > 1:
        paired = []
        for j in range(0, len(nodes) - 1, 2):
            left, right = nodes[j], nodes[j + 1]
            paired.append(right if right[0] < left[0] else left)
        if len(nodes) % 2:
            paired.append(nodes[-1])
        nodes = paired
    return nodes[0][1]


def divide_fraction(numerator, denominator, bits=FIT_FRACTION):
    """Restoring shift-subtract division, numerator < denominator: floor(numerator * 2^bits / denominator)."""
    if not 0 <= numerator < denominator:
        raise ValueError("fraction out of range")
    remainder, quotient = numerator, 0
    for _ in range(bits):
        remainder <<= 1
        quotient <<= 1
        if remainder >= denominator:
            remainder -= denominator
            quotient |= 1
    return quotient


@dataclass
class Valley:
    position: int          # bin index with FIT_FRACTION fraction bits
    offset: int            # new offset of the threshold
    edge: bool
    flat: bool
    smallest: int
    curvature: int = 0


def fit_valley(counts, center, sweep_step, flat_limit):
    """New offset of one swept threshold from its 16 ones counts."""
    counts = np.minimum(np.asarray(counts, dtype=np.int64), COUNT_MAX)
    bins = histogram(counts)
    m = smallest_bin(bins)
    one = 1 << FIT_FRACTION
    edge = m in (0, HISTOGRAM_BINS - 1)
    flat = False
    curvature = 0
    if edge:
        position = m * one
    else:
        left, middle, right = int(bins[m - 1]), int(bins[m]), int(bins[m + 1])
        curvature = left + right - 2 * middle
        if curvature <= flat_limit:
            flat = True
            run = 1
            while m + run < HISTOGRAM_BINS and int(bins[m + run]) == middle:
                run += 1
            position = m * one + (run - 1) * (one // 2)
        else:
            numerator = left - right
            fraction = divide_fraction(abs(numerator), 2 * curvature)
            position = m * one + (fraction if numerator >= 0 else -fraction)

    # bin i lies between senses i and i + 1, so its middle is at (i - 7.5) steps from the center
    moved = sweep_step * (2 * position - (2 * SWEEP_CENTER - 1) * one)
    shift = FIT_FRACTION + 1
    offset = saturate_offset(center + ((moved + (1 << (shift - 1))) >> shift))
    return Valley(position, offset, edge, flat, m, curvature)


# LLR calibration

def log2_fixed(value):
    """log2 with LOG_FRACTION fraction bits from the leading one and a mantissa table; value >= 1."""
    if value < 1:
        raise ValueError("log2 of zero")
    exponent = int(value).bit_length() - 1
    mantissa = ((int(value) << MANTISSA_BITS) >> exponent) & ((1 << MANTISSA_BITS) - 1)
    return (exponent << LOG_FRACTION) + LOG2_TABLE[mantissa]


def llr_entry(cells, ones):
    """Calibrated LLR of one class: scaled, smoothed log2 of decided-0 against decided-1 cells."""
    zeros = int(cells) - int(ones)
    difference = log2_fixed(zeros + SMOOTHING) - log2_fixed(int(ones) + SMOOTHING)
    # round the magnitude half up, so a class and its complement get opposite entries
    magnitude = min(LLR_LIMIT, (abs(difference) * SCALE_MULTIPLIER + (1 << (SCALE_SHIFT - 1))) >> SCALE_SHIFT)
    return -magnitude if difference < 0 else magnitude


def llr_table(tally_cells, tally_ones):
    return [llr_entry(tally_cells[c], tally_ones[c]) for c in range(CLASSES)]


def llr_from_nats(values):
    """Table entries for real LLRs in nats, on the calibration scale (SCALE per bit)."""
    scale = SCALE_MULTIPLIER * (1 << LOG_FRACTION) / (1 << SCALE_SHIFT) / np.log(2.0)
    return [int(max(-LLR_LIMIT, min(LLR_LIMIT, np.floor(v * scale + 0.5)))) for v in values]


def neighbor_bits(voltage):
    """Neighbor read: level sense of read level 4 at offset 0 of wordline + 1."""
    return nand.level_sense(voltage, NEIGHBOR_LEVEL, 0)
