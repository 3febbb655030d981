import os
import unittest

import numpy as np

from erf_model import cases, crc, decoder, flow, nand, rebuild, regs

from .engine_cases import reads_of, run, trace_names

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE_FOLDER = os.path.join(ROOT, "dv", "tests", "cases")

PROGRAM = [{"op": "hard", "fail": 1, "iter": 10, "oset": 0}, {"op": "raid", "fail": 16, "iter": 12}]
MEMBERS = [[channel, 1] for channel in range(5)]


def stripe_case(jobs, members=MEMBERS, parity=4, dies=(), program=PROGRAM, **extra):
    description = {"circ": 64, "programs": {"0": program}, "llr_tables": {"4": [12, -12]},
                   "stripes": [{"group": 6, "members": members, "parity": parity,
                                "blocks": [{"plane": 0, "block": 3, "seed": 5, "wordlines": 2, "programmed": 2}]}],
                   "dies": [{"channel": 0, "die": 1, "dead": "fail"}, *dies], "jobs": jobs}
    description.update(extra)
    return description


def raid_job(**fields):
    values = {"tag": 1, "program": 0, "channel": 0, "die": 1, "plane": 0, "page_type": 0, "block": 3, "wordline": 1,
              "deadline": 1000000, "budget": 20, "dram": 0x10000}
    values.update(fields)
    return values


def original_page(description, channel, die, wordline, page_type):
    dies = flow.DieArray(64, cases.expand(description)["dies"])
    return dies.expected_page({"channel": channel, "die": die, "plane": 0, "block": 3, "wordline": wordline,
                               "page_type": page_type})


class Stripe(unittest.TestCase):
    def test_parity_is_the_xor_of_the_data_codewords(self):
        dies = flow.DieArray(64, cases.expand(stripe_case([]))["dies"])
        blocks = [dies.blocks[(channel, die, 0, 3)] for channel, die in MEMBERS]
        code = nand.encode.encoder(64).code
        for key in blocks[0].codewords:
            total = np.zeros_like(blocks[0].codewords[key])
            for block in blocks:
                total ^= block.codewords[key]
            self.assertFalse(total.any())
            self.assertFalse(code.syndrome(blocks[4].codewords[key]).any())
            self.assertTrue(all(crc.good(block.pages[key]) for block in blocks[:4]))
        # with an even number of data members the parity page's CRC field is not the CRC of its data
        self.assertFalse(crc.good(blocks[4].pages[(0, 0)]))

    def test_member_words_and_refused_slots(self):
        registers = regs.Registers(64, stripe_max=4)
        self.assertTrue(registers.write(regs.STRIPE_GROUP + 4 * (3 * 8 + 2), 0xFFFF_FFFF))
        self.assertEqual(registers.stripe_group[3 * 8 + 2], 0x11F)
        self.assertTrue(registers.write(regs.STRIPE_MEMBER + 4 * (31 * 32 + 4), 0xFFFF_FFFF))
        self.assertEqual(registers.stripe_member[31 * 32 + 4], 0x37F)
        self.assertFalse(registers.write(regs.STRIPE_MEMBER + 4 * (31 * 32 + 5), 0x100))
        self.assertFalse(registers.write(regs.STRIPE_GROUP + 4 * 128, 0x100))
        wide = regs.Registers(64, stripe_max=31)
        self.assertTrue(wide.write(regs.STRIPE_MEMBER + 4 * (0 * 32 + 31), 0x100))

    def test_map_writes_cover_every_slot(self):
        writes = dict(cases.stripe_map_writes(stripe_case([])))
        self.assertEqual(len(writes), 128 + 32 * 5)
        self.assertEqual(writes[regs.STRIPE_GROUP + 4 * (2 * 8 + 1)], 0x106)
        self.assertEqual(writes[regs.STRIPE_MEMBER + 4 * (6 * 32 + 4)], 0x314)
        self.assertEqual(writes[regs.STRIPE_MEMBER + 4 * (6 * 32 + 0)], 0x110)


class Rebuild(unittest.TestCase):
    def test_dead_die_rebuilt_from_members(self):
        description = stripe_case([raid_job()])
        (result,), _ = run(description)
        c = result.completion
        self.assertEqual((c.outcome, c.reason), (flow.OUTCOME["rebuilt"], 0))
        self.assertEqual(trace_names(c), [(0, "fail_status"), (1, "decode_ok")])
        self.assertEqual(bytes(result.dram[1]), bytes(original_page(description, 0, 1, 1, 0)))
        self.assertEqual(result.dram[0], 0x10000)
        self.assertEqual((c.reads, c.decodes, c.steps, c.last_step), (5, 5, 2, 1))
        members = [(read["channel"], read["die"], read["wordline"], read["block"]) for read in reads_of(result)[1:]]
        self.assertEqual(members, [(channel, 1, 1, 3) for channel in range(1, 5)])

    def test_failed_die_first_or_last(self):
        for position in (0, 4):
            members = MEMBERS[position:] + MEMBERS[:position]
            (result,), _ = run(stripe_case([raid_job()], members=members, parity=2))
            self.assertEqual(result.completion.outcome, flow.OUTCOME["rebuilt"], position)

    def test_member_reads_use_their_own_retry_state(self):
        description = stripe_case([raid_job()], retry_state=[[2, 1, 0, 0, [3, -4, 0, 0]], [0, 1, 0, 0, [9, 9, 9, 9]]])
        (result,), _ = run(description)
        offsets = {read["channel"]: read["offsets"] for read in reads_of(result)[1:]}
        self.assertEqual(offsets[2], [3, -4, 0, 0])
        self.assertEqual(offsets[1], [0, 0, 0, 0])
        self.assertEqual(result.completion.outcome, flow.OUTCOME["rebuilt"])

    def test_escalation_jumps_to_the_first_raid_step(self):
        program = [{"op": "hard", "fail": 1, "iter": 10, "oset": 0},
                   {"op": "hard", "fail": 2, "iter": 10, "oset": 0},
                   {"op": "raid", "fail": 3, "iter": 12}, {"op": "raid", "fail": 16, "iter": 12}]
        triggers = {"fail_status": {"channel": 0, "die": 1, "dead": "fail"},
                    "all_zero": {"channel": 0, "die": 1, "dead": "zero"},
                    "early_raid": {"channel": 0, "die": 1, "blocks": [{"plane": 0, "block": 3, "pe_cycles": 9000,
                                                                       "retention": 60}]}}
        for name, die in triggers.items():
            description = stripe_case([raid_job()], program=program, parity=1, registers={"SYND_LIMIT": 300})
            description["dies"] = [die]
            (result,), _ = run(description)
            self.assertEqual(trace_names(result.completion), [(0, name), (2, "decode_ok")])
            self.assertEqual(result.completion.outcome, flow.OUTCOME["rebuilt"])

    def test_only_decoded_members_are_folded(self):
        # A raw XOR of members at a raw error rate near 1e-3 adds their errors beyond the code.
        description = cases.load(os.path.join(CASE_FOLDER, "raid_noisy31.json"))
        expanded = cases.expand(description)
        dies = flow.DieArray(64, expanded["dies"])
        job = description["jobs"][0]
        raw = np.zeros(144 * 64, dtype=np.uint8)
        errors = 0
        for channel, die in description["stripes"][0]["members"]:
            if (channel, die) == (job["channel"], job["die"]):
                continue
            block = dies.blocks[(channel, die, 0, job["block"])]
            bits = nand.page_read(block.images[job["wordline"]].astype(np.int64), 0, [0, 0, 0, 0])
            errors += int((bits != block.codewords[(job["wordline"], 0)]).sum())
            raw ^= bits
        self.assertGreater(errors / (31 * 144 * 64), 5e-4)
        wrong = int((raw != dies.blocks[(job["channel"], job["die"], 0, job["block"])].codewords[(0, 0)]).sum())
        self.assertGreater(wrong / raw.size, 0.015)
        code = nand.encode.encoder(64).code
        self.assertFalse(decoder.decode(code, [12, -12] + [0] * 14, raw, limit=30).converged)
        results, _ = run(description)
        self.assertTrue(all(r.completion.outcome == flow.OUTCOME["rebuilt"] for r in results))

    def test_first_decode_failure_then_reread(self):
        description = cases.load(os.path.join(CASE_FOLDER, "raid_member_reread.json"))
        results, _ = run(description)
        for result, job in zip(results, description["jobs"]):
            c = result.completion
            self.assertEqual(c.outcome, flow.OUTCOME["rebuilt"])
            self.assertEqual((c.reads, c.decodes), (5, 5))
            dies = flow.DieArray(64, cases.expand(description)["dies"])
            self.assertEqual(bytes(result.dram[1]), bytes(dies.expected_page(job)))
            channels = [read["channel"] for read in reads_of(result)]
            self.assertEqual(sorted(channels.count(c) for c in set(channels)), [1, 1, 1, 2])


class MemberFailures(unittest.TestCase):
    # three survivors, so the member in slot 3 is read alone and its reads are the fourth and fifth of the job
    MEMBERS = [[channel, 1] for channel in range(4)]

    def run_faults(self, faults, budget=20):
        description = stripe_case([raid_job(budget=budget)], members=self.MEMBERS, parity=1)
        (result,), _ = run(description, faults)
        return result.completion

    def test_once_then_rebuilt(self):
        for kind in ("fail", "short", "long"):
            c = self.run_faults({3: kind})
            self.assertEqual(c.outcome, flow.OUTCOME["rebuilt"], kind)
            self.assertEqual((c.reads, c.decodes), (5, 4), kind)
            self.assertEqual(trace_names(c), [(0, "fail_status"), (1, "decode_ok")])

    def test_twice_ends_the_job(self):
        c = self.run_faults({3: "fail", 4: "fail"})
        self.assertEqual((c.outcome, c.reason), (flow.OUTCOME["uncorrectable"], flow.REASON["raid_member"]))
        self.assertEqual(trace_names(c), [(0, "fail_status"), (1, "member_fail")])
        self.assertEqual((c.reads, c.decodes), (5, 2))
        self.assertEqual(c.loose, ())

    def test_reread_at_the_budget_limit(self):
        c = self.run_faults({3: "fail"}, budget=4)
        self.assertEqual((c.outcome, c.reason, c.reads), (flow.OUTCOME["uncorrectable"], flow.REASON["raid_member"], 4))
        c = self.run_faults({3: "fail"}, budget=5)
        self.assertEqual((c.outcome, c.reads), (flow.OUTCOME["rebuilt"], 5))

    def test_step_refused_for_budget(self):
        c = self.run_faults({}, budget=3)
        self.assertEqual((c.outcome, c.reason, c.reads, c.steps), (flow.OUTCOME["uncorrectable"],
                                                                   flow.REASON["budget"], 1, 1))
        self.assertEqual(trace_names(c), [(0, "fail_status"), (1, "budget")])

    def test_failure_in_the_first_pair_waits_for_the_partner_decode(self):
        # the re-read waits for the partner's read, so the partner's decode is always posted before the loss
        c = self.run_faults({1: "fail", 3: "fail"})
        self.assertEqual((c.reason, c.reads, c.decodes), (flow.REASON["raid_member"], 4, 1))
        self.assertEqual(c.loose, ())

    def test_dead_member_die(self):
        description = stripe_case([raid_job()], members=self.MEMBERS, parity=1,
                                  dies=[{"channel": 3, "die": 1, "dead": "zero"}])
        (result,), _ = run(description)
        self.assertEqual(result.completion.reason, flow.REASON["raid_member"])
        self.assertEqual(result.completion.decodes, 2)


class WalkOrders(unittest.TestCase):
    """Reads and decodes that the rebuild rules allow, four survivors in walk order 0 to 3."""

    @staticmethod
    def walk(dead=None, failing=(), budget=60):
        def outcome(member, attempt, position):
            if member == dead:
                return rebuild.READ_FAIL
            return rebuild.DECODE_FAIL if (member, attempt) in failing else rebuild.FOLD
        return rebuild.explore(4, budget, outcome)

    @staticmethod
    def members(path):
        return sorted(member for member, _ in path.reads)

    def test_clean_walk_reads_in_walk_order(self):
        walk = self.walk()
        self.assertEqual(walk.prefix, ((0, 1), (1, 1), (2, 1), (3, 1)))
        self.assertEqual({path.first_decode for path in walk.paths}, {(0, 1), (1, 1)})
        self.assertTrue(all(not path.lost and path.last_decode == (3, 1) for path in walk.paths))

    def test_dead_member_stops_the_walk(self):
        # member 2 fails at its read, is read again before member 3, and no new member goes out on its second try
        walk = self.walk(dead=2)
        self.assertEqual({tuple(self.members(path)) for path in walk.paths}, {(0, 1, 2, 2)})
        self.assertTrue(all(path.lost and len(path.decodes) == 2 for path in walk.paths))

    def test_second_decode_failure_comes_after_the_next_member(self):
        walk = self.walk(failing={(2, 1), (2, 2)})
        self.assertEqual({tuple(self.members(path)) for path in walk.paths}, {(0, 1, 2, 2, 3)})

    def test_reread_position_varies(self):
        walk = self.walk(failing={(1, 1)})
        self.assertEqual(walk.prefix, ((0, 1), (1, 1)))
        self.assertEqual({tuple(self.members(path)) for path in walk.paths}, {(0, 1, 1, 2, 3)})

    def test_budget_loss_may_leave_a_read_out(self):
        walk = self.walk(failing={(1, 1)}, budget=4)
        self.assertEqual({tuple(self.members(path)) for path in walk.paths}, {(0, 1, 1), (0, 1, 1, 2)})
        self.assertIn(frozenset({(2, 1)}), {path.late for path in walk.paths})


class StepChecks(unittest.TestCase):
    def test_die_not_in_its_group(self):
        jobs = [raid_job(channel=7, die=7), {"apb": [[regs.STRIPE_GROUP + 4 * (7 * 8 + 7), 0x106]]},
                raid_job(tag=2, channel=7, die=7)]
        description = stripe_case(jobs, dies=[{"channel": 7, "die": 7, "dead": "fail"}])
        results, _ = run(description)
        for result in results:
            c = result.completion
            self.assertEqual((c.outcome, c.reason, c.reads), (flow.OUTCOME["bad_job"], flow.REASON["not_in_group"], 1))

    def test_stripe_map_not_valid(self):
        jobs = [{"apb": [[regs.TABLE_VALID, 0x1F]]}, raid_job()]
        (result,), _ = run(stripe_case(jobs))
        c = result.completion
        self.assertEqual((c.outcome, c.reason, c.reads), (flow.OUTCOME["uncorrectable"], flow.REASON["raid_member"], 1))
        self.assertEqual(trace_names(c), [(0, "fail_status"), (1, "member_fail")])

    def test_without_raid_step_a_dead_die_stays_dead(self):
        program = [{"op": "hard", "fail": 16, "iter": 10, "oset": 0}]
        (result,), _ = run(stripe_case([raid_job()], program=program))
        self.assertEqual(result.completion.reason, flow.REASON["dead_die"])


if __name__ == "__main__":
    unittest.main()
