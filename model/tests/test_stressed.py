import os
import tempfile
import unittest

import numpy as np

from erf_model import bp, cases, code, decoder, flow, nand, stressed


class StressedSet(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.chosen, cls.verdicts = stressed.select(64, size=6, workers=1)

    def test_selection_rule(self):
        self.assertEqual(len(self.chosen), 6)
        self.assertEqual(self.verdicts["candidates"], self.verdicts["hard"] + self.verdicts["bound"] + 6)
        order = list(stressed.candidates())
        self.assertEqual(self.chosen, sorted(self.chosen, key=order.index))
        index, wordline, page_type = self.chosen[0]
        _, _, _, pe, retention, coupling, _, _ = stressed.DIES[index]
        block = stressed._block(64, index)
        cells = block.images[wordline].astype(np.int64)
        word = block.codewords[(wordline, page_type)]
        hard = decoder.decode(code.build(64), stressed.HARD_TABLE, nand.page_read(cells, page_type, [0] * 4))
        self.assertFalse(hard.converged and (hard.decisions == word).all())
        center = bp.ideal_center(page_type, pe, retention, coupling)
        llr = bp.ideal_bin_llrs(page_type, center, 6, 7, pe, retention, coupling)
        soft = bp.decode(code.build(64), llr[nand.soft_bins(cells, page_type, center, 6, 7)])
        self.assertTrue(soft.converged and (soft.decisions == word).all())

    def test_repeatable(self):
        again, verdicts = stressed.select(64, size=6, workers=2)
        self.assertEqual((again, verdicts), (self.chosen, self.verdicts))

    def test_measured_case_files(self):
        description = stressed.set_case(64, self.chosen, self.verdicts)
        self.assertEqual(len(description["jobs"]), 6)
        with tempfile.TemporaryDirectory() as folder:
            jobs = cases.run(description, folder)
            dies = flow.DieArray(64, description["dies"])
            with open(os.path.join(folder, "expected_pages.txt")) as handle:
                lines = handle.read().splitlines()
            self.assertEqual(len(lines), 6 * (1 + 64))
            page = dies.expected_page(jobs[2])
            self.assertEqual(lines[2 * 65].split()[:2], ["page", "2"])
            self.assertEqual(int(lines[2 * 65 + 1], 16), int.from_bytes(page[:16], "little"))
            with open(os.path.join(folder, "stimulus.txt")) as handle:
                stimulus = handle.read().splitlines()
            self.assertEqual(sum(line.startswith("wait") for line in stimulus), 6)

    def test_static_program_reads(self):
        description = stressed.set_case(64, self.chosen, self.verdicts)
        rows = stressed.reference(description, limit=2)
        for row in rows:
            self.assertIn(row["reads"], (1, 2, 3, 4, 11))
            self.assertEqual(row["good"], row["outcome"] == "corrected")
        summary = stressed.report(rows)
        self.assertEqual(summary["recovered"] + len(summary["missed"]), 2)


if __name__ == "__main__":
    unittest.main()
