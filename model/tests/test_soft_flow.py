import unittest

from erf_model import calib, code, decoder, flow, nand, regs

from .engine_cases import case, job, reads_of, run, trace_names, voltage

SOFT3 = [8, 3, -3, -8]
SOFT5 = [9, 5, 1, -1, -5, -9]
SOFT7 = [10, 6, 3, 0, 0, -3, -6, -10]
TABLES = {"1": SOFT3, "2": SOFT5, "3": SOFT7, "5": SOFT7 + [12, 8, 4, 1, -1, -4, -8, -12]}


def ladder(delta=6, limit=1):
    return {"0": [{"op": "hard", "fail": 1, "iter": limit, "oset": 0},
                  {"op": "soft", "fail": 2, "iter": limit, "llr": 1, "reads": 3, "extend": 1, "delta": delta},
                  {"op": "soft", "fail": 3, "iter": limit, "llr": 2, "reads": 5, "extend": 1, "delta": delta},
                  {"op": "soft", "fail": 16, "iter": limit, "llr": 3, "reads": 7, "extend": 1, "delta": delta}]}


def constant_bias(amount):
    return {"1": {str(k): [amount] * 16 for k in range(4)}}


class SoftLadder(unittest.TestCase):
    def test_small_bias_extends_to_seven_reads(self):
        description = case(ladder(delta=8), [job()], llr_tables=TABLES, bias=constant_bias(1))
        (result,), (context,) = run(description)
        completion = result.completion
        self.assertEqual((completion.outcome, completion.reads, completion.steps, completion.decodes),
                         (flow.OUTCOME["uncorrectable"], 7, 4, 4))
        self.assertEqual([r["offsets"] for r in reads_of(result)], calib.soft_series([0, 0, 0, 0], 8, 0, 7))
        expected = nand.soft_bins(voltage(description, 1), 1, [0, 0, 0, 0], 8, 7)
        self.assertTrue((context.buffer.bins == expected).all())
        self.assertEqual(completion.offsets, [4, 4, 4, 4])
        self.assertEqual(completion.trace_count, 4)

    def test_bias_of_half_delta_reads_afresh(self):
        description = case(ladder(), [job()], llr_tables=TABLES, bias=constant_bias(3))
        (result,), _ = run(description)
        offsets = [r["offsets"] for r in reads_of(result)]
        self.assertEqual(result.completion.reads, 1 + 3 + 5 + 7)
        self.assertEqual(offsets[1:4], calib.soft_series([3] * 4, 6, 0, 3))
        self.assertEqual(offsets[4:9], calib.soft_series([6] * 4, 6, 0, 5))
        self.assertEqual(offsets[9:], calib.soft_series([9] * 4, 6, 0, 7))

    def test_mixed_ladder(self):
        # bias 2 per failed decode: extend at 2, read afresh at 4, extend again at 6 around 4
        description = case(ladder(), [job()], llr_tables=TABLES, bias=constant_bias(2))
        (result,), (context,) = run(description)
        offsets = [r["offsets"] for r in reads_of(result)]
        self.assertEqual(result.completion.reads, 1 + 2 + 5 + 2)
        self.assertEqual(offsets[1:3], calib.soft_series([0] * 4, 6, 1, 2))
        self.assertEqual(offsets[3:8], calib.soft_series([4] * 4, 6, 0, 5))
        self.assertEqual(offsets[8:], calib.soft_series([4] * 4, 6, 5, 2))
        expected = nand.soft_bins(voltage(description, 1), 1, [4] * 4, 6, 7)
        self.assertTrue((context.buffer.bins == expected).all())

    def test_other_delta_reads_afresh(self):
        programs = ladder()
        programs["0"][2]["delta"] = 5
        (result,), _ = run(case(programs, [job()], llr_tables=TABLES))
        self.assertEqual(result.completion.reads, 1 + 2 + 5 + 7)
        self.assertEqual([r["offsets"][0] for r in reads_of(result)][3:8], [0, 5, -5, 10, -10])

    def test_rerun_reloads_the_whole_step(self):
        programs = {"0": ladder()["0"][:2]}
        programs["0"][1]["fail"] = 16
        (result,), _ = run(case(programs, [job()], llr_tables=TABLES), faults={1: "short"})
        completion = result.completion
        self.assertEqual((completion.reads, completion.steps), (6, 3))
        self.assertEqual([r["offsets"][0] for r in reads_of(result)], [0, 6, -6, 0, 6, -6])
        self.assertEqual(trace_names(completion), [(0, "decode_fail"), (1, "packet_rerun"), (1, "decode_fail")])

    def test_rerun_refused_by_budget(self):
        programs = {"0": ladder()["0"][:2]}
        (result,), _ = run(case(programs, [job(budget=3)], llr_tables=TABLES), faults={2: "long"})
        completion = result.completion
        self.assertEqual((completion.reads, completion.steps, completion.reason), (3, 2, flow.REASON["budget"]))
        self.assertEqual(trace_names(completion), [(0, "decode_fail"), (1, "packet_rerun"), (1, "budget")])

    def test_packet_failure_empties_the_buffer(self):
        programs = ladder()
        programs["0"][1]["fail"] = 2
        programs["0"][2] = {"op": "calibrate", "fail": 3, "iter": 3, "llr": 7}
        programs["0"][3]["fail"] = 16
        (result,), _ = run(case(programs, [job()], llr_tables=TABLES), faults={1: "short", 4: "long"})
        fresh = [6 * k for k in calib.soft_steps(0, 7)]
        self.assertEqual([r["offsets"][0] for r in reads_of(result)][1:], [6, -6, 0, 6, -6] + fresh)
        self.assertEqual(trace_names(result.completion),
                         [(0, "decode_fail"), (1, "packet_rerun"), (1, "packet_fail"), (3, "decode_fail")])

    def test_erased_page_in_a_soft_series(self):
        programs = {"0": [{"op": "soft", "fail": 16, "iter": 5, "llr": 1, "reads": 3, "delta": 4}]}
        (result,), _ = run(case(programs, [job(wordline=3)], llr_tables=TABLES))
        self.assertEqual(result.completion.outcome, flow.OUTCOME["erased"])
        self.assertEqual(result.completion.reads, 3)

    def test_decode_sees_soft_bins(self):
        programs = {"0": [{"op": "soft", "fail": 16, "iter": 30, "llr": 3, "reads": 7, "delta": 5}]}
        description = case(programs, [job(page_type=0)], llr_tables=TABLES)
        (result,), (context,) = run(description)
        bins = nand.soft_bins(voltage(description, 1), 0, [0] * 4, 5, 7)
        reference = decoder.decode(code.build(64), SOFT7 + [0] * 8, bins, reads=7, limit=30)
        self.assertEqual(result.completion.iterations, reference.iterations)
        self.assertEqual((result.completion.c01, result.completion.c10), (reference.c01, reference.c10))
        self.assertEqual(context.buffer.tally_ones.tolist(), reference.tally_ones.tolist())


class Sweep(unittest.TestCase):
    def sweep_case(self, sweep_step, mask=0b111, page_type=1, start=(0, 0, 0, 0)):
        programs = {"0": [{"op": "sweep", "fail": 2, "mask": mask, "sweep_step": sweep_step},
                          {"op": "hard", "fail": 16, "iter": 1, "adaptive": 1},
                          {"op": "hard", "fail": 16, "iter": 1, "oset": 0}]}
        return case(programs, [job(page_type=page_type)], retry_state=[[0, 0, 0, page_type, list(start)]])

    def independent_offsets(self, description, sweep_step, page_type=1, mask=0b111, start=(0, 0, 0, 0)):
        cells = voltage(description, 1)
        offsets, edge = list(start), False
        for k, level in enumerate(nand.PAGE_LEVELS[page_type]):
            if (mask >> k) & 1:
                counts = [int(nand.level_sense(cells, level, start[k] + sweep_step * (i - 8)).sum())
                          for i in range(16)]
                valley = calib.fit_valley(counts, start[k], sweep_step, 0)
                offsets[k] = valley.offset
                edge = edge or valley.edge
        return offsets, edge

    def test_senses_and_fit(self):
        description = self.sweep_case(4)
        (result,), (context,) = run(description)
        reads = reads_of(result)[:48]
        self.assertEqual([r["kind"] for r in reads], [1] * 48)
        self.assertEqual([r["level"] for r in reads], [2] * 16 + [4] * 16 + [6] * 16)
        self.assertEqual([r["offsets"] for r in reads[:16]], [[4 * (i - 8), 0, 0, 0] for i in range(16)])
        offsets, edge = self.independent_offsets(description, 4)
        self.assertFalse(edge)
        self.assertEqual(trace_names(result.completion)[0], (0, "sweep_ok"))
        self.assertEqual(result.completion.offsets, offsets)
        self.assertEqual(reads_of(result)[48]["offsets"], offsets)

    def test_edge_takes_failure_target(self):
        # a window above the valley sees the body of state 6 and its falling side
        description = self.sweep_case(4, mask=0b100, start=(0, 0, 30, 0))
        (result,), _ = run(description)
        offsets, edge = self.independent_offsets(description, 4, mask=0b100, start=(0, 0, 30, 0))
        self.assertTrue(edge)
        self.assertEqual(offsets[2], 30 + 26)
        self.assertEqual(result.completion.reads, 17)
        self.assertEqual(trace_names(result.completion), [(0, "sweep_edge"), (2, "decode_fail")])
        self.assertEqual(reads_of(result)[16]["offsets"], [0, 0, 0, 0])
        self.assertEqual(result.completion.offsets, [0, 0, 0, 0])

    def test_fail_status_on_a_sense_is_a_dead_die(self):
        # the engine stops issuing at the abnormal sense, with CAP reads outstanding behind it at most
        for cap, reads in ((1, 6), (4, 9), (48, 48), (63, 48)):
            description = self.sweep_case(4)
            channel = description["jobs"][0]["channel"]
            description["jobs"].insert(0, {"apb": [[regs.CAP + 4 * channel, cap]]})
            (result,), _ = run(description, faults={5: "fail"})
            completion = result.completion
            self.assertEqual((completion.reason, completion.reads), (flow.REASON["dead_die"], reads), f"CAP {cap}")
            self.assertEqual(len(result.reads), reads)

    def test_lower_page_sweeps_only_its_levels(self):
        (result,), _ = run(self.sweep_case(4, mask=0b1111, page_type=0))
        self.assertEqual([r["level"] for r in reads_of(result)[:32]], [1] * 16 + [5] * 16)


class NeighborAndCalibration(unittest.TestCase):
    programs = {"0": [{"op": "neighbor", "fail": 16},
                      {"op": "soft", "fail": 2, "iter": 1, "llr": 5, "reads": 7, "neighbor": 1, "delta": 5},
                      {"op": "calibrate", "fail": 16, "iter": 3, "llr": 7}]}

    def test_neighbor_classes_and_calibrated_table(self):
        description = case(self.programs, [job()], llr_tables=TABLES)
        (result,), (context,) = run(description)
        neighbor = reads_of(result)[0]
        self.assertEqual((neighbor["kind"], neighbor["level"], neighbor["wordline"], neighbor["offsets"]),
                         (1, 4, 2, [0, 0, 0, 0]))
        bits = nand.level_sense(voltage(description, 2), 4, 0)
        bins = nand.soft_bins(voltage(description, 1), 1, [0] * 4, 5, 7)
        classes = bins + 8 * bits
        first = decoder.decode(code.build(64), TABLES["5"], classes, reads=7, limit=1)
        self.assertFalse(first.converged)
        table = calib.llr_table(first.tally_cells, first.tally_ones)
        self.assertEqual(context.buffer.calibrated, table)
        second = decoder.decode(code.build(64), table, classes, reads=7, limit=3)
        self.assertEqual(result.completion.iterations, second.iterations)
        self.assertEqual(trace_names(result.completion)[:3],
                         [(0, "read_ok"), (1, "decode_fail"), (2, "cal_ok")])
        self.assertEqual((result.completion.steps, result.completion.reads, result.completion.decodes), (3, 8, 2))

    def test_calibration_without_a_decoded_buffer(self):
        programs = {"0": [{"op": "calibrate", "fail": 1, "iter": 3, "llr": 7},
                          {"op": "hard", "fail": 16, "iter": 1, "oset": 0}]}
        (result,), _ = run(case(programs, [job()]))
        self.assertEqual((result.completion.steps, result.completion.last_step), (1, 1))
        self.assertEqual(trace_names(result.completion), [(1, "decode_fail")])

    def test_failed_neighbor_read_takes_failure_target(self):
        programs = {"0": [{"op": "neighbor", "fail": 1},
                          {"op": "hard", "fail": 16, "iter": 1, "oset": 0}]}
        (result,), _ = run(case(programs, [job()]), faults={0: "fail"})
        self.assertEqual(trace_names(result.completion), [(0, "fail_status"), (1, "decode_fail")])

    def test_unprogrammed_neighbor_reads_all_ones(self):
        (result,), (context,) = run(case(self.programs, [job(wordline=2)], llr_tables=TABLES))
        self.assertTrue((context.neighbor == 1).all())


if __name__ == "__main__":
    unittest.main()
