import math
import unittest

import numpy as np

from erf_model import calib


class Series(unittest.TestCase):
    def test_soft_order_and_saturation(self):
        self.assertEqual(calib.soft_steps(0, 7), [0, 1, -1, 2, -2, 3, -3])
        self.assertEqual(calib.soft_steps(3, 2), [2, -2])
        offsets = calib.soft_series([0, 120, -120, 5], 4, 0, 7)
        self.assertEqual(offsets[1], [4, 124, -116, 9])
        self.assertEqual(offsets[5], [12, 127, -108, 17])
        self.assertEqual(offsets[6], [-12, 108, -128, -7])

    def test_sweep_series(self):
        self.assertEqual(calib.sweep_series(0, 3), [3 * (i - 8) for i in range(16)])
        high = calib.sweep_series(100, 10)
        self.assertEqual(high[0], 20)
        self.assertEqual(high[10:], [120, 127, 127, 127, 127, 127])
        self.assertEqual(calib.sweep_series(-120, 5)[:3], [-128, -128, -128])


class SoftAssembler(unittest.TestCase):
    def test_any_arrival_order_gives_the_same_bins(self):
        rng = np.random.default_rng(4)
        reads = [rng.integers(0, 2, 2048) for _ in range(7)]
        expected = np.sum(reads, axis=0)
        for order in ([0, 1, 2, 3, 4, 5, 6], [6, 5, 4, 3, 2, 1, 0], list(rng.permutation(7))):
            buffer = calib.SoftBuffer(2048)
            buffer.setup(7, clear=True)
            for index in order:
                self.assertIsNone(buffer.bin_counts)
                buffer.fold(reads[index])
            self.assertTrue((buffer.bins == expected).all())
            self.assertEqual(buffer.bin_counts.tolist(), np.bincount(expected, minlength=8).tolist())

    def test_extension_adds_to_held_reads(self):
        rng = np.random.default_rng(5)
        reads = [rng.integers(0, 2, 512) for _ in range(5)]
        buffer = calib.SoftBuffer(512)
        buffer.setup(3, clear=True)
        for bits in reads[:3]:
            buffer.fold(bits)
        buffer.setup(5, clear=False)
        buffer.fold(reads[4])
        self.assertIsNone(buffer.bin_counts)
        buffer.fold(reads[3])
        self.assertTrue((buffer.bins == np.sum(reads, axis=0)).all())
        self.assertEqual(int(buffer.bin_counts.sum()), 512)

    def test_two_soft_bits_saturate(self):
        buffer = calib.SoftBuffer(256, soft_bits=2)
        buffer.setup(5, clear=True)
        for _ in range(5):
            buffer.fold(np.ones(256, dtype=np.int64))
        self.assertEqual(set(buffer.bins.tolist()), {3})

    def test_short_packet_writes_whole_words_only(self):
        buffer = calib.SoftBuffer(1024)
        buffer.setup(1, clear=True)
        buffer.fold(np.ones(1024, dtype=np.int64), beats=5)
        self.assertEqual(buffer.written.tolist(), [True, True, False, False])
        self.assertEqual(int(buffer.bins.sum()), 512)
        self.assertEqual(buffer.arrivals, 0)


class ValleyFit(unittest.TestCase):
    @staticmethod
    def counts_of(bins, start=1000):
        return [start] + list(start + np.cumsum(bins))

    def test_histogram_clamps_falls(self):
        self.assertEqual(calib.histogram([5, 9, 8, 20]).tolist(), [4, 0, 12])

    def test_compare_tree_prefers_lower_index(self):
        self.assertEqual(calib.smallest_bin([5, 3, 3, 7]), 1)
        self.assertEqual(calib.smallest_bin([9] * 14 + [1]), 14)
        rng = np.random.default_rng(2)
        for _ in range(200):
            bins = rng.integers(0, 6, 15)
            self.assertEqual(calib.smallest_bin(bins), int(np.argmin(bins)))

    def test_divider(self):
        rng = np.random.default_rng(3)
        for _ in range(500):
            denominator = int(rng.integers(1, 1 << 18))
            numerator = int(rng.integers(0, denominator))
            self.assertEqual(calib.divide_fraction(numerator, denominator), numerator * 16 // denominator)
        self.assertEqual(calib.divide_fraction(1, 2), 8)
        with self.assertRaises(ValueError):
            calib.divide_fraction(4, 4)

    def test_parabola_vertex(self):
        for vertex in (3.3, 6.0, 7.8, 11.5):
            bins = [int(round(40 * (i - vertex) ** 2)) + 20 for i in range(15)]
            valley = calib.fit_valley(self.counts_of(bins), 0, 4, 0)
            self.assertFalse(valley.edge or valley.flat)
            self.assertLessEqual(abs(valley.position / 16 - vertex), 1 / 16 + 0.02, vertex)
            self.assertEqual(valley.offset, math.floor(4 * (valley.position / 16 - 7.5) + 0.5))

    def test_worked_example(self):
        # bins 40, 10, 20 around bin 5: curvature 40, numerator 20, fraction 20 * 16 / 80 = 4
        bins = [90, 90, 90, 80, 40, 10, 20, 50, 90, 90, 90, 90, 90, 90, 90]
        valley = calib.fit_valley(self.counts_of(bins), -7, 6, 0)
        self.assertEqual((valley.smallest, valley.curvature, valley.position), (5, 40, 84))
        # -7 + 6 * (84 / 16 - 7.5) = -20.5, rounded up to -20
        self.assertEqual(valley.offset, -20)

    def test_flat_valley_takes_middle_of_run(self):
        bins = [50, 40, 30, 20, 6, 6, 6, 12, 30, 40, 50, 60, 70, 80, 90]
        steep = calib.fit_valley(self.counts_of(bins), 0, 4, 0)
        self.assertFalse(steep.flat)
        self.assertEqual(steep.position, 4 * 16 + 8)
        flat = calib.fit_valley(self.counts_of(bins), 0, 4, 14)
        self.assertTrue(flat.flat)
        self.assertEqual(flat.position, 5 * 16)
        self.assertEqual(flat.offset, -10)
        self.assertEqual(calib.fit_valley(self.counts_of(bins), 0, 4, 13).flat, False)

    def test_edges(self):
        low = calib.fit_valley(self.counts_of([1] + [5] * 14), 10, 4, 0)
        self.assertTrue(low.edge)
        self.assertEqual((low.position, low.offset), (0, -20))
        high = calib.fit_valley(self.counts_of([5] * 14 + [1]), 120, 4, 0)
        self.assertTrue(high.edge)
        self.assertEqual((high.position, high.offset), (224, 127))


class LlrCalibration(unittest.TestCase):
    def test_log2_table(self):
        self.assertEqual(calib.LOG2_TABLE[:4], (0, 3, 5, 8))
        self.assertEqual(calib.LOG2_TABLE[15], 31)
        for value in (1, 2, 4, 1024, 65536):
            self.assertEqual(calib.log2_fixed(value), 32 * int(math.log2(value)))
        for value in range(1, 70000, 7):
            self.assertLess(abs(calib.log2_fixed(value) / 32 - math.log2(value)), 0.11)

    def test_entries(self):
        self.assertEqual(calib.llr_entry(0, 0), 0)
        self.assertEqual(calib.llr_entry(100, 10), 5)
        self.assertEqual(calib.llr_entry(100, 90), -5)
        self.assertEqual(calib.llr_entry(36864, 0), 15)
        self.assertEqual(calib.llr_entry(36864, 36864), -15)
        self.assertEqual(calib.llr_entry(3, 0), 3)
        rng = np.random.default_rng(8)
        for _ in range(300):
            cells = int(rng.integers(0, 36865))
            ones = int(rng.integers(0, cells + 1))
            self.assertEqual(calib.llr_entry(cells, ones), -calib.llr_entry(cells, cells - ones))
            exact = 1.5 * math.log2((cells - ones + 1) / (ones + 1))
            self.assertLessEqual(abs(calib.llr_entry(cells, ones) - max(-15, min(15, exact))), 0.5 + 0.33)

    def test_table_and_nats(self):
        cells = [1000, 500, 0, 20] + [0] * 12
        ones = [1, 250, 0, 20] + [0] * 12
        self.assertEqual(calib.llr_table(cells, ones)[:4], [13, 0, 0, -7])
        self.assertEqual(calib.llr_from_nats([math.log(2) * 4, -math.log(2) * 4, 0, 40]), [6, -6, 0, 15])


if __name__ == "__main__":
    unittest.main()
