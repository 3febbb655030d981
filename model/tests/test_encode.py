import unittest

import numpy as np

from erf_model import crc, encode


class Crc(unittest.TestCase):
    def test_check_value(self):
        self.assertEqual(crc.crc32c(b"123456789"), 0xE3069283)
        self.assertEqual(crc.crc32c(b""), 0)

    def test_seal(self):
        page = crc.seal(bytes(range(256)) * 4)
        self.assertTrue(crc.good(page))
        self.assertEqual(int.from_bytes(page[-4:], "little"), crc.crc32c(page[:-4]))
        broken = bytearray(page)
        broken[17] ^= 0x10
        self.assertFalse(crc.good(broken))

    def test_bit_order(self):
        bits = np.zeros(64, dtype=np.uint8)
        bits[9] = 1
        bits[63] = 1
        page = crc.page_from_bits(bits)
        self.assertEqual(page[1], 0x02)
        self.assertEqual(page[7], 0x80)
        self.assertTrue((crc.bits_from_page(page) == bits).all())


class Encoding(unittest.TestCase):
    def test_codewords(self):
        rng = np.random.default_rng(11)
        for z in (64, 128, 256):
            enc = encode.encoder(z)
            self.assertEqual(enc.rank, 16 * z - 1)
            page = encode.random_page(z, rng)
            word = enc.encode_page(page)
            self.assertEqual(word.size, 144 * z)
            self.assertFalse(enc.code.syndrome(word).any())
            self.assertEqual(encode.codeword_page(word, z), page)
            self.assertTrue(crc.good(encode.codeword_page(word, z)))

    def test_linear(self):
        rng = np.random.default_rng(12)
        enc = encode.encoder(64)
        a = rng.integers(0, 2, 128 * 64).astype(np.uint8)
        b = rng.integers(0, 2, 128 * 64).astype(np.uint8)
        self.assertTrue((enc.encode_bits(a ^ b) == (enc.encode_bits(a) ^ enc.encode_bits(b))).all())

    def test_all_ones_is_codeword(self):
        c = encode.encoder(64).code
        self.assertFalse(c.syndrome(np.ones(c.n, dtype=np.uint8)).any())

    def test_single_error_detected(self):
        enc = encode.encoder(64)
        word = enc.encode_bits(np.zeros(128 * 64, dtype=np.uint8))
        word[1234] ^= 1
        self.assertEqual(int(enc.code.syndrome(word).sum()), 4)


if __name__ == "__main__":
    unittest.main()
