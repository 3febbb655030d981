"""Systematic encoder for the shipped code."""

from functools import lru_cache

import numpy as np

from . import code as code_module
from . import crc, gf2


class Encoder:
    """Parity by elimination over the parity columns of H; free parity bits are zero."""

    def __init__(self, code):
        self.code = code
        m = code.rows
        index = code.cell_index()
        row_of = np.broadcast_to(np.arange(code_module.LAYERS)[:, None, None] * code.z
                                 + np.arange(code.z)[None, None, :], index.shape)
        parity = index >= code.k
        dense = np.zeros((m, 2 * m), dtype=np.uint8)
        dense[row_of[parity], index[parity] - code.k] = 1
        dense[np.arange(m), m + np.arange(m)] = 1
        packed = gf2.pack_rows(dense)
        self.pivots = np.array(gf2.row_echelon(packed, m), dtype=np.int64)
        self.rank = self.pivots.size
        transform = gf2.unpack_rows(packed, 2 * m)[:, m:]
        self.solve_rows = gf2.pack_rows(transform[:self.rank])
        self.check_rows = gf2.pack_rows(transform[self.rank:])

    def encode_bits(self, info):
        info = np.asarray(info, dtype=np.uint8)
        codeword = np.zeros(self.code.n, dtype=np.uint8)
        codeword[:self.code.k] = info
        syndrome = gf2.pack_vector(self.code.syndrome(codeword).reshape(-1))
        if gf2.parity_of_and(self.check_rows, syndrome).any():
            raise ValueError("information word outside the code")
        parity = np.zeros(self.code.rows, dtype=np.uint8)
        parity[self.pivots] = gf2.parity_of_and(self.solve_rows, syndrome)
        codeword[self.code.k:] = parity
        if self.code.syndrome(codeword).any():
            raise AssertionError("encoder produced a nonzero syndrome")
        return codeword

    def encode_page(self, page):
        if len(page) != self.code.k // 8:
            raise ValueError("page size")
        return self.encode_bits(crc.bits_from_page(page))


@lru_cache(maxsize=None)
def encoder(z):
    return Encoder(code_module.build(z))


def random_page(z, rng):
    """Random data page of 16 Z bytes sealed with its CRC-32C."""
    return crc.seal(rng.integers(0, 256, size=16 * z, dtype=np.uint8).tobytes())


def codeword_page(codeword, z):
    return crc.page_from_bits(np.asarray(codeword[:128 * z], dtype=np.uint8))
