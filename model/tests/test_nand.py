import os
import tempfile
import unittest

import numpy as np

from erf_model import bp, code, nand


class ReadRule(unittest.TestCase):
    def test_gray_mapping(self):
        bits = nand.STATE_BITS
        self.assertEqual(len({tuple(row) for row in bits}), 8)
        for state in range(7):
            self.assertEqual(int((bits[state] != bits[state + 1]).sum()), 1)
        self.assertEqual(bits[0].tolist(), [1, 1, 1])

    def test_page_read_of_state_means(self):
        voltage = np.array(nand.STATE_MEANS, dtype=np.int64)
        for page_type in range(3):
            self.assertEqual(nand.page_read(voltage, page_type, [0, 0, 0, 0]).tolist(),
                             nand.STATE_BITS[:, page_type].tolist())

    def test_page_levels_flip_bits(self):
        # the bit of a page changes exactly at its own read levels
        for page_type, levels in enumerate(nand.PAGE_LEVELS):
            flips = [k for k in range(1, 8) if nand.STATE_BITS[k - 1, page_type] != nand.STATE_BITS[k, page_type]]
            self.assertEqual(flips, list(levels))

    def test_threshold_and_offsets(self):
        self.assertEqual(nand.threshold(6, -3), 3620)
        self.assertEqual(nand.threshold(1, 5), 50)
        voltage = np.array([3619, 3620, 3621], dtype=np.int64)
        self.assertEqual(nand.level_sense(voltage, 6, -3).tolist(), [1, 0, 0])
        self.assertEqual(nand.page_read(voltage, nand.MIDDLE, [0, 0, -3, 0]).tolist(), [1, 0, 0])

    def test_soft_series(self):
        self.assertEqual(nand.soft_offsets([0, 5, 0, 0], 4, 3), [[0, 5, 0, 0], [4, 9, 4, 4], [-4, 1, -4, -4]])
        self.assertEqual(nand.soft_offsets([120, 0, 0, 0], 4, 3)[1][0], 124)
        self.assertEqual(nand.soft_offsets([126, 0, 0, 0], 4, 3)[1][0], 127)

    def test_disturb(self):
        image = np.array([-1000, -1, 0, 500], dtype=np.int16)
        self.assertEqual(nand.disturbed(image, 7, 3, 40).tolist(), [-920, 79, 0, 500])
        self.assertEqual(nand.disturbed(image, 7, 0, 40).tolist(), [-1000, -1, 0, 500])


class Images(unittest.TestCase):
    def test_block(self):
        params = nand.BlockParams(seed=3, wordlines=3, programmed=2, stuck=[[10, 1], [11, 0]])
        block = nand.build_block(64, params)
        self.assertEqual(block.images.shape, (3, 9216))
        self.assertEqual(block.images.dtype, np.int16)
        for (wordline, page_type), word in block.codewords.items():
            self.assertFalse(code.build(64).syndrome(word).any())
        self.assertTrue((block.states[2] == 0).all())
        self.assertTrue((block.images[:, 10] == nand.STUCK_ONE).all())
        self.assertTrue((block.images[:, 11] == nand.STUCK_ZERO).all())
        # a fresh block reads back without errors at the default levels, stuck bitlines aside
        for page_type in range(3):
            errors = nand.page_read(block.images[0].astype(np.int64), page_type, [0] * 4) != block.codewords[(0, page_type)]
            errors[[10, 11]] = False
            self.assertEqual(int(errors.sum()), 0)

    def test_effects(self):
        fresh = nand.build_block(64, nand.BlockParams(seed=4, wordlines=2, programmed=2))
        aged = nand.build_block(64, nand.BlockParams(seed=4, wordlines=2, programmed=2, pe_cycles=3000,
                                                     retention=40, coupling=10))
        states = fresh.states[0]
        for state in (1, 7):
            cells = states == state
            shift = aged.images[0][cells].astype(float).mean() - fresh.images[0][cells].astype(float).mean()
            neighbor = 10 * fresh.states[1][cells].mean()
            self.assertAlmostEqual(shift, -40 * state + neighbor, delta=12)
            self.assertGreater(aged.images[0][cells].std(), 1.7 * fresh.images[0][cells].std())
        self.assertGreater(nand.raw_errors(aged, 0, nand.UPPER), nand.raw_errors(fresh, 0, nand.UPPER))

    def test_image_file(self):
        image = np.array([-32768, -1, 0, 1234, 32767], dtype=np.int16)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "wl.hex")
            nand.write_image(path, image)
            self.assertEqual(open(path).read().split(), ["8000", "ffff", "0000", "04d2", "7fff"])
            self.assertTrue((nand.read_image(path) == image).all())


class BeliefPropagation(unittest.TestCase):
    def test_ideal_llrs(self):
        llr = bp.ideal_bin_llrs(nand.LOWER, [0, 0, 0, 0], 6, 7, pe_cycles=2000)
        self.assertEqual(llr.size, 8)
        self.assertTrue((np.diff(llr) < 0).all())
        self.assertGreater(llr[0], 0)
        self.assertLess(llr[7], 0)

    def test_soft_decode_beats_hard(self):
        params = nand.BlockParams(seed=5, wordlines=2, programmed=2, pe_cycles=4000, retention=40, coupling=8)
        block = nand.build_block(64, params)
        voltage = block.images[0].astype(np.int64)
        word = block.codewords[(0, nand.LOWER)]
        c = code.build(64)
        bins = nand.soft_bins(voltage, nand.LOWER, [0, 0, 0, 0], 6, 7)
        llr = bp.ideal_bin_llrs(nand.LOWER, [0, 0, 0, 0], 6, 7, 4000, 40, 8)
        soft = bp.decode(c, llr[bins])
        self.assertTrue(soft.converged)
        self.assertTrue((soft.decisions == word).all())
        hard_bits = nand.page_read(voltage, nand.LOWER, [0, 0, 0, 0])
        hard = bp.decode(c, bp.ideal_bin_llrs(nand.LOWER, [0, 0, 0, 0], 0, 1, 4000, 40, 8)[hard_bits])
        self.assertFalse(hard.converged)


if __name__ == "__main__":
    unittest.main()
