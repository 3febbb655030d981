"""TLC cell-voltage images and the integer read rule of the die model."""

from dataclasses import dataclass, field

import numpy as np

from . import encode

STATES = 8
OFFSET_UNIT = 10
VOLTAGE_MIN = -32768
VOLTAGE_MAX = 32767
STUCK_ONE = VOLTAGE_MIN
STUCK_ZERO = VOLTAGE_MAX

# default read levels 1..7 (index 0 unused) and fresh state distributions, in voltage units
DEFAULT_LEVELS = (None, 0, 850, 1550, 2250, 2950, 3650, 4350)
STATE_MEANS = (-1500, 500, 1200, 1900, 2600, 3300, 4000, 4700)
STATE_SIGMAS = (250.0, 70.0, 70.0, 70.0, 70.0, 70.0, 70.0, 70.0)

# read levels of each page type, slot k senses PAGE_LEVELS[type][k]
PAGE_LEVELS = ((1, 5), (2, 4, 6), (3, 7))
LOWER, MIDDLE, UPPER = 0, 1, 2

# page bits (lower, middle, upper) of each state
STATE_BITS = np.array([[1, 1, 1], [0, 1, 1], [0, 0, 1], [0, 0, 0],
                       [0, 1, 0], [1, 1, 0], [1, 0, 0], [1, 0, 1]], dtype=np.uint8)

WEAR_REFERENCE = 3000
DISTURB_CEIL = 0


def state_of_bits(lower, middle, upper):
    code = (np.asarray(lower, np.int64) << 2) | (np.asarray(middle, np.int64) << 1) | np.asarray(upper, np.int64)
    lookup = np.zeros(8, dtype=np.int64)
    for state, bits in enumerate(STATE_BITS):
        lookup[(bits[0] << 2) | (bits[1] << 1) | bits[2]] = state
    return lookup[code]


@dataclass
class BlockParams:
    seed: int = 1
    wordlines: int = 4
    programmed: int = 4
    pe_cycles: int = 0
    retention: int = 0        # downward shift per state step
    coupling: int = 0         # upward shift per state step of wordline + 1
    stuck: list = field(default_factory=list)   # [bitline, 0 or 1]

    @classmethod
    def from_dict(cls, values):
        known = {k: values[k] for k in cls.__dataclass_fields__ if k in values}
        return cls(**known)


def sigmas(pe_cycles):
    return np.array(STATE_SIGMAS) * (1.0 + pe_cycles / WEAR_REFERENCE)


def state_means(retention):
    return np.array(STATE_MEANS, dtype=np.float64) - retention * np.arange(STATES)


@dataclass
class Block:
    z: int
    params: BlockParams
    pages: dict        # (wordline, page type) -> data page bytes
    codewords: dict    # (wordline, page type) -> codeword bits
    states: np.ndarray     # (wordlines, N)
    images: np.ndarray     # (wordlines, N) int16


def build_block(z, params, address=(0, 0, 0, 0), given=None):
    """Program a block. address = (channel, die, plane, block) and the seed pick its data and noise.

    given maps (wordline, page type) to codewords to program instead of random pages, as for a parity member.
    """
    enc = encode.encoder(z)
    n = enc.code.n
    rng = np.random.default_rng([params.seed, *address])
    states = np.zeros((params.wordlines, n), dtype=np.int64)
    pages, codewords = {}, {}
    for wordline in range(params.programmed):
        bits = []
        for page_type in (LOWER, MIDDLE, UPPER):
            if given is not None:
                word = np.asarray(given[(wordline, page_type)], dtype=np.uint8)
                page = encode.codeword_page(word, z)
            else:
                page = encode.random_page(z, rng)
                word = enc.encode_page(page)
            pages[(wordline, page_type)] = page
            codewords[(wordline, page_type)] = word
            bits.append(word)
        states[wordline] = state_of_bits(*bits)

    means = state_means(params.retention)
    spread = sigmas(params.pe_cycles)
    voltage = means[states] + spread[states] * rng.standard_normal(states.shape)
    neighbor = np.zeros_like(states)
    neighbor[:-1] = states[1:]
    voltage += params.coupling * neighbor
    images = np.clip(np.rint(voltage), VOLTAGE_MIN, VOLTAGE_MAX).astype(np.int16)
    for bitline, value in params.stuck:
        images[:, bitline] = STUCK_ONE if value else STUCK_ZERO
    return Block(z, params, pages, codewords, states, images)


def parity_codewords(blocks):
    """XOR of the codewords of the data members' blocks, page by page."""
    keys = set(blocks[0].codewords)
    if any(set(block.codewords) != keys for block in blocks):
        raise ValueError("stripe members must program the same pages")
    parity = {}
    for key in keys:
        word = np.zeros_like(blocks[0].codewords[key])
        for block in blocks:
            word ^= block.codewords[key]
        parity[key] = word
    return parity


def write_image(path, image):
    words = np.asarray(image, dtype=np.int64) & 0xFFFF
    with open(path, "w") as handle:
        handle.write("\n".join(np.char.mod("%04x", words).tolist()) + "\n")


def read_image(path):
    with open(path) as handle:
        values = np.array([int(word, 16) for word in handle.read().split()], dtype=np.int64)
    return np.where(values >= 0x8000, values - 0x10000, values).astype(np.int16)


# read rule

def threshold(level, offset):
    return DEFAULT_LEVELS[level] + OFFSET_UNIT * int(offset)


def disturbed(image, reads_before, disturb_reads, disturb_step):
    voltage = image.astype(np.int64)
    if disturb_reads > 0:
        shift = disturb_step * (reads_before // disturb_reads)
        voltage = np.where(voltage < DISTURB_CEIL, voltage + shift, voltage)
    return voltage


def level_sense(voltage, level, offset):
    return (voltage < threshold(level, offset)).astype(np.uint8)


def page_read(voltage, page_type, offsets):
    """A cell reads 1 when an even number of the page's thresholds lie at or below its voltage."""
    above = np.zeros(voltage.shape, dtype=np.int64)
    for slot, level in enumerate(PAGE_LEVELS[page_type]):
        above += voltage >= threshold(level, offsets[slot])
    return ((above & 1) == 0).astype(np.uint8)


def soft_offsets(center, delta, reads):
    """Offsets of the reads of a soft series: center plus delta times 0, +1, -1, +2, -2, +3, -3."""
    steps = (0, 1, -1, 2, -2, 3, -3)[:reads]
    return [[max(-128, min(127, c + delta * k)) for c in center] for k in steps]


def soft_bins(voltage, page_type, center, delta, reads):
    bins = np.zeros(voltage.shape, dtype=np.int64)
    for offsets in soft_offsets(center, delta, reads):
        bins += page_read(voltage, page_type, offsets)
    return bins


def raw_errors(block, wordline, page_type, offsets=(0, 0, 0, 0)):
    bits = page_read(block.images[wordline].astype(np.int64), page_type, offsets)
    return int((bits != block.codewords[(wordline, page_type)]).sum())
