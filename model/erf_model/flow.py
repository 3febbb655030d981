"""Flow model: jobs, steps, reads, decodes and completion records."""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from . import code as code_module
from . import calib, crc, decoder, nand, rebuild, regs

OUTCOME = {"corrected": 0, "rebuilt": 1, "erased": 2, "uncorrectable": 3, "bad_job": 4, "timeout": 5,
           "aborted": 6, "dram_error": 7}
REASON = {"none": 0, "exhausted": 1, "budget": 2, "dead_die": 3, "raid_member": 4, "field": 5, "tlast": 6,
          "align": 7, "unloaded": 8, "not_in_group": 9, "bad_step": 10}
RESULT = {"decode_ok": 0, "decode_fail": 1, "crc_fail": 2, "packet_rerun": 3, "packet_fail": 4,
          "fail_status": 5, "erased": 6, "all_zero": 7, "budget": 8, "sweep_ok": 9, "sweep_edge": 10,
          "early_raid": 11, "member_fail": 12, "abandoned": 13, "cal_ok": 14, "read_ok": 15}

END_TARGET = 16
HARD_TABLE = 0
SOFT_TABLES = {1: 0, 3: 1, 5: 2, 7: 3}
RAID_TABLE = 4
NEIGHBOR_TABLE = 5
CAL_TABLE = 7


# job descriptor

JOB_FIELDS = {
    "tag": (0, 0, 16), "program": (0, 16, 3), "channel": (0, 20, 4), "die": (0, 24, 3), "plane": (0, 28, 1),
    "page_type": (0, 30, 2), "block": (0, 32, 16), "wordline": (0, 48, 12),
    "deadline": (1, 0, 32), "budget": (1, 32, 6), "defect": (1, 40, 2), "dram": (2, 0, 48),
}
JOB_USED = [0, 0, 0]
for _beat, _low, _width in JOB_FIELDS.values():
    JOB_USED[_beat] |= ((1 << _width) - 1) << _low


def job_beats(job):
    """(tlast, data) beats of a job from a dict of named fields; tlast lists the flag of each beat sent."""
    beats = [0, 0, 0]
    for name, (beat, low, width) in JOB_FIELDS.items():
        value = int(job.get(name, 0), 0) if isinstance(job.get(name, 0), str) else int(job.get(name, 0))
        if not 0 <= value < (1 << width):
            raise ValueError(f"job field {name} = {value}")
        beats[beat] |= value << low
    for beat, extra in enumerate(job.get("reserved", [0, 0, 0])):
        beats[beat] |= int(extra, 0) if isinstance(extra, str) else int(extra)
    flags = job.get("tlast", [0, 0, 1])
    return [(int(flag), beats[beat]) for beat, flag in enumerate(flags)]


def job_fields(beats):
    values = {}
    for name, (beat, low, width) in JOB_FIELDS.items():
        values[name] = (beats[beat] >> low) & ((1 << width) - 1)
    return values


# completion record

@dataclass
class Completion:
    tag: int
    outcome: int
    reason: int = 0
    reads: int = 0
    iterations: int = 0
    weight_valid: int = 0
    steps: int = 0
    weight: int = 0
    c01: int = 0
    c10: int = 0
    offsets: list = field(default_factory=lambda: [0, 0, 0, 0])
    last_step: int = 0
    decodes: int = 0
    trace: list = field(default_factory=list)
    trace_count: int = None
    loose: tuple = ()  # fields that the arrival order of stripe members can change

    def __post_init__(self):
        if self.trace_count is None:
            self.trace_count = len(self.trace)

    def beats(self):
        trace = 0
        for position, (step, result) in enumerate(self.trace[:8]):
            trace |= ((step << 4) | result) << (8 * position)
        return [
            (self.tag | (self.outcome << 16) | (self.reason << 20) | (self.reads << 24)
             | (self.iterations << 32) | (self.weight_valid << 37) | (min(self.steps, 255) << 40)
             | (min(self.weight, 0xFFFF) << 48)),
            (min(self.c01, 0xFFFF) << 32) | (min(self.c10, 0xFFFF) << 48),
            (regs.pack_offsets(self.offsets) | (self.last_step << 32) | (min(self.decodes, 255) << 40)
             | (min(self.trace_count, 255) << 48)),
            trace,
        ]

    def compare_masks(self):
        """Per beat, the bits a testbench compares; loose fields are left out."""
        masks = [(1 << 64) - 1] * 4
        for name in self.loose:
            beat, low, width = LOOSE_FIELDS[name]
            masks[beat] &= ~(((1 << width) - 1) << low)
        return masks

    def summary(self):
        name = {v: k for k, v in OUTCOME.items()}[self.outcome]
        reason = {v: k for k, v in REASON.items()}[self.reason]
        return {"tag": self.tag, "outcome": name, "reason": reason, "reads": self.reads,
                "iterations": self.iterations, "first_weight": self.weight if self.weight_valid else None,
                "steps": self.steps, "decodes": self.decodes, "c01": self.c01, "c10": self.c10,
                "offsets": list(self.offsets), "last_step": self.last_step, "trace_count": self.trace_count,
                "trace": [[s, {v: k for k, v in RESULT.items()}[r]] for s, r in self.trace]}


LOOSE_FIELDS = {"weight": (0, 48, 16), "iterations": (0, 32, 5), "c01": (1, 32, 16), "c10": (1, 48, 16),
                "decodes": (2, 40, 8), "reads": (0, 24, 6)}


# read descriptors

def descriptor(kind, level, channel, die, plane, page_type, block, wordline, offsets, tag=0):
    address = (tag | (kind << 6) | (level << 7) | (channel << 10) | (die << 14) | (plane << 17)
               | (page_type << 18) | (block << 20) | (wordline << 36))
    offsets_beat = (1 << 63) | tag | (regs.pack_offsets(offsets) << 8)
    return address, offsets_beat


def parse_descriptor(address, offsets_beat):
    return {"tag": address & 0x3F, "kind": (address >> 6) & 1, "level": (address >> 7) & 7,
            "channel": (address >> 10) & 0xF, "die": (address >> 14) & 7, "plane": (address >> 17) & 1,
            "page_type": (address >> 18) & 3, "block": (address >> 20) & 0xFFFF,
            "wordline": (address >> 36) & 0xFFF, "offsets": regs.unpack_offsets(offsets_beat >> 8)}


# die array

class DieArray:
    """Dies as the die model serves them: images, read counters, dead dies."""

    def __init__(self, z, dies):
        self.z = z
        self.dies = {}
        self.blocks = {}
        self.counters = {}
        for die in dies:
            key = (die["channel"], die["die"])
            self.dies[key] = {"dead": die.get("dead"), "disturb_reads": die.get("disturb_reads", 0),
                              "disturb_step": die.get("disturb_step", 0)}
            for block in die.get("blocks", []):
                address = (die["channel"], die["die"], block.get("plane", 0), block["block"])
                if "parity_of" not in block:
                    self.blocks[address] = nand.build_block(z, nand.BlockParams.from_dict(block), address)

        # a parity block holds the XOR of its data members' codewords, so it is built after them
        for die in dies:
            for block in die.get("blocks", []):
                if "parity_of" not in block:
                    continue
                plane, number = block.get("plane", 0), block["block"]
                sources = [self.blocks[(channel, member, plane, number)] for channel, member in block["parity_of"]]
                address = (die["channel"], die["die"], plane, number)
                self.blocks[address] = nand.build_block(z, nand.BlockParams.from_dict(block), address,
                                                        nand.parity_codewords(sources))

    def sense(self, read, count=True, earlier=0):
        """Response class and bits of one read: 'good' with bits, or 'fail'. With count clear the read leaves the
        block's read counter alone, and earlier reads of the block not yet counted add to it."""
        key = (read["channel"], read["die"])
        die = self.dies.get(key, {"dead": None, "disturb_reads": 0, "disturb_step": 0})
        if die["dead"] == "fail":
            return "fail", None
        n = 144 * self.z
        if die["dead"] == "zero":
            return "good", np.zeros(n, dtype=np.uint8)
        address = (read["channel"], read["die"], read["plane"], read["block"])
        block = self.blocks.get(address)
        if block is None or read["wordline"] >= block.images.shape[0]:
            return "fail", None
        before = self.counters.get(address, 0) + earlier
        if count:
            self.counters[address] = before + 1
        if read["kind"] == 0 and read["page_type"] > 2 or read["kind"] == 1 and not 1 <= read["level"] <= 7:
            return "fail", None
        voltage = nand.disturbed(block.images[read["wordline"]], before, die["disturb_reads"], die["disturb_step"])
        if read["kind"] == 1:
            return "good", nand.level_sense(voltage, read["level"], read["offsets"][0])
        return "good", nand.page_read(voltage, read["page_type"], read["offsets"])

    def count(self, read, reads):
        """Adds reads to the read counter of the block that read addresses."""
        address = (read["channel"], read["die"], read["plane"], read["block"])
        if address in self.blocks and self.dies.get((read["channel"], read["die"]), {}).get("dead") is None:
            self.counters[address] = self.counters.get(address, 0) + reads

    def expected_page(self, job):
        address = (job["channel"], job["die"], job["plane"], job["block"])
        return self.blocks[address].pages.get((job["wordline"], job["page_type"]))


# engine

class Dead(Exception):
    pass


@dataclass
class JobResult:
    completion: Completion
    reads: list = field(default_factory=list)
    dram: tuple = None
    optional: set = field(default_factory=set)  # indices of reads the engine may or may not issue
    opcodes: list = field(default_factory=list)  # opcode of the step that issues each read
    unordered: set = field(default_factory=set)  # indices of reads whose place in the issue order may vary
    late: set = field(default_factory=set)  # indices of reads that may still be out when the job ends
    decodes: list = field(default_factory=list)  # decode results, or a list of alternatives for a part that races


def log_bin(value):
    return int(value + 1).bit_length() - 1


def bias_bin(c01, c10):
    return max(-8, min(7, log_bin(c01) - log_bin(c10))) + 8


class Engine:
    def __init__(self, z, registers, dies, faults=None, soft_bits=3):
        self.z = z
        self.soft_bits = soft_bits
        self.stripe_max = registers.stripe_max
        self.regs = registers
        self.dies = dies
        self.faults = dict(faults or {})
        # With loose stops a step that ends early lists the reads after the abnormal one as optional
        self.loose_stops = False
        self.read_number = 0
        self._code_key = None
        self._code = None
        self._collected = []
        self._discarding = False
        self.last_context = None

    # job stream

    def feed(self, beats):
        """Completions for more (tlast, data) job beats, in acceptance order.

        Returns the results and whether the stream stops inside a job or a discard.
        """
        results = []
        for tlast, data in beats:
            if self._discarding:
                self._discarding = not tlast
                continue
            self._collected.append(data)
            if tlast and len(self._collected) < 3:
                results.append(self._bad(self._collected[0], "tlast"))
                self._collected = []
            elif len(self._collected) == 3:
                if not tlast:
                    results.append(self._bad(self._collected[0], "tlast"))
                    self._discarding = True
                else:
                    results.append(self.run_job(self._collected))
                self._collected = []
        return results, bool(self._collected) or self._discarding

    def _bad(self, beat0, reason):
        return JobResult(Completion(tag=beat0 & 0xFFFF, outcome=OUTCOME["bad_job"], reason=REASON[reason]))

    def validate(self, beats):
        job = job_fields(beats)
        r = self.regs
        if not (r["CTRL"] & 1) or (r["TABLE_VALID"] & 0x1F) != 0x1F or (job["defect"] in (1, 2) and not r.valid(7)):
            return "unloaded"
        if any(beats[b] & ~JOB_USED[b] for b in range(3)) or job["budget"] == 0 or job["deadline"] == 0 \
                or job["defect"] == 3:
            return "field"
        if job["dram"] % (16 * self.z):
            return "align"
        return None

    def code(self):
        key = (self.regs.code_p1.tobytes(), self.regs.code_p2.tobytes())
        if key != self._code_key:
            self._code_key = key
            self._code = code_module.from_words(self.z, self.regs.code_p1, self.regs.code_p2)
            # The engine does not check the pass-2 order, so a case that breaks it has no defined result.
            for layer in range(code_module.LAYERS):
                if sorted(self._code.write_order[layer].tolist()) != list(range(code_module.PER_LAYER)):
                    raise ValueError(f"pass-2 order of layer {layer} is not a permutation")
        return self._code

    # one job

    def run_job(self, beats):
        reason = self.validate(beats)
        if reason:
            return self._bad(beats[0], reason)
        job = job_fields(beats)
        state = _Context(job)
        self.last_context = state
        if self.regs.valid(5):
            index = regs.retry_index(job["channel"], job["die"], job["plane"], job["page_type"])
            state.offsets = regs.unpack_offsets(int(self.regs.retry[index]))
        try:
            outcome, reason_name = self._program(job, state)
        except Dead:
            outcome, reason_name = "uncorrectable", "dead_die"
        completion = Completion(
            tag=job["tag"], outcome=OUTCOME[outcome], reason=REASON[reason_name], reads=state.reads,
            iterations=state.iterations, weight_valid=int(state.first_weight is not None),
            steps=state.steps, weight=state.first_weight or 0, c01=state.c01, c10=state.c10,
            offsets=list(state.offsets), last_step=state.last_step, decodes=state.decodes,
            trace=list(reversed(state.trace)), loose=tuple(sorted(state.loose)))
        return JobResult(completion, state.descriptors, state.dram, set(state.optional), list(state.opcodes),
                         set(state.unordered), set(state.late), list(state.decode_log))

    def _program(self, job, state):
        handlers = {regs.OPCODES["hard"]: self._hard, regs.OPCODES["soft"]: self._soft,
                    regs.OPCODES["sweep"]: self._sweep, regs.OPCODES["calibrate"]: self._calibrate,
                    regs.OPCODES["neighbor"]: self._neighbor, regs.OPCODES["raid"]: self._raid}
        step = 0
        while True:
            if step >= END_TARGET:
                return "uncorrectable", "exhausted"
            word = self.regs.step(job["program"], step)
            if not regs.step_valid(word, self.soft_bits):
                return "bad_job", "bad_step"
            fields = regs.step_fields(word)
            if fields["op"] == regs.OPCODES["end"]:
                return "uncorrectable", "exhausted"
            if fields["op"] not in handlers:
                raise NotImplementedError(f"opcode {fields['op']} is outside the flow model")
            state.opcode = fields["op"]
            outcome = handlers[fields["op"]](job, state, step, fields)
            if isinstance(outcome, tuple):
                return outcome
            step = outcome

    # reading steps

    def _reading_step(self, job, state, step, count, make_reads):
        """Start a reading step, issue its reads, and rerun it once after a short or long packet.

        count(rerun) is the number of reads and make_reads(rerun) builds them once the step has started. Returns the
        responses, a final (outcome, reason), or the string "fail" for the failure target.

        Reads are issued in order with at most CAP of the job's channel outstanding, and responses are taken in issue
        order, so read j + CAP is issued when response j ends. The engine stops issuing at the first abnormal
        response, which leaves reads 0 to k + CAP - 1 issued when read k is abnormal. The count is exact with CAP 1,
        or with CAP at least the step's reads and every read issued before the first response ends, and otherwise
        only while the responses of the channel return in issue order. CAP 0 holds the channel, which the model
        cannot show, so it issues the whole step then.

        With loose stops the reads are issued one at a time, and those after an abnormal response are listed as
        optional without being sensed, so the count is the least the engine can issue.
        """
        rerun = False
        while True:
            if job["budget"] - state.reads < count(rerun):
                state.trace.append((step, RESULT["budget"]))
                return "uncorrectable", "budget"
            state.steps += 1
            state.last_step = step
            reads = make_reads(rerun)
            window = self.regs.caps[job["channel"]] or len(reads)
            if self.loose_stops:
                window = 1
            responses = [self._read(job, state, read) for read in reads[:window]]
            abnormal = None
            for index, read in enumerate(reads):
                kind, bits = responses[index]
                if kind != "good" or read["classify"] and self._classify(bits) is not None:
                    abnormal = read, kind, bits
                    break
                if index + window < len(reads):
                    responses.append(self._read(job, state, reads[index + window]))
            if abnormal is None:
                return [bits for _, bits in responses]
            if self.loose_stops and index + 1 < len(reads):
                # The engine may have issued any of the later reads before the abnormal response ended.
                for later in reads[index + 1:]:
                    state.optional.add(len(state.descriptors))
                    self._describe(job, state, later)
                state.loose.add("reads")
            read, kind, bits = abnormal
            if kind in ("short", "long"):
                if not rerun:
                    state.trace.append((step, RESULT["packet_rerun"]))
                    rerun = True
                    continue
                state.trace.append((step, RESULT["packet_fail"]))
                return "fail"
            if kind == "fail":
                state.trace.append((step, RESULT["fail_status"]))
                if read["own"]:
                    return self._escalate(job, state)
                return "fail"
            if self._classify(bits) == "erased":
                state.trace.append((step, RESULT["erased"]))
                return "erased", "none"
            state.trace.append((step, RESULT["all_zero"]))
            return self._escalate(job, state)

    def _classify(self, bits):
        zeros = int((bits == 0).sum())
        if zeros < self.regs["ERASED_LIMIT"]:
            return "erased"
        if bits.size - zeros < self.regs["ZERO_LIMIT"]:
            return "all_zero"
        return None

    def _page_read(self, job, offsets):
        return {"kind": 0, "level": 0, "wordline": job["wordline"], "offsets": list(offsets), "own": True,
                "classify": True}

    def _level_sense(self, job, level, offset, wordline=None, own=True):
        return {"kind": 1, "level": level, "wordline": job["wordline"] if wordline is None else wordline,
                "offsets": [offset, 0, 0, 0], "own": own, "classify": False}

    def _describe(self, job, state, read):
        channel, die = read.get("channel", job["channel"]), read.get("die", job["die"])
        state.descriptors.append(descriptor(read["kind"], read["level"], channel, die, job["plane"], job["page_type"],
                                            job["block"], read["wordline"], read["offsets"]))
        state.opcodes.append(state.opcode)

    def _read(self, job, state, read):
        request = {"kind": read["kind"], "level": read["level"], "offsets": list(read["offsets"])}
        request.update({k: job[k] for k in ("channel", "die", "plane", "page_type", "block")})
        request.update({k: read[k] for k in ("channel", "die") if k in read})
        request["wordline"] = read["wordline"]
        self._describe(job, state, read)
        state.reads += 1
        number = self.read_number
        self.read_number += 1
        kind, bits = self.dies.sense(request)
        return self.faults.get(number, kind), bits

    def _escalate(self, job, state):
        """Dead-die escalation: the first RAID step of the program, whose rebuild takes fresh buffers."""
        for index in range(16):
            if regs.step_fields(self.regs.step(job["program"], index))["op"] == regs.OPCODES["raid"]:
                state.buffer = None
                return index
        raise Dead()

    # opcodes

    def _hard(self, job, state, step, fields):
        def make(rerun):
            if not fields["adaptive"]:
                state.offsets = self.regs.offset_set(fields["oset"], job["page_type"])
            return [self._page_read(job, state.offsets)]

        responses = self._reading_step(job, state, step, lambda rerun: 1, make)
        if not isinstance(responses, list):
            return self._lost(state, fields, responses)
        calibrated = state.buffer.calibrated if state.buffer is not None else None
        state.buffer = _Buffer(center=list(state.offsets), delta=0, reads=1, bins=responses[0].astype(np.int64),
                               calibrated=calibrated)
        return self._decode(job, state, step, fields, HARD_TABLE, neighbor=False)

    def _lost(self, state, fields, outcome):
        # A rerun has started to load the buffer, so what it held is gone.
        if outcome != "fail":
            return outcome
        if state.buffer is not None:
            state.buffer.reads = 0
            state.buffer.tally_cells = state.buffer.tally_ones = None
        return fields["fail"]

    def _soft(self, job, state, step, fields):
        reads, delta = fields["reads"], regs.signed8(fields["delta"])
        held = state.buffer
        extend = (fields["extend"] and held is not None and 1 <= held.reads < reads
                  and (held.reads == 1 or held.delta == delta)
                  and all(2 * abs(state.offsets[k] - held.center[k]) < abs(delta) for k in range(4)))
        center = list(held.center) if extend else list(state.offsets)
        first = held.reads if extend else 0

        def count(rerun):
            return reads if rerun else reads - first

        def make(rerun):
            start = 0 if rerun else first
            return [self._page_read(job, offsets) for offsets in calib.soft_series(center, delta, start, reads - start)]

        responses = self._reading_step(job, state, step, count, make)
        if not isinstance(responses, list):
            return self._lost(state, fields, responses)
        top = (1 << self.soft_bits) - 1
        if extend and len(responses) == reads - first:
            bins = held.bins.copy()
        else:
            bins = np.zeros(144 * self.z, dtype=np.int64)
        for bits in responses:
            bins = np.minimum(bins + bits, top)
        calibrated = held.calibrated if held is not None else None
        state.buffer = _Buffer(center=center, delta=delta, reads=reads, bins=bins, calibrated=calibrated)
        return self._decode(job, state, step, fields, fields["llr"], neighbor=bool(fields["neighbor"]))

    def _sweep(self, job, state, step, fields):
        levels = nand.PAGE_LEVELS[job["page_type"]] if job["page_type"] < len(nand.PAGE_LEVELS) else ()
        swept = [k for k in range(len(levels)) if (fields["mask"] >> k) & 1]
        sweep_step = fields["sweep_step"]
        state.buffer = None

        def make(rerun):
            return [self._level_sense(job, levels[k], offset)
                    for k in swept for offset in calib.sweep_series(state.offsets[k], sweep_step)]

        responses = self._reading_step(job, state, step, lambda rerun: calib.SWEEP_SENSES * len(swept), make)
        if not isinstance(responses, list):
            return fields["fail"] if responses == "fail" else responses
        edge = False
        for position, k in enumerate(swept):
            counts = [int(bits.sum()) for bits in responses[16 * position:16 * position + 16]]
            valley = calib.fit_valley(counts, state.offsets[k], sweep_step, self.regs["FLAT_LIMIT"])
            state.offsets[k] = valley.offset
            state.valleys.append(valley)
            edge = edge or valley.edge
        state.trace.append((step, RESULT["sweep_edge" if edge else "sweep_ok"]))
        return fields["fail"] if edge else step + 1

    def _neighbor(self, job, state, step, fields):
        state.buffer = None
        state.neighbor = None
        n = 144 * self.z
        if job["wordline"] + 1 >= 1 << 12:
            state.steps += 1
            state.last_step = step
            state.neighbor = np.ones(n, dtype=np.int64)
            state.trace.append((step, RESULT["read_ok"]))
            return step + 1

        def make(rerun):
            return [self._level_sense(job, calib.NEIGHBOR_LEVEL, 0, job["wordline"] + 1, own=False)]

        responses = self._reading_step(job, state, step, lambda rerun: 1, make)
        if not isinstance(responses, list):
            return fields["fail"] if responses == "fail" else responses
        state.neighbor = responses[0].astype(np.int64)
        state.trace.append((step, RESULT["read_ok"]))
        return step + 1

    def _calibrate(self, job, state, step, fields):
        held = state.buffer
        if held is None or held.tally_cells is None:
            return fields["fail"]
        state.steps += 1
        state.last_step = step
        held.calibrated = calib.llr_table(held.tally_cells, held.tally_ones)
        state.trace.append((step, RESULT["cal_ok"]))
        return self._decode(job, state, step, fields, CAL_TABLE, neighbor=held.tally_neighbor)

    # stripe rebuild

    def _raid(self, job, state, step, fields):
        if not self.regs.valid(6):
            state.trace.append((step, RESULT["member_fail"]))
            return "uncorrectable", "raid_member"
        own = (job["channel"], job["die"])
        members = self.regs.stripe_members(*own)
        if members is None or own not in [(channel, die) for channel, die, _ in members]:
            return "bad_job", "not_in_group"
        survivors = [member for member in members if member[:2] != own]
        if job["budget"] - state.reads < len(survivors):
            state.trace.append((step, RESULT["budget"]))
            return "uncorrectable", "budget"
        state.steps += 1
        state.last_step = step
        state.buffer = None

        # Every order of member reads and decodes that the rebuild rules allow is walked, since reads and decodes
        # race. The reads that some order leaves out are optional, and record fields that differ are loose.
        walk, decoded = self._walk(job, state, fields, survivors)
        if len({path.lost for path in walk.paths}) > 1:
            raise ValueError(f"job {job['tag']:#06x}: whether the rebuild loses a member depends on timing")
        paths = sorted(walk.paths, key=lambda path: (len(path.reads), path.reads, path.first_decode or (), path.decodes))
        reference = paths[0]
        counts = [Counter(member for member, _ in path.reads) for path in paths]
        required = {m: min(count[m] for count in counts) for m in range(len(survivors))}
        most = {m: max(count[m] for count in counts) for m in range(len(survivors))}
        late = {member for path in paths for member, _ in path.late}
        listed = Counter()
        order = [member for member, _ in walk.prefix]
        order += sorted((Counter(required) - Counter(order)).elements())
        order += sorted((Counter(most) - Counter(required)).elements())
        for position, member in enumerate(order):
            if listed[member] >= required[member]:
                state.optional.add(len(state.descriptors))
            if position >= len(walk.prefix):
                state.unordered.add(len(state.descriptors))
            if member in late:
                state.late.add(len(state.descriptors))
            listed[member] += 1
            self._describe(job, state, self._member_request(job, survivors[member]))
        self.read_number += sum(required.values())
        self._count_member_reads(job, survivors, required)
        state.reads += len(reference.reads)
        if len({len(path.reads) for path in paths}) > 1:
            state.loose.add("reads")

        # decoder activity of the member decodes
        state.decode_log.append([[decoded[key] for key in sorted(path.decodes)] for path in paths])
        if len({len(path.decodes) for path in paths}) > 1:
            state.loose.add("decodes")
        state.decodes += len(reference.decodes)
        lasts = {(r.iterations, r.c01, r.c10) for r in (decoded.get(p.last_decode) for p in paths) if r is not None}
        if reference.lost and (len(lasts) > 1 or lasts and any(path.last_decode is None for path in paths)):
            # a rebuilt page's own decode comes last and is the same on every path
            state.loose.update(("iterations", "c01", "c10"))
        if reference.last_decode is not None:
            last = decoded[reference.last_decode]
            state.iterations, state.c01, state.c10 = last.iterations, last.c01, last.c10
        if state.first_weight is None:
            weights = {decoded[path.first_decode].first_weight if path.first_decode else None for path in paths}
            if len(weights) > 1:
                state.loose.add("weight")
            if reference.first_decode is not None:
                state.first_weight = decoded[reference.first_decode].first_weight

        if reference.lost:
            state.trace.append((step, RESULT["member_fail"]))
            return "uncorrectable", "raid_member"
        accumulator = np.zeros(144 * self.z, dtype=np.uint8)
        for member in range(len(survivors)):
            word = decoded[(member, 2)] if (member, 2) in reference.decodes else decoded[(member, 1)]
            accumulator ^= word.decisions.astype(np.uint8)
        result = self._run_decode(state, self.regs.llr[RAID_TABLE], accumulator.astype(np.int64), None, 1,
                                  fields["iter"], None)
        if result.converged:
            page = crc.page_from_bits(result.decisions[:128 * self.z])
            if crc.good(page):
                state.trace.append((step, RESULT["decode_ok"]))
                state.dram = (job["dram"], page)
                return "rebuilt", "none"
            state.trace.append((step, RESULT["crc_fail"]))
        else:
            state.trace.append((step, RESULT["decode_fail"]))
        # the rebuilt page was not read from the job's die, so its corrections say nothing about the offsets
        return fields["fail"]

    def _walk(self, job, state, fields, survivors):
        """The rebuild's orders, and the decodes of the member reads that any of them takes.

        A fault hits the read at its position among the job's reads, as the testbench places it, so which member it
        hits may depend on the order. Fault numbers past the job's required reads belong to the next job, so the walk
        is repeated until the required count no longer moves.
        """
        base = self.read_number
        sensed, decoded = {}, {}

        def classify(member, attempt, position, limit):
            number = base + position
            kind = self.faults.get(number, "good") if position < limit else "good"
            if (member, attempt) not in sensed:
                # members sit on dies of their own, so a member's second read follows its first on its block
                sensed[member, attempt] = self.dies.sense(self._member_read_request(job, survivors[member]),
                                                          count=False, earlier=attempt - 1)
            natural, bits = sensed[member, attempt]
            if kind == "good":
                kind = natural
            if kind != "good" or self._classify(bits) is not None:
                return rebuild.READ_FAIL, None
            return "good", bits

        limit = len(survivors) * 2
        for _ in range(4):
            def outcome(member, attempt, position, limit=limit):
                kind, bits = classify(member, attempt, position, limit)
                if kind == rebuild.READ_FAIL:
                    return rebuild.READ_FAIL
                key = (member, attempt)
                if key not in decoded:
                    decoded[key] = self._member_decode(fields, survivors[member], bits)
                return rebuild.FOLD if decoded[key].folded else rebuild.DECODE_FAIL

            walk = rebuild.explore(len(survivors), job["budget"] - state.reads, outcome)
            counts = [Counter(member for member, _ in path.reads) for path in walk.paths]
            required = sum(min(count[m] for count in counts) for m in range(len(survivors)))
            if required == limit or not any(base + required <= number < base + limit for number in self.faults):
                return walk, decoded
            limit = required
        raise ValueError(f"job {job['tag']:#06x}: the faults of the rebuild do not settle on its reads")

    def _member_request(self, job, member):
        channel, die, _ = member
        offsets = [0, 0, 0, 0]
        if self.regs.valid(5):
            index = regs.retry_index(channel, die, job["plane"], job["page_type"])
            offsets = regs.unpack_offsets(int(self.regs.retry[index]))
        return {"kind": 0, "level": 0, "wordline": job["wordline"], "offsets": offsets, "channel": channel, "die": die}

    def _member_read_request(self, job, member):
        request = self._member_request(job, member)
        request.update({k: job[k] for k in ("plane", "page_type", "block")})
        return request

    def _count_member_reads(self, job, survivors, required):
        for member, reads in required.items():
            self.dies.count(self._member_read_request(job, survivors[member]), reads)

    def _member_decode(self, fields, member, bits):
        """A member's decode, with folded set when the member counts."""
        result = decoder.decode(self.code(), self.regs.llr[HARD_TABLE], bits.astype(np.int64), None, reads=1,
                                limit=fields["iter"], early_limit=None,
                                **decoder.register_arithmetic(self.regs["DEC_OFFSET"]))
        parity = member[2]
        result.folded = result.converged and (parity or crc.good(crc.page_from_bits(result.decisions[:128 * self.z])))
        return result

    # decoding

    def _run_decode(self, state, table, classes, defect, reads, limit, early_limit):
        result = decoder.decode(self.code(), table, classes, defect, reads=reads, limit=limit,
                                early_limit=early_limit, **decoder.register_arithmetic(self.regs["DEC_OFFSET"]))
        state.decodes += 1
        state.decode_log.append(result)
        state.iterations = result.iterations
        state.c01, state.c10 = result.c01, result.c10
        if state.first_weight is None:
            state.first_weight = result.first_weight
        return result

    def _bias(self, job, state, result):
        r = bias_bin(result.c01, result.c10)
        state.offsets = [max(-128, min(127, state.offsets[k] + int(self.regs.bias[job["page_type"], k, r])))
                         for k in range(4)]

    def _table(self, state, select, neighbor):
        held = state.buffer
        if select == CAL_TABLE:
            if held.calibrated is not None:
                return np.array(held.calibrated)
            select = NEIGHBOR_TABLE if neighbor else SOFT_TABLES.get(held.reads, HARD_TABLE)
        return self.regs.llr[select]

    def _decode(self, job, state, step, fields, select, neighbor):
        held = state.buffer
        classes = held.bins
        if neighbor:
            bits = state.neighbor if state.neighbor is not None else np.zeros_like(held.bins)
            classes = held.bins + 8 * bits
        defect = None
        if job["defect"] in (1, 2):
            defect = self.regs.defect[job["defect"] - 1]
        first = state.first_weight is None
        result = decoder.decode(self.code(), self._table(state, select, neighbor), classes, defect, reads=held.reads,
                                limit=fields["iter"], early_limit=self.regs["SYND_LIMIT"] if first else None,
                                **decoder.register_arithmetic(self.regs["DEC_OFFSET"]))
        state.decodes += 1
        state.decode_log.append(result)
        state.iterations = result.iterations
        state.c01, state.c10 = result.c01, result.c10
        held.tally_cells, held.tally_ones, held.tally_neighbor = result.tally_cells, result.tally_ones, neighbor
        if first:
            state.first_weight = result.first_weight
        if result.escalated:
            state.trace.append((step, RESULT["early_raid"]))
            return self._escalate(job, state)
        if result.converged:
            page = crc.page_from_bits(result.decisions[:128 * self.z])
            if crc.good(page):
                state.trace.append((step, RESULT["decode_ok"]))
                state.dram = (job["dram"], page)
                if self.regs.valid(5):
                    index = regs.retry_index(job["channel"], job["die"], job["plane"], job["page_type"])
                    self.regs.retry[index] = regs.pack_offsets(state.offsets)
                return "corrected", "none"
            state.trace.append((step, RESULT["crc_fail"]))
        else:
            state.trace.append((step, RESULT["decode_fail"]))
        r = bias_bin(result.c01, result.c10)
        state.offsets = [max(-128, min(127, state.offsets[k] + int(self.regs.bias[job["page_type"], k, r])))
                         for k in range(4)]
        return fields["fail"]


@dataclass
class _Buffer:
    center: list
    delta: int
    reads: int
    bins: np.ndarray
    calibrated: list = None
    tally_cells: np.ndarray = None
    tally_ones: np.ndarray = None
    tally_neighbor: bool = False


@dataclass
class _Context:
    job: dict
    offsets: list = field(default_factory=lambda: [0, 0, 0, 0])
    reads: int = 0
    steps: int = 0
    last_step: int = 0
    decodes: int = 0
    iterations: int = 0
    first_weight: int = None
    c01: int = 0
    c10: int = 0
    trace: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)
    dram: tuple = None
    buffer: _Buffer = None
    neighbor: np.ndarray = None
    valleys: list = field(default_factory=list)
    loose: set = field(default_factory=set)
    optional: set = field(default_factory=set)
    opcodes: list = field(default_factory=list)
    opcode: int = 0
    unordered: set = field(default_factory=set)
    late: set = field(default_factory=set)
    decode_log: list = field(default_factory=list)
