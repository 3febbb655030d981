"""Codewords for the hard decoder: independent bit errors, and hard reads of the NAND model."""

import numpy as np

from . import encode, nand

# Seeds of the block's targets. The study and the generated tests draw from other seeds.
TARGET_SEEDS = {0.001: range(1000, 2000), 0.002: range(2000, 3000), 0.003: range(3000, 4000),
                0.004: range(4000, 5000), 0.005: range(5000, 6000), 0.006: range(6000, 7000)}
STUDY_SEED_BASE = 100000


def rng_of(z, seed):
    return np.random.default_rng([z, seed])


def codeword(z, rng, crc_good=True):
    """(codeword, page) of a random page; with crc_good False the page's CRC field is off by one bit."""
    page = bytearray(encode.random_page(z, rng))
    if not crc_good:
        page[-1] ^= 0x80
    return encode.encoder(z).encode_page(bytes(page)), bytes(page)


def bit_errors(word, rate, rng):
    return word ^ (rng.random(word.size) < rate).astype(np.uint8)


def frame(z, seed, rate, crc_good=True):
    """(received, codeword) of one seed: the page is drawn first, then one uniform per cell for the errors."""
    rng = rng_of(z, seed)
    word, _ = codeword(z, rng, crc_good)
    return bit_errors(word, rate, rng), word


def nand_reads(z, seed=1, wordlines=2, pe_cycles=2500, retention=15, coupling=5):
    """(received, codeword) of every page of a NAND model block, read hard at the default levels."""
    params = nand.BlockParams(seed=seed, wordlines=wordlines, programmed=wordlines, pe_cycles=pe_cycles,
                              retention=retention, coupling=coupling)
    block = nand.build_block(z, params)
    reads = []
    for wordline in range(wordlines):
        voltage = block.images[wordline].astype(np.int64)
        for page_type in (nand.LOWER, nand.MIDDLE, nand.UPPER):
            received = nand.page_read(voltage, page_type, (0, 0, 0, 0))
            reads.append((received, block.codewords[(wordline, page_type)]))
    return reads

