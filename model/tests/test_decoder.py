import os
import tempfile
import unittest

import numpy as np

from erf_model import decoder, encode


def scalar_decode(c, table, classes, defect, reads, limit, offset, scaled=False, fine=False):
    """Row-by-row reading of the decoding rules, kept apart from the vectorized model."""
    z = c.z
    signed = [v - 32 if v >= 16 else v for v in (int(t) & 31 for t in table)]
    gain = 2 if fine else 1
    limit_app = 255 if fine else 127
    app = [0 if defect[i] else gain * signed[int(classes[i])] for i in range(c.n)]
    hard = [1 if (int(classes[i]) & 7) >= (reads + 1) // 2 else 0 for i in range(c.n)]
    stored = {}
    sat = lambda v: max(-limit_app, min(limit_app, v))
    result_iterations, converged = limit, False
    for iteration in range(1, limit + 1):
        holds = True
        for layer in range(16):
            for r in range(z):
                cells = [int(c.columns[layer, p]) * z + (r + int(c.shifts[layer, p])) % z for p in range(36)]
                old = stored.get((layer, r), [0] * 36)
                reads_now = [app[x] for x in cells]
                q = [sat(reads_now[p] - old[p]) for p in range(36)]
                mags = [abs(v) for v in q]
                m1 = min(mags)
                first = mags.index(m1)
                m2 = min(mags[:first] + mags[first + 1:])
                sign = 0
                for v in q:
                    sign ^= v < 0
                new = []
                for p in range(36):
                    m = m2 if p == first else m1
                    if scaled:
                        m = (3 * m) // 4
                    size = min(max(m - offset, 0), 31)
                    new.append(-size if sign ^ (q[p] < 0) else size)
                stored[(layer, r)] = new
                if sum(v < 0 for v in reads_now) % 2:
                    holds = False
                for p in range(36):
                    value = sat(q[p] + new[p])
                    if (value < 0) != (reads_now[p] < 0):
                        holds = False
                    app[cells[p]] = value
        if holds:
            result_iterations, converged = iteration, True
            break
    return converged, result_iterations, app, hard


class BitExact(unittest.TestCase):
    def test_against_scalar_rules(self):
        rng = np.random.default_rng(21)
        enc = encode.encoder(64)
        c = enc.code
        word = enc.encode_page(encode.random_page(64, rng))
        table = np.array([11, 6, 3, 1, -1, -3, -7, -16] + [0] * 8)
        for offset, limit, scaled, fine in ((1, 3, False, False), (0, 2, False, False), (3, 2, False, False),
                                            (0, 3, True, True), (1, 2, True, False), (2, 2, False, True)):
            # soft-7 style bins from a noisy channel, some cells on defective bitlines
            truth_bin = np.where(word == 1, 5, 2)
            bins = np.clip(truth_bin + rng.integers(-3, 4, c.n), 0, 7)
            defect = rng.random(c.n) < 0.01
            fast = decoder.decode(c, table, bins, defect, reads=7, limit=limit, offset=offset, scaled=scaled, fine=fine)
            converged, iterations, app, hard = scalar_decode(c, table, bins, defect, 7, limit, offset, scaled, fine)
            self.assertEqual(fast.converged, converged)
            self.assertEqual(fast.iterations, iterations)
            self.assertEqual(fast.app.tolist(), app)
            self.assertEqual(fast.hard.tolist(), hard)


class Arithmetic(unittest.TestCase):
    def test_register_fields(self):
        self.assertEqual(decoder.register_arithmetic(0x1), {"offset": 1, "scaled": False, "fine": False})
        self.assertEqual(decoder.register_arithmetic(0x32), {"offset": 2, "scaled": True, "fine": True})

    def test_scaled_magnitude(self):
        minima = np.arange(0, 256)
        self.assertEqual(decoder.check_magnitude(minima, 0, True).tolist(), [min(3 * m // 4, 31) for m in minima])
        self.assertEqual(decoder.check_magnitude(minima, 2, False).tolist(), [min(max(m - 2, 0), 31) for m in minima])

    def test_fine_range(self):
        # every check of an all-zero word adds up to 31, so the doubled channel value of 30 passes 127 in one iteration
        enc = encode.encoder(64)
        word = np.zeros(enc.code.n, dtype=np.int64)
        fine = decoder.decode(enc.code, [15] + [0] * 15, word, limit=1, offset=0, fine=True)
        plain = decoder.decode(enc.code, [15] + [0] * 15, word, limit=1, offset=0)
        self.assertTrue(fine.converged)
        self.assertGreater(int(fine.app.max()), 127)
        self.assertLessEqual(int(fine.app.max()), 255)
        self.assertLessEqual(int(plain.app.max()), 127)


class Behaviour(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(22)
        self.enc = encode.encoder(64)
        self.code = self.enc.code
        self.word = self.enc.encode_page(encode.random_page(64, self.rng))
        self.table = np.array([7, -7] + [0] * 14)

    def test_clean_page(self):
        result = decoder.decode(self.code, self.table, self.word)
        self.assertTrue(result.converged)
        self.assertEqual(result.iterations, 1)
        self.assertEqual((result.first_weight, result.c01, result.c10), (0, 0, 0))
        self.assertTrue((result.decisions == self.word).all())

    def test_corrections(self):
        flips = (self.rng.random(self.code.n) < 0.004).astype(np.uint8)
        received = self.word ^ flips
        result = decoder.decode(self.code, self.table, received, limit=30)
        self.assertTrue(result.converged)
        self.assertGreater(result.iterations, 1)
        self.assertTrue((result.decisions == self.word).all())
        self.assertEqual(result.c01, int(((received == 0) & (self.word == 1)).sum()))
        self.assertEqual(result.c10, int(((received == 1) & (self.word == 0)).sum()))
        self.assertEqual(result.first_weight, int(self.code.syndrome(received).sum()))

    def test_tally_skips_defects(self):
        defect = np.zeros(self.code.n, dtype=bool)
        defect[:100] = True
        result = decoder.decode(self.code, self.table, self.word, defect)
        keep = ~defect
        self.assertEqual(int(result.tally_cells.sum()), int(keep.sum()))
        self.assertEqual(int(result.tally_cells[1]), int(self.word[keep].sum()))
        self.assertEqual(int(result.tally_ones[1]), int(self.word[keep].sum()))
        self.assertEqual(int(result.tally_ones[0]), 0)

    def test_limit_and_escalation(self):
        received = self.word ^ (self.rng.random(self.code.n) < 0.05).astype(np.uint8)
        result = decoder.decode(self.code, self.table, received, limit=4)
        self.assertFalse(result.converged)
        self.assertEqual(result.iterations, 4)
        early = decoder.decode(self.code, self.table, received, limit=4, early_limit=result.first_weight - 1)
        self.assertEqual((early.escalated, early.converged, early.iterations, early.c01, early.c10), (True, False, 1, 0, 0))
        late = decoder.decode(self.code, self.table, received, limit=4, early_limit=result.first_weight)
        self.assertEqual(late.iterations, 4)

    def test_escalation_wins_over_convergence(self):
        # defect cells decode as 0 in one iteration, but their channel hard decisions of 1 count in the weight
        defect = self.word == 1
        result = decoder.decode(self.code, self.table, self.word, defect, limit=5, early_limit=0)
        weight = int(self.code.syndrome(self.word).sum())
        self.assertEqual(weight, 0)
        received = self.word.copy()
        received[:64] ^= 1
        defect = np.zeros(self.code.n, dtype=bool)
        defect[:64] = True
        plain = decoder.decode(self.code, self.table, received, defect, limit=5)
        escalated = decoder.decode(self.code, self.table, received, defect, limit=5, early_limit=plain.first_weight - 1)
        self.assertTrue(plain.converged)
        self.assertTrue(escalated.escalated)
        self.assertEqual(escalated.iterations, 1)
        self.assertFalse(result.escalated)

    def test_erased_word(self):
        ones = np.ones(self.code.n, dtype=np.uint8)
        result = decoder.decode(self.code, self.table, ones)
        self.assertTrue(result.converged)

    def test_trace(self):
        received = self.word ^ (self.rng.random(self.code.n) < 0.003).astype(np.uint8)
        result = decoder.decode(self.code, self.table, received, trace=True)
        self.assertEqual(len(result.trace), 16 * result.iterations)
        last = result.trace[-1].split()
        self.assertEqual(int(last[2], 16), int(result.app.astype(np.int64).sum()) & 0xFFFFFFFF)
        self.assertEqual(len(last), 4 + 36)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "trace.txt")
            decoder.write_trace(result, path)
            with open(path) as handle:
                self.assertEqual(len(handle.readlines()), 1 + len(result.trace))


if __name__ == "__main__":
    unittest.main()
