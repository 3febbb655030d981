"""Register and table state seen through APB writes, and the step-word and record layouts."""

import numpy as np

OPCODES = {"end": 0, "hard": 1, "sweep": 2, "soft": 3, "calibrate": 4, "neighbor": 5, "raid": 6}
DECODING_OPCODES = (1, 3, 4, 6)

STEP_FIELDS = {
    "op": (0, 4), "fail": (4, 5), "iter": (9, 5), "llr": (14, 3), "adaptive": (17, 1), "oset": (18, 5),
    "reads": (23, 3), "extend": (26, 1), "neighbor": (27, 1), "delta": (32, 8), "mask": (40, 4),
    "sweep_step": (44, 8),
}
STEP_USED = sum(((1 << width) - 1) << low for low, width in STEP_FIELDS.values())

CTRL, TABLE_VALID = 0x008, 0x00C
CAP, CAP_RESET = 0x040, 4
ERASED_LIMIT, ZERO_LIMIT, SYND_LIMIT, DEC_OFFSET, FLAT_LIMIT = 0x028, 0x02C, 0x030, 0x034, 0x038
REGISTER_RESET = {CTRL: 0, TABLE_VALID: 0, ERASED_LIMIT: 0x200, ZERO_LIMIT: 0x200, SYND_LIMIT: 0xFFFF,
                  DEC_OFFSET: 0x1, FLAT_LIMIT: 0}
READ_ONLY = (0x000, 0x004, 0x010, 0x03C)
OTHER_REGISTERS = (0x014, 0x018, 0x01C, 0x020, 0x024)
REGISTER_NAMES = {"CTRL": CTRL, "TABLE_VALID": TABLE_VALID, "ERASED_LIMIT": ERASED_LIMIT,
                  "ZERO_LIMIT": ZERO_LIMIT, "SYND_LIMIT": SYND_LIMIT, "DEC_OFFSET": DEC_OFFSET,
                  "FLAT_LIMIT": FLAT_LIMIT}

PROGRAMS, OFFSET_SETS, LLR, BIAS, RETRY = 0x0400, 0x0800, 0x0A00, 0x0B00, 0x1000
CODE_P1, CODE_P2, STRIPE_GROUP, STRIPE_MEMBER, DEFECT = 0x2000, 0x3000, 0x4000, 0x5000, 0x8000

# stripe map words
GROUP_VALID = 0x100
MEMBER_VALID, MEMBER_PARITY = 0x100, 0x200
GROUPS, MEMBER_SLOTS = 32, 32


def step_word(step):
    """64-bit step word from a dict of named fields; op may be a name."""
    word = 0
    for name, value in step.items():
        if name == "op" and isinstance(value, str):
            value = OPCODES[value]
        low, width = STEP_FIELDS[name]
        if name == "delta":
            value &= 0xFF
        if not 0 <= value < (1 << width):
            raise ValueError(f"step field {name} = {value}")
        word |= value << low
    return word


def step_fields(word):
    fields = {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in STEP_FIELDS.items()}
    fields["reserved"] = word & ~STEP_USED & 0xFFFFFFFFFFFFFFFF
    return fields


def step_valid(word, soft_bits=3):
    """The write check of a step word."""
    f = step_fields(word)
    if f["op"] > 6 or f["fail"] > 16 or f["reserved"]:
        return False
    if f["op"] in DECODING_OPCODES and not 1 <= f["iter"] <= 30:
        return False
    if f["op"] == 3 and (f["reads"] not in (3, 5, 7) or f["reads"] > (1 << soft_bits) - 1):
        return False
    return True


def signed8(value):
    value &= 0xFF
    return value - 256 if value >= 128 else value


def pack_offsets(offsets):
    return sum((int(o) & 0xFF) << (8 * k) for k, o in enumerate(offsets))


def unpack_offsets(word):
    return [signed8(word >> (8 * k)) for k in range(4)]


def retry_index(channel, die, plane, page_type):
    return (channel << 6) | (die << 3) | (plane << 2) | page_type


def group_word(group):
    return GROUP_VALID | group


def member_word(channel, die, parity=False):
    return channel | (die << 4) | MEMBER_VALID | (MEMBER_PARITY if parity else 0)


class Registers:
    """Engine configuration as left by a sequence of APB writes."""

    def __init__(self, z, stripe_max=31):
        self.z = z
        self.stripe_max = stripe_max
        self.registers = dict(REGISTER_RESET)
        self.program_halves = np.zeros((8, 16, 2), dtype=np.int64)
        self.offset_sets = np.zeros((32, 4), dtype=np.int64)
        self.llr = np.zeros((8, 16), dtype=np.int64)
        self.bias = np.zeros((4, 4, 16), dtype=np.int64)
        self.retry = np.zeros(1024, dtype=np.int64)
        self.code_p1 = np.zeros(576, dtype=np.int64)
        self.code_p2 = np.zeros(576, dtype=np.int64)
        self.defect = np.zeros((2, 144 * z), dtype=bool)
        self.stripe_group = np.zeros(16 * 8, dtype=np.int64)
        self.stripe_member = np.zeros(GROUPS * MEMBER_SLOTS, dtype=np.int64)
        self.caps = [CAP_RESET] * 16

    def write(self, address, data):
        """Apply one APB write; returns False where the write answers PSLVERR."""
        data &= 0xFFFFFFFF
        if address in READ_ONLY:
            return False
        if CAP <= address < CAP + 16 * 4:
            self.caps[(address - CAP) // 4] = data & 0x3F
            return True
        if address in OTHER_REGISTERS:
            return True
        if address in self.registers:
            if address == CTRL:
                data &= 1
            elif address == TABLE_VALID:
                data &= 0xFF
            elif address == DEC_OFFSET:
                data &= 0x33
            else:
                data &= 0xFFFF
            self.registers[address] = data
            return True
        if PROGRAMS <= address < PROGRAMS + 8 * 16 * 2 * 4:
            index = (address - PROGRAMS) // 4
            program, step, half = index // 32, (index // 2) % 16, index % 2
            halves = self.program_halves[program, step].copy()
            halves[half] = data
            if not step_valid(int(halves[0]) | (int(halves[1]) << 32)):
                return False
            self.program_halves[program, step] = halves
            return True
        if OFFSET_SETS <= address < OFFSET_SETS + 128 * 4:
            index = (address - OFFSET_SETS) // 4
            self.offset_sets[index // 4, index % 4] = data
            return True
        if LLR <= address < LLR + 6 * 4 * 4:
            index = (address - LLR) // 4
            for byte in range(4):
                self.llr[index // 4, (index % 4) * 4 + byte] = (data >> (8 * byte)) & 0x1F
            return True
        if BIAS <= address < BIAS + 64 * 4:
            index = (address - BIAS) // 4
            page_type, threshold, group = index // 16, (index // 4) % 4, index % 4
            for byte in range(4):
                self.bias[page_type, threshold, group * 4 + byte] = signed8(data >> (8 * byte))
            return True
        if RETRY <= address < RETRY + 1024 * 4:
            self.retry[(address - RETRY) // 4] = data
            return True
        if CODE_P1 <= address < CODE_P1 + 576 * 4 or CODE_P2 <= address < CODE_P2 + 576 * 4:
            if self.registers[CTRL] & 1:
                return False
            self.registers[TABLE_VALID] &= ~1
            if address < CODE_P2:
                self.code_p1[(address - CODE_P1) // 4] = data
            else:
                self.code_p2[(address - CODE_P2) // 4] = data
            return True
        if STRIPE_GROUP <= address < STRIPE_GROUP + 16 * 8 * 4:
            self.stripe_group[(address - STRIPE_GROUP) // 4] = data & 0x11F
            return True
        if STRIPE_MEMBER <= address < STRIPE_MEMBER + GROUPS * MEMBER_SLOTS * 4:
            index = (address - STRIPE_MEMBER) // 4
            if index % MEMBER_SLOTS > self.stripe_max:
                return False
            self.stripe_member[index] = data & 0x37F
            return True
        if DEFECT <= address < DEFECT + 0x4000:
            slot, word = (address - DEFECT) // 0x2000, ((address - DEFECT) % 0x2000) // 4
            if 32 * word < self.defect.shape[1]:
                bits = (data >> np.arange(32)) & 1
                self.defect[slot, 32 * word:32 * word + 32] = bits.astype(bool)
                return True
        return False

    def step(self, program, index):
        halves = self.program_halves[program, index]
        return int(halves[0]) | (int(halves[1]) << 32)

    def offset_set(self, number, page_type):
        return unpack_offsets(int(self.offset_sets[number, page_type]))

    def stripe_members(self, channel, die):
        """Valid member entries (channel, die, parity) of the die's group, or None when the die has no group."""
        entry = int(self.stripe_group[channel * 8 + die])
        if not entry & GROUP_VALID:
            return None
        group = entry & 0x1F
        members = []
        for slot in range(self.stripe_max + 1):
            word = int(self.stripe_member[group * MEMBER_SLOTS + slot])
            if word & MEMBER_VALID:
                members.append((word & 0xF, (word >> 4) & 7, bool(word & MEMBER_PARITY)))
        return members

    def valid(self, bit):
        return bool((self.registers[TABLE_VALID] >> bit) & 1)

    def __getitem__(self, name):
        return self.registers[REGISTER_NAMES[name]]
