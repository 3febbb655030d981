import filecmp
import glob
import os
import re
import tempfile
import unittest

import numpy as np

from erf_model import cases, flow, regs

from .engine_cases import block_of, case, job, reads_of, run, trace_names

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HEADER = os.path.join(ROOT, "rtl", "common", "erf_defs.vh")
CASE_FOLDER = os.path.join(ROOT, "dv", "tests", "cases")


def header_fields():
    fields = {}
    with open(HEADER) as handle:
        for name, high, low in re.findall(r"`define\s+(ERF_\w+)\s+(\d+)(?::(\d+))?\s*$", handle.read(), re.M):
            fields[name] = (int(high), int(low) if low else int(high))
    return fields


def field_value(word, position):
    high, low = position
    return (word >> low) & ((1 << (high - low + 1)) - 1)


class Layouts(unittest.TestCase):
    def test_completion_matches_header(self):
        f = header_fields()
        record = flow.Completion(tag=0xBEEF, outcome=3, reason=2, reads=37, iterations=29, weight_valid=1, steps=300,
                                 weight=4095, c01=1234, c10=4321, offsets=[-1, 2, -128, 127], last_step=13,
                                 decodes=7, trace=[(3, 1), (2, 8)])
        beats = record.beats()
        self.assertEqual(field_value(beats[0], f["ERF_CPL_TAG"]), 0xBEEF)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_OUTCOME"]), 3)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_REASON"]), 2)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_READS"]), 37)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_ITERS"]), 29)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_WEIGHT_VALID"]), 1)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_STEPS"]), 255)
        self.assertEqual(field_value(beats[0], f["ERF_CPL_WEIGHT"]), 4095)
        self.assertEqual(field_value(beats[1], f["ERF_CPL_CNT01"]), 1234)
        self.assertEqual(field_value(beats[1], f["ERF_CPL_CNT10"]), 4321)
        self.assertEqual(field_value(beats[2], f["ERF_CPL_OFFSETS"]), 0x7F80_02FF)
        self.assertEqual(field_value(beats[2], f["ERF_CPL_LAST_STEP"]), 13)
        self.assertEqual(field_value(beats[2], f["ERF_CPL_DECODES"]), 7)
        self.assertEqual(field_value(beats[2], f["ERF_CPL_TRACE_COUNT"]), 2)
        self.assertEqual(beats[3], 0x2831)
        self.assertEqual(beats[2] >> 56, 0)
        self.assertEqual(beats[2] & (0xF << 36), 0)
        many = flow.Completion(tag=1, outcome=3, trace=[(1, 1)] * 300)
        self.assertEqual(field_value(many.beats()[2], f["ERF_CPL_TRACE_COUNT"]), 255)
        self.assertEqual(len(hex(many.beats()[3])) - 2, 16)

    def test_descriptor_matches_header(self):
        f = header_fields()
        address, offsets = flow.descriptor(1, 6, 15, 7, 1, 2, 0xABCD, 0xFED, [-1, 2, 3, -128], tag=45)
        for name, value in (("ERF_RD_TAG", 45), ("ERF_RD_KIND", 1), ("ERF_RD_LEVEL", 6), ("ERF_RD_CHAN", 15),
                            ("ERF_RD_DIE", 7), ("ERF_RD_PLANE", 1), ("ERF_RD_PTYPE", 2), ("ERF_RD_BLOCK", 0xABCD),
                            ("ERF_RD_WL", 0xFED), ("ERF_RD_BEAT_KIND", 0)):
            self.assertEqual(field_value(address, f[name]), value, name)
        self.assertEqual(field_value(offsets, f["ERF_RD_BEAT_KIND"]), 1)
        self.assertEqual(field_value(offsets, f["ERF_RD_OFFSETS"]), 0x8003_02FF)
        self.assertEqual(flow.parse_descriptor(address, offsets)["offsets"], [-1, 2, 3, -128])

    def test_job_matches_header(self):
        f = header_fields()
        job = {"tag": 0x1234, "program": 5, "channel": 9, "die": 6, "plane": 1, "page_type": 2, "block": 0x4321,
               "wordline": 0xABC, "deadline": 0xDEADBEEF, "budget": 63, "defect": 2, "dram": 0x123456789000}
        beats = [data for _, data in flow.job_beats(job)]
        for name, beat, value in (("ERF_JOB_TAG", 0, 0x1234), ("ERF_JOB_PROG", 0, 5), ("ERF_JOB_CHAN", 0, 9),
                                  ("ERF_JOB_DIE", 0, 6), ("ERF_JOB_PLANE", 0, 1), ("ERF_JOB_PTYPE", 0, 2),
                                  ("ERF_JOB_BLOCK", 0, 0x4321), ("ERF_JOB_WL", 0, 0xABC),
                                  ("ERF_JOB_DEADLINE", 1, 0xDEADBEEF), ("ERF_JOB_BUDGET", 1, 63),
                                  ("ERF_JOB_DEFECT", 1, 2), ("ERF_JOB_DRAM", 2, 0x123456789000)):
            self.assertEqual(field_value(beats[beat], f[name]), value, name)
        self.assertEqual(flow.job_fields(beats), job)

    def test_step_word_matches_header(self):
        f = header_fields()
        word = regs.step_word({"op": "soft", "fail": 16, "iter": 30, "llr": 3, "reads": 7, "extend": 1,
                               "neighbor": 1, "delta": -4, "mask": 9, "sweep_step": 200, "oset": 31, "adaptive": 1})
        for name, value in (("ERF_STEP_OPCODE", 3), ("ERF_STEP_FAIL_TGT", 16), ("ERF_STEP_ITER", 30),
                            ("ERF_STEP_LLR_SEL", 3), ("ERF_STEP_ADAPTIVE", 1), ("ERF_STEP_OSET", 31),
                            ("ERF_STEP_READS", 7), ("ERF_STEP_EXTEND", 1), ("ERF_STEP_NEIGHBOR", 1),
                            ("ERF_STEP_DELTA", 0xFC), ("ERF_STEP_THR_MASK", 9), ("ERF_STEP_SWEEP_STEP", 200)):
            self.assertEqual(field_value(word, f[name]), value, name)

    def test_reserved_step_bits_match_header(self):
        f = header_fields()
        self.assertNotIn("ERF_STEP_CALIBRATED", f)
        for name in ("ERF_STEP_RSVD_LO", "ERF_STEP_RSVD_HI"):
            high, low = f[name]
            mask = ((1 << (high - low + 1)) - 1) << low
            self.assertEqual(regs.STEP_USED & mask, 0, name)
            self.assertFalse(regs.step_valid(regs.step_word({"op": "hard", "fail": 1, "iter": 5}) | (1 << low)))


class Steps(unittest.TestCase):
    def test_validity(self):
        self.assertTrue(regs.step_valid(regs.step_word({"op": "hard", "fail": 16, "iter": 1})))
        self.assertTrue(regs.step_valid(regs.step_word({"op": "sweep", "fail": 3, "mask": 1, "sweep_step": 4})))
        self.assertTrue(regs.step_valid(0))
        self.assertFalse(regs.step_valid(7))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "hard", "fail": 17, "iter": 5})))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "hard", "fail": 1, "iter": 0})))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "hard", "fail": 1, "iter": 31})))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "soft", "fail": 1, "iter": 5, "reads": 4})))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "soft", "fail": 1, "iter": 5, "reads": 5}), 2))
        self.assertFalse(regs.step_valid(regs.step_word({"op": "hard", "fail": 1, "iter": 5}) | (1 << 28)))
        self.assertFalse(regs.step_valid(1 << 60))

    def test_log_ratio_bin(self):
        self.assertEqual([flow.log_bin(x) for x in (0, 1, 2, 3, 7, 8)], [0, 1, 1, 2, 3, 3])
        self.assertEqual(flow.bias_bin(0, 0), 8)
        self.assertEqual(flow.bias_bin(1, 0), 9)
        self.assertEqual(flow.bias_bin(3, 1), 9)
        self.assertEqual(flow.bias_bin(0, 1000), 0)
        self.assertEqual(flow.bias_bin(60000, 0), 15)
        self.assertEqual(flow.bias_bin(1, 2), 8)


class RegisterWrites(unittest.TestCase):
    def setUp(self):
        self.regs = regs.Registers(64)

    def test_program_half_check(self):
        base = regs.PROGRAMS + (3 * 16 + 2) * 8
        self.assertTrue(self.regs.write(base, regs.step_word({"op": "hard", "fail": 4, "iter": 9})))
        self.assertFalse(self.regs.write(base, regs.step_word({"op": "hard", "fail": 4, "iter": 0})))
        self.assertFalse(self.regs.write(base + 4, 1 << 30))
        self.assertEqual(regs.step_fields(self.regs.step(3, 2))["iter"], 9)

    def test_code_table_guard(self):
        self.regs.write(regs.TABLE_VALID, 0xFF)
        self.assertTrue(self.regs.write(regs.CODE_P1 + 8, 0x123))
        self.assertEqual(self.regs.registers[regs.TABLE_VALID], 0xFE)
        self.regs.write(regs.CTRL, 1)
        self.assertFalse(self.regs.write(regs.CODE_P2, 5))
        self.assertEqual(int(self.regs.code_p1[2]), 0x123)

    def test_tables(self):
        self.regs.write(regs.LLR + (2 * 4 + 1) * 4, 0x1F0F_0110)
        self.assertEqual(self.regs.llr[2, 4:8].tolist(), [0x10, 0x01, 0x0F, 0x1F])
        self.regs.write(regs.BIAS + (1 * 16 + 3 * 4 + 2) * 4, 0x80_7F_FF_01)
        self.assertEqual(self.regs.bias[1, 3, 8:12].tolist(), [1, -1, 127, -128])
        self.regs.write(regs.OFFSET_SETS + (5 * 4 + 2) * 4, 0x01_02_FE_FF)
        self.assertEqual(self.regs.offset_set(5, 2), [-1, -2, 2, 1])
        self.regs.write(regs.DEFECT + 0x2000 + 8, 0x8000_0001)
        self.assertTrue(self.regs.defect[1, 64] and self.regs.defect[1, 95] and not self.regs.defect[1, 65])
        self.assertEqual(regs.retry_index(15, 7, 1, 3), 1023)

    def test_errors(self):
        self.assertFalse(self.regs.write(0x000, 1))
        self.assertFalse(self.regs.write(0x03C, 1))
        self.assertFalse(self.regs.write(0x0A60, 1))
        self.assertFalse(self.regs.write(0x8000 + 4 * 288, 1))
        self.assertTrue(self.regs.write(0x07C, 3))


class JobStream(unittest.TestCase):
    def engine(self, **registers):
        table = regs.Registers(64)
        table.write(regs.TABLE_VALID, registers.get("valid", 0x1F))
        table.write(regs.CTRL, registers.get("enable", 1))
        return flow.Engine(64, table, flow.DieArray(64, []))

    def job(self, **fields):
        values = {"tag": 7, "deadline": 10, "budget": 1, "dram": 0x400}
        values.update(fields)
        return flow.job_beats(values)

    def reasons(self, engine, beats):
        results, _ = engine.feed(beats)
        return [(r.completion.tag, {v: k for k, v in flow.REASON.items()}[r.completion.reason]) for r in results]

    def test_validation_order(self):
        e = self.engine()
        self.assertEqual(self.reasons(e, self.job(budget=0, dram=0x10)), [(7, "field")])
        self.assertEqual(self.reasons(e, self.job(dram=0x10)), [(7, "align")])
        self.assertEqual(self.reasons(e, self.job(defect=3)), [(7, "field")])
        self.assertEqual(self.reasons(e, self.job(defect=1, budget=0)), [(7, "unloaded")])
        self.assertEqual(self.reasons(e, self.job(defect=2, budget=0)), [(7, "unloaded")])
        self.assertEqual(self.reasons(e, self.job(defect=0, budget=0)), [(7, "field")])
        self.assertEqual(self.reasons(e, self.job(defect=3, budget=0)), [(7, "field")])
        self.assertEqual(self.reasons(e, self.job(reserved=[0, 0, 1 << 63])), [(7, "field")])
        self.assertEqual(self.reasons(self.engine(enable=0), self.job(budget=0)), [(7, "unloaded")])
        self.assertEqual(self.reasons(self.engine(valid=0xEF), self.job()), [(7, "unloaded")])

    def test_tlast_framing(self):
        e = self.engine()
        short = self.job(tag=1, budget=0, tlast=[0, 1])
        missing = self.job(tag=2, budget=0, tlast=[0, 0, 0])
        swallowed = self.job(tag=3, budget=0)
        after = self.job(tag=4, budget=0)
        self.assertEqual(self.reasons(e, short + missing + swallowed + after),
                         [(1, "tlast"), (2, "tlast"), (4, "field")])
        results, pending = e.feed(self.job(tag=5, tlast=[0, 0]))
        self.assertEqual((results, pending), ([], True))


class ProgramRules(unittest.TestCase):
    hard = {"0": [{"op": "hard", "fail": 1, "iter": 1, "oset": 0},
                  {"op": "hard", "fail": 16, "iter": 1, "oset": 1}]}

    def test_budget_refusal_writes_a_trace_entry(self):
        (result,), _ = run(case(self.hard, [job(budget=1)]))
        completion = result.completion
        self.assertEqual((completion.reason, completion.steps, completion.last_step, completion.reads),
                         (flow.REASON["budget"], 1, 0, 1))
        self.assertEqual(trace_names(completion), [(0, "decode_fail"), (1, "budget")])
        self.assertEqual(completion.trace_count, 2)

    def test_rerun_counts_as_a_start(self):
        (result,), _ = run(case(self.hard, [job(budget=3)]), faults={0: "short"})
        completion = result.completion
        self.assertEqual((completion.steps, completion.reads, completion.decodes), (3, 3, 2))
        self.assertEqual(trace_names(completion), [(0, "packet_rerun"), (0, "decode_fail"), (1, "decode_fail")])

    def test_rerun_at_budget(self):
        (result,), _ = run(case(self.hard, [job(budget=1)]), faults={0: "long"})
        completion = result.completion
        self.assertEqual((completion.outcome, completion.reason),
                         (flow.OUTCOME["uncorrectable"], flow.REASON["budget"]))
        self.assertEqual((completion.steps, completion.reads, completion.decodes), (1, 1, 0))
        self.assertEqual(trace_names(completion), [(0, "packet_rerun"), (0, "budget")])

    def test_erased_wins_over_all_zero(self):
        limits = {"ERASED_LIMIT": 0xFFFF, "ZERO_LIMIT": 0xFFFF}
        (result,), _ = run(case(self.hard, [job()], registers=limits))
        self.assertEqual(result.completion.outcome, flow.OUTCOME["erased"])
        (result,), _ = run(case(self.hard, [job()], registers={"ZERO_LIMIT": 0xFFFF}))
        self.assertEqual(result.completion.reason, flow.REASON["dead_die"])

    def test_offsets_beat_carries_every_slot(self):
        sets = {"0": {"0": [3, -4, 5, -6]}, "1": {"0": [120, -128, 127, 1]}}
        (result,), _ = run(case(self.hard, [job(page_type=0)], offset_sets=sets))
        self.assertEqual([r["offsets"] for r in reads_of(result)], [[3, -4, 5, -6], [120, -128, 127, 1]])

    def test_early_escalation_wins_over_a_holding_iteration(self):
        # A defect cell maps to LLR 0, which reads as 0, so the first iteration holds on the codeword while the
        # channel hard decision of that cell, stuck at 1, still fails its four checks.
        probe = block_of(case({}, []))
        cell = int(np.flatnonzero(probe.codewords[(1, 1)] == 0)[0])
        die = {"channel": 0, "die": 0, "blocks": [{"plane": 0, "block": 0, "seed": 3, "wordlines": 3,
                                                   "programmed": 3, "stuck": [[cell, 1]]}]}
        program = {"0": [{"op": "hard", "fail": 16, "iter": 5, "oset": 0}]}
        bias = {"1": {str(k): [7] * 16 for k in range(4)}}
        outcomes = []
        for limit in (3, 4):
            description = case(program, [job(defect=1)], dies=[die], defects={"0": [cell]}, bias=bias,
                               registers={"SYND_LIMIT": limit})
            (result,), _ = run(description)
            outcomes.append(result.completion)
        escalated, corrected = outcomes
        self.assertEqual((corrected.outcome, corrected.iterations, corrected.weight), (flow.OUTCOME["corrected"], 1, 4))
        self.assertEqual((escalated.outcome, escalated.reason),
                         (flow.OUTCOME["uncorrectable"], flow.REASON["dead_die"]))
        self.assertEqual((escalated.iterations, escalated.c01, escalated.c10, escalated.weight), (1, 0, 0, 4))
        self.assertEqual(escalated.offsets, [0, 0, 0, 0])
        self.assertEqual(trace_names(escalated), [(0, "early_raid")])


class CaseFiles(unittest.TestCase):
    def test_cases_generate_and_repeat(self):
        paths = sorted(glob.glob(os.path.join(CASE_FOLDER, "*.json")))
        self.assertGreaterEqual(len(paths), 8)
        with tempfile.TemporaryDirectory() as first, tempfile.TemporaryDirectory() as second:
            for path in paths:
                cases.run_file(path, first)
            cases.run_file(paths[0], second)
            name = os.path.splitext(os.path.basename(paths[0]))[0]
            compared = filecmp.dircmp(os.path.join(first, name), os.path.join(second, name))
            self.assertEqual(compared.diff_files, [])
            self.assertIn("expected_cpl.hex", compared.same_files)

    def test_corrected_page_and_retry_state(self):
        case = cases.load(os.path.join(CASE_FOLDER, "hard_adaptive.json"))
        with tempfile.TemporaryDirectory() as folder:
            results = cases.run(case, folder)
            dies = flow.DieArray(64, case["dies"])
            job = case["jobs"][0]
            address, page = results[0].dram
            self.assertEqual(address, int(job["dram"], 16))
            self.assertEqual(page, dies.expected_page(job))
            second = results[1].reads[0]
            self.assertEqual(flow.parse_descriptor(*second)["offsets"], results[0].completion.offsets)
            with open(os.path.join(folder, "stimulus.txt")) as handle:
                lines = handle.read().splitlines()
            self.assertIn("wait 2", lines)
            self.assertTrue(all(line.split()[0] in ("apb", "job", "wait") for line in lines))


if __name__ == "__main__":
    unittest.main()
