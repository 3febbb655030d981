import unittest

from erf_model import cases, regs


class RandomCaseTest(unittest.TestCase):
    def test_same_seed_same_case(self):
        self.assertEqual(cases.random_case(3), cases.random_case(3))
        self.assertNotEqual(cases.random_case(3)["jobs"], cases.random_case(4)["jobs"])

    def test_every_step_kind_and_fault_kind(self):
        ops = {step["op"] for steps in cases.RANDOM_PROGRAMS.values() for step in steps}
        self.assertEqual(ops, set(regs.OPCODES) - {"end"})
        kinds = {fault["kind"] for seed in range(1, 5) for fault in cases.random_case(seed)["faults"]}
        self.assertEqual(kinds, {"short", "long", "fail"})

    def test_faults_only_on_single_read_steps(self):
        for seed in range(1, 5):
            case = cases.random_case(seed)
            for fault in case["faults"]:
                program = case["jobs"][fault["job"]]["program"]
                self.assertEqual(cases.RANDOM_PROGRAMS[str(program)][0]["op"], "hard")
                self.assertIn(fault["read"], (0, 1))

    def test_no_rebuild_meets_a_dead_member(self):
        raid = {name for name, steps in cases.RANDOM_PROGRAMS.items() if any(s["op"] == "raid" for s in steps)}
        for seed in range(1, 5):
            case = cases.random_case(seed)
            dead = {(d["channel"], d["die"]) for d in case["dies"] if d.get("dead")}
            for job in case["jobs"]:
                own = (job["channel"], job["die"])
                stripe = [s for s in case["stripes"] if list(own) in s["members"]]
                if own in dead or not stripe or str(job["program"]) not in raid:
                    continue
                members = {tuple(m) for m in stripe[0]["members"]} - {own}
                self.assertFalse(members & dead, f"seed {seed} job {job['tag']:#x} rebuilds over a dead die")

    def test_dead_members_variant_keeps_them(self):
        case = cases.random_case(2, dead_members=True)
        dead = {(d["channel"], d["die"]) for d in case["dies"] if d.get("dead")}
        striped_raid = [j for j in case["jobs"] if j["program"] == 3]
        self.assertTrue(dead and striped_raid)


if __name__ == "__main__":
    unittest.main()
