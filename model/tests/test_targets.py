import json
import os
import tempfile
import unittest

from erf_model import bp, crc, flow, regs, stressed, targets


def lines(folder, name):
    with open(os.path.join(folder, name)) as handle:
        return handle.read().splitlines()


class TargetCases(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.summary = targets.generate(64, cls.folder.name, workers=1, size=6)

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def test_case_files(self):
        for which in targets.PROGRAMS:
            folder = os.path.join(self.folder.name, which)
            stimulus = lines(folder, "stimulus.txt")
            jobs = [line for line in stimulus if line.startswith("job")]
            self.assertEqual(len(jobs), 3 * 6)
            self.assertEqual([line for line in stimulus if line.startswith("wait")],
                             [f"wait {n}" for n in range(1, 7)])
            self.assertTrue(all(line.endswith(" 0") for line in stimulus if line.startswith("apb")))
            self.assertEqual(len(lines(folder, "expected_cpl.hex")), 4 * 6)
            self.assertEqual(len(lines(folder, "expected_pages.txt")), 6 * (1 + 64))
            self.assertEqual(lines(folder, "faults.txt"), [])

    def test_records_match_reads_and_pages(self):
        for which in targets.PROGRAMS:
            folder = os.path.join(self.folder.name, which)
            records = [int(word, 16) for word in lines(folder, "expected_cpl.hex")]
            reads = [int(line.split()[0]) for line in lines(folder, "expected_reads.txt")]
            written = [line for line in lines(folder, "expected_dram.txt") if line.startswith("page")]
            corrected = []
            for index in range(6):
                beat0 = records[4 * index]
                self.assertEqual(beat0 & 0xFFFF, index)
                self.assertEqual((beat0 >> 24) & 0x3F, reads.count(index))
                self.assertLessEqual(reads.count(index), 63)
                if (beat0 >> 16) & 7 == flow.OUTCOME["corrected"]:
                    corrected.append(index)
            self.assertEqual([int(line.split()[1]) for line in written], corrected)
            self.assertEqual(self.summary[which]["recovered"], len(corrected))
            self.assertEqual(len(self.summary[which]["misses"]), 6 - len(corrected))

    def test_corrected_pages_are_the_programmed_pages(self):
        folder = os.path.join(self.folder.name, "adaptive")
        expected = lines(folder, "expected_pages.txt")
        written = lines(folder, "expected_dram.txt")
        for start in range(0, len(written), 65):
            index = int(written[start].split()[1])
            self.assertEqual(written[start:start + 65], expected[index * 65:index * 65 + 65])
            page = b"".join(int(line, 16).to_bytes(16, "little") for line in written[start + 1:start + 65])
            self.assertTrue(crc.good(page))

    def test_adaptive_case_setup(self):
        folder = os.path.join(self.folder.name, "adaptive")
        with open(os.path.join(folder, "case.json")) as handle:
            case = json.load(handle)
        self.assertEqual(case["programs"], {"1": targets.ADAPTIVE_PROGRAM})
        self.assertTrue(all(job["program"] == 1 for job in case["jobs"]))
        first = case["jobs"][0]
        address, offsets = lines(folder, "expected_reads.txt")[0].split()[1:]
        read = flow.parse_descriptor(int(address, 16), int(offsets, 16))
        seed = bp.ideal_center(first["page_type"], targets.TYPICAL_WEAR, targets.TYPICAL_RETENTION,
                               targets.TYPICAL_COUPLING)
        self.assertEqual((read["kind"], read["offsets"]), (0, seed))
        self.assertEqual(read["wordline"], first["wordline"])

    def test_adaptive_arithmetic_and_tables(self):
        with open(os.path.join(self.folder.name, "adaptive", "case.json")) as handle:
            case = json.load(handle)
        self.assertEqual(int(case["registers"]["DEC_OFFSET"], 16), targets.DECODER_ARITHMETIC)
        self.assertEqual(case["llr_tables"]["5"], targets.neighbor_table())
        self.assertEqual(len(case["llr_tables"]["5"]), 16)
        self.assertTrue(all(-15 <= value <= 15 for table in case["llr_tables"].values() for value in table))
        opcodes = [step["op"] for step in targets.ADAPTIVE_PROGRAM]
        neighbor = opcodes.index("neighbor")
        self.assertEqual(targets.ADAPTIVE_PROGRAM[neighbor + 1]["neighbor"], 1)
        self.assertEqual(targets.ADAPTIVE_PROGRAM[neighbor + 1]["llr"], targets.NEIGHBOR_TABLE)

    def test_split_by_die_matches_one_engine(self):
        # the jobs of the written case, run in one engine in order and in one engine per die
        with open(os.path.join(self.folder.name, "adaptive", "case.json")) as handle:
            case = json.load(handle)
        with open(os.path.join(self.folder.name, "adaptive", "summary.json")) as handle:
            rows = json.load(handle)
        split = targets.model_figures(case, workers=2)
        self.assertEqual(split, targets.figures(rows))

    def test_step_words_load(self):
        for index, step in enumerate(targets.ADAPTIVE_PROGRAM + stressed.STATIC_PROGRAM):
            word = regs.step_word(step)
            self.assertTrue(regs.step_valid(word), index)

    def test_figures(self):
        rows = [{"tag": n, "channel": 0, "die": 1, "page_type": 0, "wordline": 0, "outcome": "corrected",
                 "reason": "none", "good": True, "reads": reads} for n, reads in enumerate((1, 3, 3, 7))]
        rows.append(dict(rows[0], tag=4, outcome="uncorrectable", reason="exhausted", good=False, reads=62))
        result = targets.figures(rows)
        self.assertEqual((result["recovered"], result["median_reads"]), (4, 3.0))
        self.assertEqual(result["read_histogram"], {"1": 1, "3": 2, "7": 1})
        self.assertEqual([miss["tag"] for miss in result["misses"]], [4])


if __name__ == "__main__":
    unittest.main()
