import unittest

import numpy as np

from erf_model import code, crc, encode, hd, hd_channel

Z = 64


def slow_decode(core, received, schedule, cap, stale):
    """The bit-flipping rules cell by cell, with the stale syndrome recomputed from the decisions of step t - D."""
    y = np.asarray(received, dtype=np.uint8)
    history = [y.copy()]
    flips_per_step = []
    groups = core.groups
    for i in range(cap):
        for g in range(groups):
            t = i * groups + g
            x = history[-1].copy()
            seen = core.syndrome(history[max(0, t + 1 - stale)])
            for j in range(g * 1024, g * 1024 + 1024):
                energy = int(seen[core.checks[j]].sum()) + int(x[j] != y[j])
                if energy >= schedule[i]:
                    x[j] ^= 1
            flips_per_step.append(int((x != history[-1]).sum()))
            history.append(x)
            if not core.syndrome(x).any():
                return x, i + 1, hd.STOP_ZERO
        window = flips_per_step[max(0, (i + 1) * groups - groups - stale):]
        if sum(window) == 0 and i + 1 < cap and all(schedule[i] <= later for later in schedule[i + 1:cap]):
            return history[-1], i + 1, hd.STOP_STUCK
    return history[-1], cap, hd.STOP_CAP


def pair_on_one_check(core):
    """Two cells of the last group that share exactly one check."""
    base = (core.groups - 1) * 1024
    first = base + 5
    row = core.checks[first][0]
    for other in range(base, base + 1024):
        if other != first and row in core.checks[other]:
            return first, other
    raise AssertionError("no partner in the last group")


class ColumnTable(unittest.TestCase):
    def test_entries(self):
        for z in code.CIRC_SIZES:
            table = hd.column_table(z)
            self.assertEqual(table.shape, (576, 2))
            layers = table[:, 0].reshape(144, 4)
            self.assertTrue((np.diff(layers, axis=1) > 0).all(), "entries of a column ordered by layer")
            self.assertTrue((np.bincount(table[:, 0], minlength=16) == 36).all())
            self.assertLess(int(table[:, 1].max()), z)

    def test_words_round_trip(self):
        table = hd.column_table(128)
        words = hd.table_words(table)
        self.assertEqual(int(words[0]), (int(table[0, 0]) << 8) | int(table[0, 1]))
        self.assertTrue((hd.table_from_words(128, words) == table).all())

    def test_syndrome_matches_code(self):
        rng = np.random.default_rng(3)
        for z in code.CIRC_SIZES:
            core = hd.Core(z)
            bits = (rng.random(144 * z) < 0.01).astype(np.uint8)
            self.assertTrue((core.syndrome(bits) == code.build(z).syndrome(bits).reshape(-1)).all())

    def test_entry_order_free(self):
        rng = np.random.default_rng(4)
        table = hd.column_table(Z).reshape(144, 4, 2)
        shuffled = np.stack([column[rng.permutation(4)] for column in table]).reshape(576, 2)
        received, _ = hd_channel.frame(Z, 11, 0.003)
        first = hd.Core(Z).decode(received, trace=True)
        second = hd.Core(Z, shuffled).decode(received, trace=True)
        self.assertEqual(first.trace, second.trace)
        self.assertTrue((first.decisions == second.decisions).all())


class BitFlipCore(unittest.TestCase):
    def test_against_slow_rules(self):
        core = hd.Core(Z)
        schedules = [hd.DEFAULT_SCHEDULE, (4, 4, 3, 5, 3) + (3,) * 27, (5, 4) + (3,) * 30]
        stops = set()
        for seed, rate in ((21, 0.002), (22, 0.004), (23, 0.006), (24, 0.003)):
            received, _ = hd_channel.frame(Z, seed, rate)
            for stale in (1, 6):
                core = hd.Core(Z, stale=stale)
                schedule = schedules[seed % 3]
                fast = core.decode(received, schedule, 6)
                decisions, iterations, stop = slow_decode(core, received, schedule, 6, stale)
                self.assertTrue((fast.decisions == decisions).all(), (seed, stale))
                self.assertEqual((fast.iterations, fast.stop), (iterations, stop), (seed, stale))
                stops.add(stop)
        self.assertEqual(stops, {hd.STOP_ZERO, hd.STOP_STUCK, hd.STOP_CAP})

    def test_hold_then_drop(self):
        core = hd.Core(Z)
        word = np.zeros(core.n, dtype=np.uint8)
        a, b = pair_on_one_check(core)
        word[[a, b]] = 1
        self.assertEqual([int(core.syndrome(word)[core.checks[c]].sum()) for c in (a, b)], [3, 3])
        schedule = (4, 4, 4, 4, 3) + (3,) * 27
        result = core.decode(word, schedule, 8, trace=True)
        self.assertEqual((result.stop, result.iterations, result.weight), (hd.STOP_ZERO, 5, 0))
        self.assertFalse(result.decisions.any())
        self.assertEqual(sum(flips for flips, _ in result.trace[:4 * core.groups]), 0)

        # A rule that compared only the next threshold would have stopped after iteration 0.
        self.assertLessEqual(schedule[0], schedule[1])
        self.assertGreater(schedule[0], min(schedule[1:8]))

        # Without the drop the frame stops for lack of progress after iteration 0.
        held = core.decode(word, (4,) * 32, 8)
        self.assertEqual((held.stop, held.iterations, held.weight), (hd.STOP_STUCK, 1, 6))

    def test_zero_by_last_step_at_cap(self):
        core = hd.Core(Z)
        word = np.zeros(core.n, dtype=np.uint8)
        a, b = pair_on_one_check(core)
        word[[a, b]] = 1
        result = core.decode(word, (4, 3) + (3,) * 30, 2, trace=True)
        self.assertEqual(result.steps, 2 * core.groups)
        self.assertGreater(result.trace[-2][1], 0)
        self.assertEqual(result.trace[-1], (2, 0))
        self.assertEqual((result.stop, result.iterations, result.zero), (hd.STOP_ZERO, 2, True))

        frame = hd.decode_frame(core, _sealed_word(Z, 30) ^ word, hd.Settings(cap=2, schedule=(4,) + (3,) * 31))
        self.assertEqual(frame.record.outcome, hd.CORRECTED)
        self.assertEqual(frame.record.iterations, 2)

    def test_zero_commit_squashes_later_steps(self):
        core = hd.Core(Z)
        word = np.zeros(core.n, dtype=np.uint8)
        word[3 * 1024 + 17] = 1
        result = core.decode(word, (4,) * 32, 5, trace=True)
        self.assertEqual((result.stop, result.iterations, result.steps), (hd.STOP_ZERO, 1, 4))
        self.assertEqual(len(result.trace), 4)
        self.assertFalse(result.decisions.any())

    def test_stale_window_is_modelled(self):
        received, _ = hd_channel.frame(Z, 40, 0.004)
        near = hd.Core(Z, stale=1).decode(received, trace=True)
        far = hd.Core(Z, stale=6).decode(received, trace=True)
        self.assertNotEqual(near.trace, far.trace)
        self.assertNotEqual(near.trace[:5], far.trace[:5])

    def test_no_progress_waits_for_window(self):
        core = hd.Core(Z)
        word = np.zeros(core.n, dtype=np.uint8)
        a, b = pair_on_one_check(core)
        word[[a, b]] = 1
        word[2 * 1024 + 100] = 1
        self.assertEqual(int(core.syndrome(word).sum()), 10)
        result = core.decode(word, (4,) * 32, 10, trace=True)
        self.assertEqual(result.stop, hd.STOP_STUCK)
        # The lone error is fixed in iteration 0, so iteration 1 is the first whose window is quiet.
        self.assertEqual(result.iterations, 2)
        self.assertEqual(result.weight, 6)

    def test_thresholds_five_and_zero(self):
        core = hd.Core(Z)
        word = np.zeros(core.n, dtype=np.uint8)
        word[1024 + 40] = 1
        five = core.decode(word, (5,) * 32, 3)
        self.assertEqual((five.stop, five.iterations, five.weight), (hd.STOP_STUCK, 1, 4))
        zero = core.decode(word, (0,) * 32, 2, trace=True)
        self.assertEqual(zero.trace[0][0], 1024)
        self.assertEqual(zero.stop, hd.STOP_CAP)

    def test_frame_speed(self):
        import time
        received, _ = hd_channel.frame(256, 50, 0.003)
        core = hd.Core(256)
        start = time.perf_counter()
        result = core.decode(received, (3,) * 32, 10)
        self.assertLess(time.perf_counter() - start, 1.0, result.iterations)


def _sealed_word(z, seed):
    return hd_channel.codeword(z, np.random.default_rng(seed))[0]


class Frames(unittest.TestCase):
    def setUp(self):
        self.core = hd.Core(Z)

    def test_clean_on_arrival(self):
        word = _sealed_word(Z, 1)
        frame = hd.decode_frame(self.core, word, tag=0x1234)
        record = frame.record
        self.assertEqual((record.outcome, record.stop, record.iterations, record.weight_in), (hd.CLEAN, 0, 0, 0))
        self.assertEqual((record.tag, record.beats), (0x1234, 36))
        self.assertTrue((frame.info == word[:128 * Z]).all())

    def test_crc_mismatch_on_arrival_and_after_decoding(self):
        rng = np.random.default_rng(2)
        word, page = hd_channel.codeword(Z, rng, crc_good=False)
        self.assertFalse(crc.good(page))
        self.assertFalse(self.core.syndrome(word).any())
        self.assertEqual(hd.decode_frame(self.core, word).record.outcome, hd.CRC_MISMATCH)
        received = word.copy()
        received[[100, 5000]] ^= 1
        frame = hd.decode_frame(self.core, received)
        self.assertEqual((frame.record.outcome, frame.record.stop), (hd.CRC_MISMATCH, hd.STOP_ZERO))
        self.assertTrue((frame.decisions == word).all())

    def test_corrected_counts(self):
        received, word = hd_channel.frame(Z, 5, 0.002)
        frame = hd.decode_frame(self.core, received)
        record = frame.record
        self.assertEqual(record.outcome, hd.CORRECTED)
        self.assertTrue((frame.decisions == word).all())
        self.assertEqual(record.flips_up, int(((word == 1) & (received == 0)).sum()))
        self.assertEqual(record.flips_down, int(((word == 0) & (received == 1)).sum()))
        self.assertEqual(record.weight_in, int(self.core.syndrome(received).sum()))
        self.assertEqual(record.weight_out, 0)

    def test_uncorrectable_keeps_last_decisions(self):
        received, word = hd_channel.frame(Z, 6, 0.03)
        frame = hd.decode_frame(self.core, received, hd.Settings(cap=3))
        record = frame.record
        self.assertEqual(record.outcome, hd.UNCORRECTABLE)
        self.assertEqual(record.weight_out, frame.core.weight)
        self.assertTrue((frame.info == frame.core.decisions[:128 * Z]).all())

    def test_erased_and_all_zero(self):
        ones = np.ones(144 * Z, dtype=np.uint8)
        self.assertFalse(self.core.syndrome(ones).any())
        ones[:511] = 0
        self.assertEqual(hd.decode_frame(self.core, ones).record.outcome, hd.ERASED)
        ones[511] = 0
        self.assertNotEqual(hd.decode_frame(self.core, ones).record.outcome, hd.ERASED)
        zeros = np.zeros(144 * Z, dtype=np.uint8)
        zeros[:511] = 1
        record = hd.decode_frame(self.core, zeros).record
        self.assertEqual((record.outcome, record.stop, record.flips_up), (hd.ALL_ZERO, 0, 0))
        self.assertEqual(record.weight_out, record.weight_in)
        self.assertEqual(hd.decode_frame(self.core, np.zeros(144 * Z, np.uint8)).record.outcome, hd.ALL_ZERO)

    def test_length_error_keeps_received_bits(self):
        received, _ = hd_channel.frame(Z, 7, 0.002)
        received[10 * 256:] = 0
        frame = hd.decode_frame(self.core, received, beats=10, length_error=True)
        self.assertEqual((frame.record.outcome, frame.record.beats, frame.record.stop), (hd.LENGTH, 10, 0))
        self.assertTrue((frame.info == received[:128 * Z]).all())

    def test_record_packing(self):
        record = hd.Record(tag=0xBEEF, outcome=2, stop=3, iterations=20, weight_in=4095, weight_out=17,
                           flips_up=9, flips_down=0xFFFF, beats=36)
        value = record.pack()
        self.assertEqual((value >> 16) & 7, 2)
        self.assertEqual((value >> 21) & 31, 20)
        self.assertEqual((value >> 96) & 0xFFFF, 36)
        self.assertEqual(hd.Record.unpack(value), record)

    def test_nand_reads(self):
        reads = hd_channel.nand_reads(Z)
        errors = [int((received != word).sum()) for received, word in reads]
        self.assertTrue(all(e > 0 for e in errors))
        outcomes = {hd.decode_frame(self.core, received).record.outcome for received, _ in reads}
        self.assertIn(hd.CORRECTED, outcomes)

    def test_channel_seed(self):
        first, word = hd_channel.frame(Z, 1500, 0.001)
        second, _ = hd_channel.frame(Z, 1500, 0.001)
        self.assertTrue((first == second).all())
        self.assertTrue(crc.good(encode.codeword_page(word, Z)))


if __name__ == "__main__":
    unittest.main()


class SharedDefines(unittest.TestCase):
    """The record fields and reset schedule of the RTL's shared header agree with the model."""

    def setUp(self):
        import os
        import re
        path = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "hd", "erf_hd_defs.vh")
        with open(path) as handle:
            self.defines = dict(re.findall(r"`define\s+(\w+)\s+(.+?)\s*$", handle.read(), re.M))

    def test_record_fields(self):
        names = {"tag": "TAG", "outcome": "OUTCOME", "stop": "STOP", "iterations": "ITER", "weight_in": "WEIGHT_IN",
                 "weight_out": "WEIGHT_OUT", "flips_up": "FLIPS_UP", "flips_down": "FLIPS_DOWN", "beats": "BEATS"}
        for name, (low, width) in hd.RECORD_FIELDS.items():
            high, bottom = (int(v) for v in self.defines[f"ERF_HD_REC_{names[name]}"].split(":"))
            self.assertEqual((bottom, high - bottom + 1), (low, width), name)

    def test_reset_schedule(self):
        import re
        text = self.defines["ERF_HD_SCHED_RESET"]
        entries = []
        for count, repeated, single in re.findall(r"(\d+)\{3'd(\d)\}|3'd(\d)", text):
            entries += [int(repeated)] * int(count) if count else [int(single)]
        self.assertEqual(tuple(reversed(entries)), hd.DEFAULT_SCHEDULE)
        self.assertEqual(int(self.defines["ERF_HD_STALE"]), hd.STALE)
