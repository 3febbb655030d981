"""CRC-32C (Castagnoli, reflected, initial value and final XOR 0xFFFFFFFF)."""

import numpy as np

POLY_REFLECTED = 0x82F63B78
CHECK_VALUE = 0xE3069283


def _table():
    table = np.zeros(256, dtype=np.uint32)
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (POLY_REFLECTED if value & 1 else 0)
        table[byte] = value
    return [int(v) for v in table]


TABLE = _table()


def crc32c(data, value=0):
    value ^= 0xFFFFFFFF
    for byte in bytes(data):
        value = TABLE[(value ^ byte) & 0xFF] ^ (value >> 8)
    return value ^ 0xFFFFFFFF


def seal(page):
    """Write the CRC of bytes 0 .. len - 5 little-endian into the last four bytes."""
    page = bytearray(page)
    page[-4:] = crc32c(page[:-4]).to_bytes(4, "little")
    return bytes(page)


def good(page):
    page = bytes(page)
    return crc32c(page[:-4]) == int.from_bytes(page[-4:], "little")


def page_from_bits(bits):
    """Data page from information cells, cell 8k + b in bit b of byte k."""
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


def bits_from_page(page):
    return np.unpackbits(np.frombuffer(bytes(page), dtype=np.uint8), bitorder="little")
