"""Test-case files: from a case description to stimulus, die images and expected results."""

import json
import os

import numpy as np

from . import code as code_module
from . import flow, nand, regs

DEFAULT_HARD_TABLE = [10, -10]
DEFAULT_STRIPE_MAX = 4


def _die_key(channel, die):
    return f"{int(channel)},{int(die)}"


def expand(case):
    """The case with its stripes unfolded into die entries.

    A stripe lists its members in member-table order and the blocks that every member programs. The parity member's
    blocks hold the XOR of the data members' codewords. An entry of ``dies`` for a member adds to it: its dead mode and
    read disturb, and for a block of the same plane and number, block fields such as wear.
    """
    stripes = case.get("stripes", [])
    if not stripes:
        return case
    explicit = {_die_key(d["channel"], d["die"]): d for d in case.get("dies", [])}
    generated = {}
    for stripe in stripes:
        members = [tuple(member) for member in stripe["members"]]
        parity = stripe.get("parity", len(members) - 1)
        for position, (channel, die) in enumerate(members):
            key = _die_key(channel, die)
            entry = generated.setdefault(key, {"channel": channel, "die": die, "blocks": []})
            for block in stripe["blocks"]:
                block = dict(block)
                if position == parity:
                    block["parity_of"] = [list(m) for p, m in enumerate(members) if p != parity]
                entry["blocks"].append(block)
    dies = []
    for key, entry in generated.items():
        extra = explicit.pop(key, {})
        merged = {k: v for k, v in extra.items() if k != "blocks"}
        merged.update({"channel": entry["channel"], "die": entry["die"]})
        blocks = entry["blocks"]
        for override in extra.get("blocks", []):
            match = [b for b in blocks
                     if b.get("plane", 0) == override.get("plane", 0) and b["block"] == override["block"]]
            if match:
                match[0].update({k: v for k, v in override.items() if k != "parity_of"})
            else:
                blocks.append(dict(override))
        merged["blocks"] = blocks
        dies.append(merged)
    dies += list(explicit.values())
    expanded = dict(case)
    expanded["dies"] = dies
    return expanded


def stripe_map_writes(case):
    """The whole group table and every member word up to STRIPE_MAX, so no entry keeps an old value."""
    stripe_max = int(case.get("stripe_max", DEFAULT_STRIPE_MAX))
    groups = [0] * (16 * 8)
    members = [0] * (regs.GROUPS * regs.MEMBER_SLOTS)
    for stripe in case.get("stripes", []):
        if not stripe.get("map", True):
            continue
        group = int(stripe["group"])
        parity = stripe.get("parity", len(stripe["members"]) - 1)
        for position, (channel, die) in enumerate(stripe["members"]):
            groups[channel * 8 + die] = regs.group_word(group)
            members[group * regs.MEMBER_SLOTS + position] = regs.member_word(channel, die, position == parity)
    writes = [(regs.STRIPE_GROUP + 4 * index, word) for index, word in enumerate(groups)]
    for group in range(regs.GROUPS):
        for slot in range(stripe_max + 1):
            index = group * regs.MEMBER_SLOTS + slot
            writes.append((regs.STRIPE_MEMBER + 4 * index, members[index]))
    return writes


def registers_for(case, z):
    return regs.Registers(z, int(case.get("stripe_max", DEFAULT_STRIPE_MAX)))


def _number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def apb_setup(case, z):
    """APB writes that load every table the case uses, then the limits, TABLE_VALID and CTRL."""
    writes = code_module.build(z).apb_writes()

    programs = case.get("programs", {})
    for program, steps in sorted(programs.items(), key=lambda item: int(item[0])):
        for index in range(16):
            word = regs.step_word(steps[index]) if index < len(steps) else 0
            base = regs.PROGRAMS + ((int(program) * 16 + index) * 2) * 4
            writes += [(base, word & 0xFFFFFFFF), (base + 4, word >> 32)]

    offset_sets = case.get("offset_sets", {})
    for number in range(32):
        for page_type in range(4):
            offsets = offset_sets.get(str(number), {}).get(str(page_type), [0, 0, 0, 0])
            writes.append((regs.OFFSET_SETS + (number * 4 + page_type) * 4, regs.pack_offsets(offsets)))

    tables = {"0": DEFAULT_HARD_TABLE}
    tables.update(case.get("llr_tables", {}))
    for table in range(6):
        values = list(tables.get(str(table), [])) + [0] * 16
        for group in range(4):
            word = sum((values[group * 4 + b] & 0x1F) << (8 * b) for b in range(4))
            writes.append((regs.LLR + (table * 4 + group) * 4, word))

    bias = case.get("bias", {})
    for page_type in range(4):
        for threshold in range(4):
            values = list(bias.get(str(page_type), {}).get(str(threshold), [])) + [0] * 16
            for group in range(4):
                word = sum((values[group * 4 + b] & 0xFF) << (8 * b) for b in range(4))
                writes.append((regs.BIAS + (page_type * 16 + threshold * 4 + group) * 4, word))

    if case.get("retry_state") and case.get("stripes"):
        # member reads use the entries of every member die
        for stripe in case["stripes"]:
            for channel, die in stripe["members"]:
                for plane in range(2):
                    for page_type in range(4):
                        writes.append((regs.RETRY + regs.retry_index(channel, die, plane, page_type) * 4, 0))
    for channel, die, plane, page_type, offsets in case.get("retry_state", []):
        writes.append((regs.RETRY + regs.retry_index(channel, die, plane, page_type) * 4,
                       regs.pack_offsets(offsets)))

    n = 144 * z
    for slot, bitlines in sorted(case.get("defects", {}).items()):
        bits = np.zeros(n, dtype=np.int64)
        bits[list(bitlines)] = 1
        for word in range(n // 32):
            value = int((bits[32 * word:32 * word + 32] << np.arange(32)).sum())
            writes.append((regs.DEFECT + 0x2000 * int(slot) + 4 * word, value))

    if case.get("stripes"):
        writes += stripe_map_writes(case)

    registers = case.get("registers", {})
    for name in ("ERASED_LIMIT", "ZERO_LIMIT", "SYND_LIMIT", "DEC_OFFSET", "FLAT_LIMIT"):
        if name in registers:
            writes.append((regs.REGISTER_NAMES[name], _number(registers[name])))
    valid = (0x1F | (0x20 if case.get("retry_state") else 0) | (0x40 if case.get("stripes") else 0)
             | (0x80 if case.get("defects") else 0))
    writes.append((regs.TABLE_VALID, _number(registers.get("TABLE_VALID", valid))))
    writes.append((regs.CTRL, _number(registers.get("CTRL", 1))))
    return writes


def _check_rebuilt(name, result, dies, job):
    """A rebuilt page must be the page as programmed, since the stripe was built from it."""
    if result.completion.outcome != flow.OUTCOME["rebuilt"]:
        return
    original = dies.expected_page(job)
    if original is None or bytes(result.dram[1]) != bytes(original):
        raise AssertionError(f"{name}: job {job['tag']} rebuilt a page that differs from the one programmed")


def _check_expectations(name, results, expect):
    for index, wanted in enumerate(expect):
        if index >= len(results):
            raise AssertionError(f"{name}: completion {index} expected but not produced")
        summary = results[index].completion.summary()
        for key, value in wanted.items():
            if summary[key] != value:
                raise AssertionError(f"{name}: completion {index} {key} is {summary[key]}, case expects {value}")
    if len(expect) != len(results):
        raise AssertionError(f"{name}: {len(results)} completions, case expects {len(expect)}")


# Programs of the random case. Dead dies and packet faults meet only the hard retry of step 0 (programs 0, 4 and
# 6), which has one read, because the reads a longer step issues after an abnormal response depend on timing.
RANDOM_PROGRAMS = {
    "0": [{"op": "hard", "fail": 1, "iter": 8, "oset": 3},
          {"op": "soft", "fail": 2, "iter": 10, "llr": 1, "reads": 3, "extend": 1, "delta": 8},
          {"op": "calibrate", "fail": 3, "iter": 12, "llr": 7},
          {"op": "raid", "fail": 16, "iter": 12}],
    "1": [{"op": "sweep", "fail": 1, "mask": 3, "sweep_step": 6},
          {"op": "hard", "fail": 2, "iter": 12, "adaptive": 1},
          {"op": "soft", "fail": 3, "iter": 12, "llr": 2, "reads": 5, "delta": 8},
          {"op": "raid", "fail": 16, "iter": 12}],
    "2": [{"op": "neighbor", "fail": 1},
          {"op": "soft", "fail": 2, "iter": 10, "llr": 5, "reads": 3, "delta": 8, "neighbor": 1},
          {"op": "soft", "fail": 3, "iter": 15, "llr": 3, "reads": 7, "delta": 8},
          {"op": "raid", "fail": 16, "iter": 12}],
    "3": [{"op": "raid", "fail": 16, "iter": 12}],
    "4": [{"op": "hard", "fail": 1, "iter": 8, "oset": 3},
          {"op": "hard", "fail": 16, "iter": 10, "oset": 4}],
    "5": [{"op": "sweep", "fail": 1, "mask": 7, "sweep_step": 5},
          {"op": "hard", "fail": 2, "iter": 12, "adaptive": 1},
          {"op": "soft", "fail": 16, "iter": 12, "llr": 2, "reads": 5, "extend": 1, "delta": 8}],
    "6": [{"op": "hard", "fail": 1, "iter": 6, "oset": 4},
          {"op": "neighbor", "fail": 16},
          {"op": "soft", "fail": 3, "iter": 15, "llr": 5, "reads": 7, "delta": 7, "neighbor": 1},
          {"op": "calibrate", "fail": 16, "iter": 15, "llr": 7}],
}
RANDOM_LLR = {"1": [12, 4, -4, -12], "2": [14, 8, 3, -3, -8, -14], "3": [15, 10, 6, 2, -2, -6, -10, -15],
              "4": [12, -12], "5": [6, 5, 3, 1, -1, -3, -5, -6, 10, 8, 5, 2, -2, -5, -8, -10]}
RANDOM_OFFSETS = {"3": {"0": [-2, -22, 0, 0], "1": [-8, -18, -28, 0], "2": [-12, -32, 0, 0]},
                  "4": {"0": [-6, -30, 0, 0], "1": [-12, -24, -36, 0], "2": [-18, -40, 0, 0]}}


def random_case(seed, jobs=48, dead_members=False, carried=False):
    """A case drawn from one seed: three stripes of five dies and two plain dies, worn blocks, stuck bitlines under
    defect slot 0, dead dies, packet faults, and jobs over every channel, plane and page type running every program.
    Unless carried is set, nothing carries state from one job to the next (no retry state, no read disturb), so a job
    lost in a reset or stopped by an abort leaves the model's records of the others valid.

    The live dies of a stripe with a dead die run programs without a RAID step. Their rebuild would meet the dead
    member, which fails twice and ends the job while the other landing buffer's member read may or may not have been
    issued. Plain dies have no stripe, so a RAID step there only ends the job as a bad job, and they run the same
    programs. With dead_members the live dies of such a stripe run every program, and the rebuilds that meet the dead
    member have read counts that the model cannot give.

    With carried, every die starts from retry-state entries of its own, which corrected jobs write back, and the two
    plain dies have read disturb. These are drawn after everything else, so a case without them keeps its draws.
    """
    rng = np.random.default_rng(seed)
    channels = [int(c) for c in rng.permutation(16)]
    stripes, dies, pages = [], [], []
    for group in range(3):
        members = [[channels[5 * group + k], group] for k in range(5)]
        stripes.append({"group": group + 1, "members": members, "parity": int(rng.integers(5)),
                        "blocks": [{"plane": group % 2, "block": 10 + group, "seed": int(seed * 100 + group),
                                    "wordlines": 4, "programmed": 3}]})
        dead = int(rng.integers(5)) if rng.random() < 0.8 else None
        for position, (channel, die) in enumerate(members):
            entry = {"channel": channel, "die": die, "blocks": [
                {"plane": group % 2, "block": 10 + group, "pe_cycles": int(rng.integers(0, 1500)),
                 "retention": int(rng.integers(0, 20)), "coupling": int(rng.integers(0, 9))}]}
            if position == dead:
                entry["dead"] = "fail" if rng.random() < 0.5 else "zero"
            dies.append(entry)
            for wordline in range(3 if rng.random() < 0.8 else 4):
                pages.append((channel, die, group % 2, 10 + group, wordline, position == dead,
                              dead is None or dead_members))
    stuck_bitlines = sorted(int(b) for b in rng.choice(144 * 64, 60, replace=False))
    for index, channel in enumerate(channels[15:] + channels[:1]):
        die, plane, block = 5 + index, index % 2, 40 + index
        stuck = [[b, int(rng.integers(2))] for b in stuck_bitlines] if index == 0 else []
        dies.append({"channel": channel, "die": die, "blocks": [
            {"plane": plane, "block": block, "seed": int(seed * 100 + 50 + index), "wordlines": 3, "programmed": 3,
             "pe_cycles": int(rng.integers(1000, 7000)), "retention": int(rng.integers(10, 70)),
             "coupling": 8, "stuck": stuck}]})
        for wordline in range(3):
            pages.append((channel, die, plane, block, wordline, False, False))

    job_list, faults = [], []
    for number in range(jobs):
        channel, die, plane, block, wordline, dead, rebuildable = pages[int(rng.integers(len(pages)))]
        if dead:
            program = 0 if rng.random() < 0.7 else 4
        elif rebuildable:
            program = int(rng.choice([0, 1, 2, 3, 4, 5, 6]))
        else:
            program = int(rng.choice([4, 5, 6]))
        job = {"tag": 0x4000 + 16 * seed + number, "program": program, "channel": channel, "die": die,
               "plane": plane, "page_type": int(rng.integers(3)), "block": block, "wordline": wordline,
               "deadline": 3000000, "budget": int(rng.choice([3, 24, 40, 63, 63, 63])), "dram": hex(0x1000000 + 0x1000 * number)}
        if block == 40 and rng.random() < 0.7:
            job["defect"] = 1
        job_list.append(job)
        if program in (0, 4, 6) and not dead and rng.random() < 0.25:
            kind = str(rng.choice(["short", "long", "fail"]))
            faults.append({"job": number, "read": 0, "kind": kind})
            if kind != "fail" and rng.random() < 0.4:
                faults.append({"job": number, "read": 1, "kind": str(rng.choice(["short", "long"]))})
    case = {
        "description": f"Random case of seed {seed}",
        "circ": 64,
        "programs": RANDOM_PROGRAMS,
        "offset_sets": RANDOM_OFFSETS,
        "llr_tables": RANDOM_LLR,
        "defects": {"0": stuck_bitlines},
        "stripes": stripes,
        "dies": dies,
        "jobs": job_list,
        "faults": faults,
    }
    if carried:
        retry = []
        for entry in dies:
            for plane in range(2):
                for page_type in range(3):
                    used = len(nand.PAGE_LEVELS[page_type])
                    offsets = [int(v) for v in rng.integers(-12, 4, used)] + [0] * (4 - used)
                    retry.append([entry["channel"], entry["die"], plane, page_type, offsets])
        case["retry_state"] = retry
        for entry in dies[-2:]:
            entry["disturb_reads"] = int(rng.integers(2, 5))
            entry["disturb_step"] = int(rng.integers(20, 60))
    return case


# Opcodes whose steps read more than once, where a fault lands midway through the step
MULTI_READ_OPCODES = (regs.OPCODES["soft"], regs.OPCODES["sweep"], regs.OPCODES["raid"])


def midstep_faults(case, seed, name, share=0.4):
    """The case with a short, long or fail-status response added midway through a soft read, a sweep or the member
    reads of a rebuild, in about share of the jobs that have no fault yet.

    The reads a step issues after an abnormal response depend on timing, so the model lists them as optional and its
    read count is the least the engine can issue. Such a fault is placed only before the job's first optional read
    and before the first read whose place in the issue order may vary (in a rebuild that meets a failing member, the
    reads after the first two may move), so the read it hits is the same in the engine and the model, and one fault
    per job is the most. A job whose reads could then pass its budget would have a timing-dependent outcome, so its
    fault is taken out again. Dies with read disturb get no such fault, because their later reads depend on how many
    reads came before.
    """
    rng = np.random.default_rng(seed + 1000)
    case = dict(case, loose_stops=True, faults=list(case["faults"]), jobs=list(case["jobs"]))
    disturbed = {(d["channel"], d["die"]) for d in case["dies"] if d.get("disturb_reads")}
    _, _, _, _, results = simulate(expand(case), name)
    faulted = {fault["job"] for fault in case["faults"]}
    added = []
    for number, job in enumerate(case["jobs"]):
        if number in faulted or (job["channel"], job["die"]) in disturbed or rng.random() >= share:
            continue
        result = results[number]
        first_optional = min(result.optional | result.unordered, default=len(result.reads))
        candidates = [k for k in range(first_optional) if result.opcodes[k] in MULTI_READ_OPCODES]
        midway = [k for k in candidates if k > 0 and result.opcodes[k - 1] == result.opcodes[k]]
        pool = midway or candidates
        if not pool:
            continue
        read = int(pool[int(rng.integers(len(pool)))])
        added.append({"job": number, "read": read, "kind": str(rng.choice(["short", "long", "fail"]))})
    case["faults"] += added

    # Reads past the budget would make the outcome depend on timing.
    for _ in range(4):
        _, _, _, _, results = simulate(expand(case), name)
        over = {number for number, result in enumerate(results)
                if result.optional and len(result.reads) > case["jobs"][number]["budget"]}
        for number, result in enumerate(results):
            job = case["jobs"][number]
            if result.optional and (job["channel"], job["die"]) in disturbed:
                raise ValueError(f"{name}: job {number} on a die with read disturb may stop a step early")
        if not over:
            return case
        moved = [fault for fault in case["faults"] if fault["job"] in over and fault in added]
        case["faults"] = [fault for fault in case["faults"] if fault not in moved]
        for number in over - {fault["job"] for fault in moved}:
            case["jobs"][number] = dict(case["jobs"][number], budget=63)
    raise ValueError(f"{name}: jobs {sorted(over)} can still read past their budget")


def draw(description, name="case"):
    """The case that a random description stands for."""
    seed = int(description["random"])
    case = random_case(seed, dead_members=bool(description.get("dead_members")),
                       carried=bool(description.get("carried")))
    if description.get("loose_stops"):
        case["loose_stops"] = True
    if description.get("midstep"):
        case = midstep_faults(case, seed, name)
    return case


def run(case, out_dir, name="case"):
    """Generate the files of one case into out_dir; returns the job results in completion order."""
    drawn = "random" in case
    if drawn:
        case = draw(case, name)
    case = expand(case)
    os.makedirs(os.path.join(out_dir, "images"), exist_ok=True)
    z, dies, stimulus, faults, results = simulate(case, name)

    _write_lines(os.path.join(out_dir, "stimulus.txt"), stimulus)
    _write_dies(case, dies, out_dir)
    _write_lines(os.path.join(out_dir, "faults.txt"), [f"{number} {kind}" for number, kind in sorted(faults.items())])
    code_module.build(z).write_hex(os.path.join(out_dir, "code"))

    if case.get("measure"):
        _write_measured(case, dies, results, out_dir, z)
        return results

    completions, masks, reads, pages = [], [], [], []
    for index, result in enumerate(results):
        completions += [f"{beat:016x}" for beat in result.completion.beats()]
        masks += [f"{mask:016x}" for mask in result.completion.compare_masks()]
        reads += [f"{index} {address:016x} {offsets:016x}" + (" optional" if number in result.optional else "")
                  + (" late" if number in result.late else "") for number, (address, offsets) in enumerate(result.reads)]
        if result.dram is not None:
            address, page = result.dram
            pages.append(f"page {index} {address:012x}")
            pages += [f"{int.from_bytes(page[16 * k:16 * k + 16], 'little'):032x}" for k in range(len(page) // 16)]
    _write_lines(os.path.join(out_dir, "expected_cpl.hex"), completions)
    _write_lines(os.path.join(out_dir, "expected_mask.hex"), masks)
    _write_lines(os.path.join(out_dir, "expected_reads.txt"), reads)
    _write_lines(os.path.join(out_dir, "expected_dram.txt"), pages)
    _write_lines(os.path.join(out_dir, "manifest.txt"), [
        f"circ {z}", f"completions {len(results)}", f"reads {sum(len(r.reads) for r in results)}",
        f"pages {sum(r.dram is not None for r in results)}", f"faults {len(faults)}"])
    with open(os.path.join(out_dir, "summary.json"), "w") as handle:
        json.dump([r.completion.summary() for r in results], handle, indent=1)
        handle.write("\n")

    if not drawn:
        _check_expectations(name, results, case.get("expect", []))
    return results


def simulate(case, name="case"):
    """Run an expanded case through the flow model: the stimulus, the faults by case read and the job results."""
    z = int(case.get("circ", 64))
    registers = registers_for(case, z)
    dies = flow.DieArray(z, case.get("dies", []))
    engine = flow.Engine(z, registers, dies)
    engine.loose_stops = bool(case.get("loose_stops"))
    measure = bool(case.get("measure"))
    if measure and (case.get("faults") or any("apb" in item or "raw" in item for item in case.get("jobs", []))):
        raise ValueError(f"{name}: a measured case holds plain jobs only")
    stimulus = []

    def apb(address, data):
        error = 0 if registers.write(address, data) else 1
        stimulus.append(f"apb {address:04x} {data:08x} {error}")

    for address, data in apb_setup(case, z):
        apb(address, data)

    faults = {}
    results = []
    job_number = 0
    pending = False
    for item in case.get("jobs", []):
        if "apb" in item:
            for address, data in item["apb"]:
                apb(_number(address), _number(data))
            continue
        if "raw" in item:
            beats = [(int(t), _number(d)) for t, d in item["raw"]]
        else:
            beats = flow.job_beats(item)
        if measure:
            results.append(item)
        else:
            for fault in case.get("faults", []):
                if fault["job"] == job_number:
                    faults[engine.read_number + fault["read"]] = fault["kind"]
            engine.faults = dict(faults)
            produced, pending = engine.feed(beats)
            for result in produced:
                _check_rebuilt(name, result, dies, flow.job_fields([data for _, data in beats[:3]] + [0, 0, 0]))
            results += produced
        for tlast, data in beats:
            stimulus.append(f"job {tlast} {data:016x}")
        stimulus.append(f"wait {len(results)}")
        job_number += 1
    if pending:
        raise ValueError(f"{name}: the job stream ends inside a job")
    return z, dies, stimulus, faults, results


def _write_measured(case, dies, jobs, out_dir, z):
    """Files of a measured case: the data page each job must deliver, since outcomes are counted, not compared."""
    pages = []
    for index, job in enumerate(jobs):
        page = dies.expected_page(job)
        pages.append(f"page {index} {_number(job['dram']):012x}")
        pages += [f"{int.from_bytes(page[16 * k:16 * k + 16], 'little'):032x}" for k in range(len(page) // 16)]
    _write_lines(os.path.join(out_dir, "expected_pages.txt"), pages)
    _write_lines(os.path.join(out_dir, "manifest.txt"), [
        f"circ {z}", "measure 1", f"completions {len(jobs)}", f"pages {len(jobs)}", "faults 0"])
    with open(os.path.join(out_dir, "summary.json"), "w") as handle:
        json.dump({"jobs": len(jobs), "selection": case.get("selection", {})}, handle, indent=1)
        handle.write("\n")


def _write_lines(path, lines):
    with open(path, "w") as handle:
        handle.writelines(line + "\n" for line in lines)


def _write_dies(case, dies, out_dir):
    lines = []
    for die in case.get("dies", []):
        dead = die.get("dead") or "none"
        lines.append(f"die {die['channel']} {die['die']} {dead} {die.get('disturb_reads', 0)} "
                     f"{die.get('disturb_step', 0)}")
    for (channel, die, plane, block), content in sorted(dies.blocks.items()):
        for wordline, image in enumerate(content.images):
            relative = f"images/c{channel}_d{die}_p{plane}_b{block}_w{wordline}.hex"
            nand.write_image(os.path.join(out_dir, relative), image)
            lines.append(f"image {channel} {die} {plane} {block} {wordline} {relative}")
    _write_lines(os.path.join(out_dir, "dies.txt"), lines)


def load(path):
    with open(path) as handle:
        return json.load(handle)


def run_file(path, out_root):
    name = os.path.splitext(os.path.basename(path))[0]
    return run(load(path), os.path.join(out_root, name), name)
