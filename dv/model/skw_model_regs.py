# ============================================================================
# skw_model_regs.py : register map, APB timing and event visibility
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from skw_model_arith import clog2, to_signed

EVENT_DELAY  = 8
WORD_MASK    = 0xFFFFFFFF
COUNTER_MAX  = 2**32 - 1
ID_MAGIC     = 0x534B

# ============================================================================
# Register map
# ============================================================================

SCALARS = {
    0x000: ("ID",           "RO"),
    0x004: ("CTRL",         "RW"),
    0x008: ("CMD",          "WO"),
    0x00C: ("WINDOW",       "RW"),
    0x010: ("INTV",         "RW"),
    0x014: ("STEP",         "RW"),
    0x018: ("REJECT",       "RW"),
    0x01C: ("CLIP_MAX",     "RW"),
    0x020: ("SUPV",         "RW"),
    0x024: ("AGREE",        "RW"),
    0x040: ("STATUS",       "RW1C"),
    0x044: ("IRQ_EN",       "RW"),
    0x048: ("STATE",        "RO"),
    0x04C: ("WINDOW_CNT",   "RO"),
    0x050: ("MISSING_CNT",  "RO"),
    0x054: ("ET_ERR_CNT",   "RO"),
    0x058: ("ROT_ERR_CNT",  "RO"),
    0x05C: ("OVERFLOW_CNT", "RO"),
    0x060: ("REJECT_CNT",   "RO"),
    0x064: ("SAT_CNT",      "RO"),
    0x068: ("ROLLBACK_CNT", "RO"),
    0x06C: ("REFUSED_CNT",  "RO"),
    0x070: ("DIAG_DERIV",   "RO"),
    0x074: ("DIAG_RESIDUE", "RO"),
    0x078: ("DIAG_CAUSE",   "RO"),
    0x07C: ("DIAG_POWER",   "RO"),
}

ARRAYS = {
    0x100: ("STAGE_SKEW", "RW", 22, True),
    0x140: ("STAGE_OFS",  "RW", 16, True),
    0x180: ("STAGE_GAIN", "RW", 16, True),
    0x200: ("ACT_SKEW",   "RO", 22, True),
    0x240: ("ACT_SKEW2",  "RO", 16, False),
    0x280: ("ACT_OFS",    "RO", 16, True),
    0x2C0: ("ACT_GAIN",   "RO", 16, True),
    0x300: ("SNAP_SKEW",  "RO", 22, True),
    0x340: ("SNAP_OFS",   "RO", 16, True),
    0x380: ("SNAP_GAIN",  "RO", 16, True),
}

# listed only in a build with the third-order term
THIRD_ORDER_ARRAYS = {
    0x3C0: ("ACT_SKEW3",  "RO", 17, True),
}

FIELD_MASKS = {
    "CTRL":     0x0000001F,
    "WINDOW":   0x0000001F,
    "INTV":     0xFFFF001F,
    "STEP":     0x0F0F0F0F,
    "REJECT":   0x003F3F3F,
    "CLIP_MAX": 0x0001FFFF,
    "SUPV":     0xF70F0F0F,
    "AGREE":    0x000000FF,
    "IRQ_EN":   0x00001FFF,
}

STATUS_BITS = ("LOCK_TIMEOUT", "MISSING", "ET_ERR", "ROT_ERR", "OVERFLOW", "WIN_DONE", "WIN_REJECT", "SATURATE",
               "LOAD_DONE", "LOAD_REFUSED", "ROLLBACK", "SNAPSHOT", "HOLD")
STATUS_MASK = (1 << len(STATUS_BITS)) - 1

COUNTERS = {
    "WINDOW_CNT":   "WIN_DONE",
    "MISSING_CNT":  "MISSING",
    "ET_ERR_CNT":   "ET_ERR",
    "ROT_ERR_CNT":  "ROT_ERR",
    "OVERFLOW_CNT": "OVERFLOW",
    "REJECT_CNT":   "WIN_REJECT",
    "SAT_CNT":      "SATURATE",
    "ROLLBACK_CNT": "ROLLBACK",
    "REFUSED_CNT":  "LOAD_REFUSED",
}


def bit_field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def reset_values(m, n):
    lm = clog2(m)
    return {
        "CTRL":     0x0000000F,
        "WINDOW":   13,
        "INTV":     13 - lm,
        "STEP":     1 | (12 << 8) | (2 << 16) | (2 << 24),
        "REJECT":   (2 * n - 14) | (8 << 8) | (63 << 16),
        "CLIP_MAX": 64,
        "SUPV":     2 | (4 << 8) | (3 << 16) | (2 << 24) | (1 << 28),
        "AGREE":    1 | (2 << 4),
        "IRQ_EN":   0,
    }


def array_map(third_order):
    return {**ARRAYS, **THIRD_ORDER_ARRAYS} if third_order else ARRAYS


def decode(address, m, third_order=False):
    if address & 3:
        return None
    if address in SCALARS:
        name, access = SCALARS[address]
        return name, None, access
    base = address & ~0x3F
    arrays = array_map(third_order)
    if base in arrays:
        name, access, _, _ = arrays[base]
        index = (address - base) >> 2
        if index >= m:
            return None
        return name, index, access
    return None


# ============================================================================
# Settings decoded from the configuration registers
# ============================================================================

@dataclass
class Settings:
    skew_enable:    int
    offset_enable:  int
    gain_enable:    int
    intervention:   int
    freeze:         int
    log2_length:    int
    log2_period:    int
    phase:          int
    skew_shift:     int
    skew_shift_max: int
    offset_shift:   int
    gain_shift:     int
    power_min:      int
    dexp_min:       int
    dexp_max:       int
    clip_max:       int
    ref_shift:      int
    snap_run:       int
    roll_run:       int
    growth_shift:   int
    gear_run:       int
    agree_shift:    int
    hold_limit:     int

    @classmethod
    def from_words(cls, words):
        ctrl, intv, step, reject, supv = (words[k] for k in ("CTRL", "INTV", "STEP", "REJECT", "SUPV"))
        return cls(
            skew_enable=bit_field(ctrl, 0, 1), offset_enable=bit_field(ctrl, 1, 1), gain_enable=bit_field(ctrl, 2, 1),
            intervention=bit_field(ctrl, 3, 1), freeze=bit_field(ctrl, 4, 1),
            log2_length=bit_field(words["WINDOW"], 0, 5),
            log2_period=bit_field(intv, 0, 5), phase=bit_field(intv, 16, 16),
            skew_shift=bit_field(step, 0, 4), skew_shift_max=bit_field(step, 8, 4),
            offset_shift=bit_field(step, 16, 4), gain_shift=bit_field(step, 24, 4),
            power_min=bit_field(reject, 0, 6), dexp_min=bit_field(reject, 8, 6), dexp_max=bit_field(reject, 16, 6),
            clip_max=bit_field(words["CLIP_MAX"], 0, 17),
            ref_shift=bit_field(supv, 0, 4), snap_run=bit_field(supv, 8, 4), roll_run=bit_field(supv, 16, 4),
            growth_shift=bit_field(supv, 24, 3), gear_run=bit_field(supv, 28, 4),
            agree_shift=bit_field(words["AGREE"], 0, 4), hold_limit=bit_field(words["AGREE"], 4, 4))

    def agreement_fields(self):
        return (self.log2_length, self.log2_period, self.phase, self.intervention) + self.step_fields()

    def step_fields(self):
        return self.skew_shift, self.skew_shift_max, self.offset_shift, self.gain_shift


def legal_write(name, word, current, m):
    lm = clog2(m)
    if name == "WINDOW":
        log2_length = bit_field(word, 0, 5)
        return 10 <= log2_length <= 16 and log2_length >= bit_field(current["INTV"], 0, 5) + lm
    if name == "INTV":
        log2_period = bit_field(word, 0, 5)
        return (2 <= log2_period <= bit_field(current["WINDOW"], 0, 5) - lm
                and bit_field(word, 16, 16) < (1 << log2_period))
    if name == "STEP":
        skew, skew_max, offset, gain = (bit_field(word, low, 4) for low in (0, 8, 16, 24))
        return 1 <= skew <= 15 and skew <= skew_max <= 15 and 1 <= offset <= 15 and 1 <= gain <= 15
    if name == "REJECT":
        return bit_field(word, 16, 6) >= bit_field(word, 8, 6)
    if name == "SUPV":
        return (bit_field(word, 8, 4) >= 1 and bit_field(word, 16, 4) >= 1 and bit_field(word, 24, 3) >= 1
                and bit_field(word, 28, 4) >= 1)
    return True


def strobe_mask(strobe):
    return sum(0xFF << (8 * i) for i in range(4) if (strobe >> i) & 1)


# ============================================================================
# APB operations
# ============================================================================

@dataclass
class Operation:
    order:   int
    clock:   int
    write:   bool
    address: int
    data:    int = 0
    strobe:  int = 0xF
    setup:   int = -1
    end:     int = -1
    slverr:  bool = False
    epoch:   int = -1
    target:  tuple = None

    @property
    def sample(self):
        # the clock whose end samples the response, one before completion
        return self.end - 1


@dataclass
class History:
    initial: int
    edges:   list = field(default_factory=list)
    values:  list = field(default_factory=list)

    def at(self, clock):
        # value seen during a clock: writes registered at edges before it
        index = np.searchsorted(self.edges, clock, side="left") - 1 if self.edges else -1
        return self.values[index] if index >= 0 else self.initial


class RegisterEpoch:
    def __init__(self, m, n):
        self.m = m
        self.histories = {name: History(value) for name, value in reset_values(m, n).items()}
        for base, (name, access, _, _) in ARRAYS.items():
            if access == "RW":
                for index in range(m):
                    self.histories[(name, index)] = History(0)
        self.load_edges = []
        self.clear_edges = []
        self.status_clears = []

    def value(self, key, clock):
        return self.histories[key].at(clock)

    def settings(self, clock):
        return Settings.from_words({name: self.value(name, clock) for name in
                                    ("CTRL", "WINDOW", "INTV", "STEP", "REJECT", "CLIP_MAX", "SUPV",
                                     "AGREE")})

    def staged(self, clock):
        return [[to_signed(self.value((name, i), clock), 32) for i in range(self.m)]
                for name in ("STAGE_SKEW", "STAGE_OFS", "STAGE_GAIN")]


def schedule_operations(operations, active, epoch_of):
    # The response is sampled at the end of an active clock and PREADY is high in the next one, which must be
    # active too; an access that meets reset is sampled again in the first clock out of reset.
    sampled = np.flatnonzero(active[:-1] & active[1:])
    previous_end = -1
    for operation in operations:
        operation.setup = max(operation.clock, previous_end + 1)
        position = np.searchsorted(sampled, operation.setup)
        if position >= len(sampled):
            operation.end = None
            break
        operation.end = int(sampled[position]) + 1
        operation.epoch = epoch_of[operation.end]
        previous_end = operation.end
    return [op for op in operations if op.end is not None]


def apply_writes(operations, epochs, m, n, third_order=False):
    files = [RegisterEpoch(m, n) for _ in epochs]
    for operation in operations:
        target = decode(operation.address, m, third_order)
        operation.target = target
        registers = files[operation.epoch]
        edge = operation.end
        if target is None:
            operation.slverr = True
            continue
        name, index, access = target
        if not operation.write:
            continue
        if access == "RO":
            operation.slverr = True
            continue
        strobe = strobe_mask(operation.strobe)

        if name == "CMD":
            word = operation.data & strobe
            if word & 1:
                registers.load_edges.append(edge)
            if word & 2:
                registers.clear_edges.append(edge)
            continue
        if name == "STATUS":
            clear = operation.data & strobe & STATUS_MASK
            if clear:
                registers.status_clears.append((edge, clear))
            continue

        key = name if index is None else (name, index)
        current = registers.histories[key].at(operation.sample)
        merged = ((current & ~strobe) | (operation.data & strobe)) & WORD_MASK
        if index is not None:
            width = ARRAYS[operation.address & ~0x3F][2]
            if to_signed(merged, 32) != to_signed(merged, width):
                operation.slverr = True
                continue
        else:
            merged &= FIELD_MASKS[name]
            present = {k: registers.histories[k].at(operation.sample) for k in ("WINDOW", "INTV")}
            if not legal_write(name, merged, present, m):
                operation.slverr = True
                continue
        history = registers.histories[key]
        history.edges.append(edge)
        history.values.append(merged)
    return files


# ============================================================================
# Event visibility
# ============================================================================

class EventSet:
    # Events registered at an edge in [low, high]; uncertain events may not happen at all
    def __init__(self):
        self.low, self.high, self.certain = [], [], []

    def add(self, low, high=None, certain=True):
        self.low.append(low)
        self.high.append(low + EVENT_DELAY - 1 if high is None else high)
        self.certain.append(certain)

    def arrays(self):
        return (np.asarray(self.low, dtype=np.int64), np.asarray(self.high, dtype=np.int64),
                np.asarray(self.certain, dtype=bool))

    def count(self, clock, clear_edge):
        low, high, certain = self.arrays()
        definite = int(np.count_nonzero(certain & (low >= clear_edge) & (high <= clock - 1)))
        possible = int(np.count_nonzero((high >= clear_edge) & (low <= clock - 1)))
        return min(definite, COUNTER_MAX), min(possible, COUNTER_MAX)

    def bit_per_clock(self, clear_edges, start, stop):
        # definite and possible state of a sticky bit over clocks [start, stop)
        definite = np.zeros(stop - start, dtype=bool)
        possible = np.zeros(stop - start, dtype=bool)
        low, high, certain = self.arrays()
        bounds = sorted(set([start - 1] + [e for e in clear_edges if start - 1 <= e < stop - 1]))
        for number, edge in enumerate(bounds):
            first = edge + 1
            last = bounds[number + 1] + 1 if number + 1 < len(bounds) else stop
            if not len(low):
                continue
            chosen = certain & (low >= edge)
            if np.any(chosen):
                begin = max(int(high[chosen].min()) + 1, first)
                definite[begin - start:last - start] = True
            chosen = high >= edge
            if np.any(chosen):
                begin = max(int(np.maximum(low[chosen], edge).min()) + 1, first)
                possible[begin - start:last - start] = True
        return definite, possible


class Timeline:
    # A level whose changes register at an edge in [low, high], in logical order
    def __init__(self, initial):
        self.initial = initial
        self.low, self.high, self.values = [], [], []

    def add(self, low, high, value):
        self.low.append(low)
        self.high.append(high)
        self.values.append(value)

    def at(self, clock):
        if not self.values:
            return self.initial, True
        low = np.asarray(self.low)
        high = np.asarray(self.high)
        done = np.flatnonzero(high <= clock - 1)
        base = int(done[-1]) if len(done) else -1
        value = self.values[base] if base >= 0 else self.initial
        later = np.flatnonzero(low[base + 1:] <= clock - 1) + base + 1
        certain = all(self.values[i] == value for i in later)
        return value, certain
