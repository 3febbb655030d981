"""Hard decoder at its ports: registers, input framing, frames in order, statistics and the stimulus files."""

from dataclasses import dataclass, field

import numpy as np

from . import hd

# register addresses
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
CODE_VALID = 0x010
ITER_CAP = 0x014
ERASED_LIMIT = 0x018
ZERO_LIMIT = 0x01C
ERR_CAUSE = 0x020
ERR_MASK = 0x024
STAT_CLEAR = 0x028
STAT_OUTCOME = 0x040
STAT_ITERATIONS = 0x060
STAT_IN_STALL = 0x064
STAT_OUT_HOLD = 0x068
STAT_DROPPED = 0x06C
SCHEDULE = 0x100
COLUMN = 0x1000

ID_VALUE = 0x48444310
COUNTER_MAX = 0xFFFFFFFF

# error causes
ERR_TABLE, ERR_ENABLE, ERR_LENGTH, ERR_ACCESS = (1 << bit for bit in range(4))

READ_ONLY = {ID, BUILD, STATUS, STAT_ITERATIONS, STAT_IN_STALL, STAT_OUT_HOLD, STAT_DROPPED} | {
    STAT_OUTCOME + 4 * o for o in range(7)}


class StimulusError(Exception):
    """A stimulus whose expected result would depend on timing."""


@dataclass
class OutputPacket:
    phase: int
    record: hd.Record
    info: np.ndarray
    frame: hd.Frame = None

    def beats(self, z):
        """(tuser, last, data) of each output beat."""
        words = [hd.bits_to_int(self.info[k:k + hd.BEAT_BITS]) for k in range(0, self.info.size, hd.BEAT_BITS)]
        count = hd.out_beats(z)
        result = []
        for index, data in enumerate(words):
            user = 1 if index == 0 else 0
            if index == count - 1:
                user |= self.record.pack() << 1
            result.append((user, int(index == count - 1), data))
        return result


@dataclass
class OpenPacket:
    tag: int
    settings: hd.Settings
    beats: int = 0
    bits: np.ndarray = None


@dataclass
class Registers:
    enable: int = 0
    code_valid: int = 0
    cap: int = hd.ITER_CAP
    erased_limit: int = hd.ERASED_LIMIT
    zero_limit: int = hd.ZERO_LIMIT
    err_cause: int = 0
    err_mask: int = 0
    schedule: list = field(default_factory=lambda: list(hd.DEFAULT_SCHEDULE))
    outcomes: list = field(default_factory=lambda: [0] * 7)
    iterations: int = 0
    dropped: int = 0


class Block:
    """The block as its ports see it, in transaction order.

    Beats and APB accesses are taken in the order given. Frames are decoded when their packet ends and leave in that
    order, so the statistics hold once every frame has left. Table writes and STAT_CLEAR need the block empty, which
    the model knows only after sync().
    """

    def __init__(self, z, stale=hd.STALE, table=None):
        self.z = z
        self.stale = stale
        self.words = np.zeros(hd.ENTRIES, dtype=np.int64) if table is None else hd.table_words(table).copy()
        self._core = None
        self.phase = 0
        self.outputs = []
        self.reset(first=True)

    # reset and state

    def reset(self, first=False):
        self.regs = Registers()
        self.open = None
        self.empty = True
        if not first:
            self.phase += 1

    @property
    def core(self):
        if self._core is None:
            self._core = hd.Core(self.z, hd.table_from_words(self.z, self.words), self.stale)
        return self._core

    def sync(self):
        if self.open is not None:
            raise StimulusError("sync with a packet open")
        self.empty = True

    def settings(self):
        return hd.Settings(self.regs.cap, self.regs.erased_limit, self.regs.zero_limit, tuple(self.regs.schedule))

    # APB

    def write(self, address, data):
        """APB write; returns 1 when it answers PSLVERR."""
        regs = self.regs
        data &= 0xFFFFFFFF
        table_open = not regs.enable and self.empty and self.open is None
        if SCHEDULE <= address < SCHEDULE + 4 * hd.SCHEDULE_ENTRIES or COLUMN <= address < COLUMN + 4 * hd.ENTRIES:
            if not regs.enable and not self.empty:
                raise StimulusError("table write while frames may still be inside; sync first")
            if not table_open:
                regs.err_cause |= ERR_TABLE
                return 1
            if address >= COLUMN:
                index = (address - COLUMN) // 4
                self.words[index] = (data & 0xF00) | ((data & 0xFF) % self.z)
                self._core = None
                regs.code_valid = 0
            else:
                regs.schedule[(address - SCHEDULE) // 4] = data & 7
            return 0
        if address == CTRL:
            if data & 1 and not regs.code_valid:
                regs.err_cause |= ERR_ENABLE
                return 1
            regs.enable = data & 1
            return 0
        if address == CODE_VALID:
            if not regs.enable and not self.empty:
                raise StimulusError("CODE_VALID write while frames may still be inside; sync first")
            if not table_open:
                regs.err_cause |= ERR_TABLE
                return 1
            regs.code_valid = data & 1
            return 0
        if address == ITER_CAP:
            if data & 0x1F == 0:
                regs.err_cause |= ERR_ACCESS
                return 1
            regs.cap = data & 0x1F
            return 0
        if address == ERASED_LIMIT:
            regs.erased_limit = data & 0xFFFF
            return 0
        if address == ZERO_LIMIT:
            regs.zero_limit = data & 0xFFFF
            return 0
        if address == ERR_CAUSE:
            regs.err_cause &= ~data & 0xF
            return 0
        if address == ERR_MASK:
            regs.err_mask = data & 0xF
            return 0
        if address == STAT_CLEAR:
            if not self.empty:
                raise StimulusError("STAT_CLEAR while frames may still be inside; sync first")
            regs.outcomes = [0] * 7
            regs.iterations = 0
            regs.dropped = 0
            return 0
        regs.err_cause |= ERR_ACCESS
        return 1

    def read(self, address):
        """(data, mask) of an APB read after sync(); mask is 0 for the timing counters. None for a refused read."""
        regs = self.regs
        if not self.empty:
            raise StimulusError("register read before sync")
        if address == ID:
            return ID_VALUE, COUNTER_MAX
        if address == BUILD:
            return self.z | (self.stale << 12) | (hd.groups(self.z) << 16), COUNTER_MAX
        if address == CTRL:
            return regs.enable, COUNTER_MAX
        if address == STATUS:
            return regs.enable | (regs.code_valid << 1) | 4, COUNTER_MAX
        if address == CODE_VALID:
            return regs.code_valid, COUNTER_MAX
        if address == ITER_CAP:
            return regs.cap, COUNTER_MAX
        if address == ERASED_LIMIT:
            return regs.erased_limit, COUNTER_MAX
        if address == ZERO_LIMIT:
            return regs.zero_limit, COUNTER_MAX
        if address == ERR_CAUSE:
            return regs.err_cause, COUNTER_MAX
        if address == ERR_MASK:
            return regs.err_mask, COUNTER_MAX
        if address == STAT_CLEAR:
            return 0, COUNTER_MAX
        if STAT_OUTCOME <= address < STAT_OUTCOME + 28:
            return regs.outcomes[(address - STAT_OUTCOME) // 4], COUNTER_MAX
        if address == STAT_ITERATIONS:
            return regs.iterations, COUNTER_MAX
        if address in (STAT_IN_STALL, STAT_OUT_HOLD):
            return 0, 0
        if address == STAT_DROPPED:
            return regs.dropped, COUNTER_MAX
        if SCHEDULE <= address < SCHEDULE + 4 * hd.SCHEDULE_ENTRIES:
            return regs.schedule[(address - SCHEDULE) // 4], COUNTER_MAX
        if COLUMN <= address < COLUMN + 4 * hd.ENTRIES:
            return int(self.words[(address - COLUMN) // 4]), COUNTER_MAX
        return None

    @property
    def irq(self):
        return int(bool(self.regs.err_cause & ~self.regs.err_mask & 0xF))

    # input

    def beat(self, user, last, data):
        """One accepted input beat: user is TUSER (17 bits), data the 256-bit TDATA as an integer."""
        first = user & 1
        if not self.regs.enable and self.open is None:
            raise StimulusError("beat offered while the block is disabled and no packet is open")
        if self.open is not None and first:
            if not self.regs.enable:
                raise StimulusError("flagged beat after disable ends a packet at an unclear boundary")
            self._close(tlast=False)
        if self.open is None:
            if not first:
                self._count_dropped()
                return
            self.open = OpenPacket(tag=(user >> 1) & 0xFFFF, settings=self.settings(),
                                   bits=np.zeros(hd.COLUMNS * self.z, dtype=np.uint8))
            self.empty = False
        packet = self.open
        if packet.beats < hd.in_beats(self.z):
            base = packet.beats * hd.BEAT_BITS
            packet.bits[base:base + hd.BEAT_BITS] = hd.int_to_bits(data, hd.BEAT_BITS)
        else:
            self._count_dropped()
        packet.beats += 1
        if last:
            self._close(tlast=True)

    def _count_dropped(self):
        self.regs.dropped = min(self.regs.dropped + 1, COUNTER_MAX)

    def _close(self, tlast):
        packet = self.open
        self.open = None
        length_error = not tlast or packet.beats != hd.in_beats(self.z)
        if length_error:
            self.regs.err_cause |= ERR_LENGTH
        frame = hd.decode_frame(self.core, packet.bits, packet.settings, packet.tag, packet.beats, length_error)
        record = frame.record
        self.regs.outcomes[record.outcome] = min(self.regs.outcomes[record.outcome] + 1, COUNTER_MAX)
        self.regs.iterations = min(self.regs.iterations + record.iterations, COUNTER_MAX)
        self.outputs.append(OutputPacket(self.phase, record, frame.info, frame))


# stimulus files

def load_table(writes):
    """APB writes that load a column table, mark it valid and enable."""
    return [(COLUMN + 4 * e, int(w)) for e, w in enumerate(writes)] + [(CODE_VALID, 1), (CTRL, 1)]


def beat_line(user, last, data):
    return f"beat {user:05x} {int(last)} {data:064x}"


def run(z, actions, stale=hd.STALE):
    """Run a list of actions and return (block, stimulus lines, expected lines, summary lines).

    Actions are ("apb", address, data), ("beat", user, last, data), ("sync",), ("reset",) and ("check", [addresses]),
    which syncs and then reads the addresses.
    """
    block = Block(z, stale)
    stimulus = []
    for action in actions:
        kind = action[0]
        if kind == "apb":
            _, address, data = action
            err = block.write(address, data)
            stimulus.append(f"apb {address:04x} {data & 0xFFFFFFFF:08x} {err}")
        elif kind == "beat":
            _, user, last, data = action
            block.beat(user, last, data)
            stimulus.append(beat_line(user, last, data))
        elif kind == "sync":
            block.sync()
            stimulus.append("sync")
        elif kind == "reset":
            block.reset()
            stimulus.append("reset")
        elif kind == "check":
            block.sync()
            stimulus.append("sync")
            for address in action[1]:
                data, mask = block.read(address)
                stimulus.append(f"read {address:04x} {data:08x} {mask:08x}")
            stimulus.append(f"irq {block.irq}")
        else:
            raise ValueError(f"unknown action {kind}")
    expected = []
    summary = []
    for index, packet in enumerate(block.outputs):
        for user, last, data in packet.beats(z):
            expected.append(f"out {packet.phase} {last} {user:033x} {data:064x}")
        summary.append(f"{index} phase {packet.phase} {packet.record.summary()}")
    return block, stimulus, expected, summary


def parse_stimulus(lines):
    """Actions from stimulus lines; read and irq lines are dropped, sync kept."""
    actions = []
    for line in lines:
        words = line.split()
        if not words or words[0].startswith("//"):
            continue
        if words[0] == "apb":
            actions.append(("apb", int(words[1], 16), int(words[2], 16)))
        elif words[0] == "beat":
            actions.append(("beat", int(words[1], 16), int(words[2]), int(words[3], 16)))
        elif words[0] in ("sync", "reset"):
            actions.append((words[0],))
        elif words[0] not in ("read", "irq", "circ"):
            raise ValueError(f"unknown stimulus line: {line.strip()}")
    return actions


def frame_beats(bits, tag, beats=None, tlast=True, junk=0, rng=None):
    """Input beats of one packet from its N bits, as ("beat", user, last, data) actions.

    beats sets the number of beats sent, and beats past N / 256 carry random data from rng, or zeros. With tlast False
    no beat has TLAST. junk goes into the tag bits of every beat but the first, which the block must ignore.
    """
    count_full = bits.size // hd.BEAT_BITS
    beats = count_full if beats is None else beats
    actions = []
    for k in range(beats):
        if k < count_full:
            data = hd.bits_to_int(bits[k * hd.BEAT_BITS:(k + 1) * hd.BEAT_BITS])
        else:
            data = 0 if rng is None else hd.bits_to_int(rng.integers(0, 2, hd.BEAT_BITS))
        user = 1 | (tag << 1) if k == 0 else (junk << 1) & 0x1FFFE
        actions.append(("beat", user, int(tlast and k == beats - 1), data))
    return actions
