import os
import tempfile
import unittest

import numpy as np

from erf_model import code


class CodeStructure(unittest.TestCase):
    def test_shipped_rules(self):
        for z in code.CIRC_SIZES:
            c = code.build(z)
            self.assertEqual(code.check(c), [], z)
            self.assertEqual(c.columns.shape, (16, 36))
            self.assertLess(int(c.shifts.max()), z)

    def test_no_four_cycles(self):
        for z in code.CIRC_SIZES:
            self.assertEqual(code.count_four_cycles(code.build(z)), 0, z)

    def test_structure_shared_between_sizes(self):
        small, large = code.build(64), code.build(256)
        self.assertTrue((np.sort(small.columns, axis=1) == np.sort(large.columns, axis=1)).all())

    def test_reproducible(self):
        first = code.build(64)
        code.build.cache_clear()
        second = code.build(64)
        self.assertTrue((first.columns == second.columns).all())
        self.assertTrue((first.shifts == second.shifts).all())
        self.assertTrue((first.write_order == second.write_order).all())

    def test_words_round_trip(self):
        c = code.build(128)
        back = code.from_words(128, c.pass1_words(), c.pass2_words())
        self.assertTrue((back.columns == c.columns).all())
        self.assertTrue((back.shifts == c.shifts).all())
        self.assertTrue((back.write_order == c.write_order).all())
        words = c.pass1_words()
        self.assertEqual(int(words[35]) >> 16, 1)
        self.assertEqual(int(words[34]) >> 16, 0)
        self.assertEqual(int(words[0]) & 0xFF, int(c.columns[0, 0]))

    def test_hex_files(self):
        c = code.build(64)
        with tempfile.TemporaryDirectory() as folder:
            prefix = os.path.join(folder, "code")
            c.write_hex(prefix)
            with open(prefix + "_p1.hex") as handle:
                lines = handle.read().split()
            self.assertEqual(len(lines), 576)
            self.assertEqual(int(lines[5], 16), int(c.pass1_words()[5]))
            with open(prefix + "_p2.hex") as handle:
                self.assertEqual(len(handle.read().split()), 576)

    def test_record(self):
        record = code.build(64).as_record()
        self.assertEqual(record.size, 576)
        self.assertEqual(int(record["last"].sum()), 16)


class Scoreboard(unittest.TestCase):
    def test_shipped_table_never_stalls(self):
        for z in code.CIRC_SIZES:
            c = code.build(z)
            for depth in range(6, 13):
                self.assertEqual(sum(code.scoreboard_stalls(c, depth, 3)), 0, (z, depth))

    def test_stall_arithmetic(self):
        # Every layer reads columns 0..35 in one order, so each layer start waits for the previous layer's first write.
        columns = np.tile(np.arange(36), (16, 1))
        same = code.Code(64, columns, np.zeros((16, 36), dtype=np.int64), np.tile(np.arange(36), (16, 1)))
        for depth in (6, 8, 10):
            self.assertEqual(code.scoreboard_stalls(same, depth, 3), [15 * (depth + 1)] + [16 * (depth + 1)] * 2)

    def test_poor_order_stalls(self):
        c = code.build(64)
        rng = np.random.default_rng(1)
        shuffled = code.Code(64, np.array([rng.permutation(row) for row in c.columns]), c.shifts,
                             np.tile(np.arange(36), (16, 1)))
        self.assertGreater(code.scoreboard_stalls(shuffled, 10, 2)[1], 0)


if __name__ == "__main__":
    unittest.main()
