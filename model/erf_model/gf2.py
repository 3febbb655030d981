"""Dense GF(2) linear algebra on bit-packed rows."""

import numpy as np


def pack_rows(matrix):
    """Pack a 0/1 matrix into uint64 words along its rows, column 0 in bit 0 of word 0."""
    matrix = np.asarray(matrix, dtype=np.uint8)
    rows, cols = matrix.shape
    width = (cols + 63) // 64 * 64
    padded = np.zeros((rows, width), dtype=np.uint8)
    padded[:, :cols] = matrix
    packed = np.packbits(padded, axis=1, bitorder="little")
    return packed.view("<u8").copy()


def unpack_rows(packed, cols):
    bits = np.unpackbits(packed.view(np.uint8), axis=1, bitorder="little")
    return bits[:, :cols]


def pack_vector(bits):
    return pack_rows(np.asarray(bits, dtype=np.uint8)[None, :])[0]


def row_echelon(packed, cols):
    """Reduce packed rows in place to reduced row echelon form.

    Returns the pivot column of each of the first rank rows.
    """
    rows = packed.shape[0]
    rank = 0
    pivots = []
    for col in range(cols):
        if rank == rows:
            break
        word = col >> 6
        mask = np.uint64(1) << np.uint64(col & 63)
        hits = np.flatnonzero(packed[rank:, word] & mask)
        if hits.size == 0:
            continue
        pivot = rank + hits[0]
        if pivot != rank:
            packed[[rank, pivot]] = packed[[pivot, rank]]
        others = np.flatnonzero(packed[:, word] & mask)
        others = others[others != rank]
        if others.size:
            packed[others, word:] ^= packed[rank, word:]
        pivots.append(col)
        rank += 1
    return pivots


def rank(matrix):
    packed = pack_rows(matrix)
    return len(row_echelon(packed, matrix.shape[1]))


def parity_of_and(packed_rows, packed_vector):
    """Row-wise parity of (row AND vector) for packed rows."""
    both = packed_rows & packed_vector[None, :]
    return (np.bitwise_count(both).sum(axis=1) & 1).astype(np.uint8)
