# ============================================================================
# stimulus.py : sub-ADC array, ring divider and scenario builder
# ============================================================================

import copy
import importlib.util
import itertools
import json
import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

from skw_model_filters import third_order_default

FIRST_SKIP_FRAME   = 64
FIRST_SAMPLE_FRAME = 48
FIRST_OUTPUT_FRAME = 16
WINDOW_GAP         = 256
DECISION_OFFSET    = 208
SWAP_OFFSET        = 240
SETTINGS_LEAD      = 16
RATES              = 3
REQUEST_LEAD       = 4
LOCK_TIMEOUT       = 1024
STATUS_DELAY       = 8
STORE_FRACTION     = 24
STORE_WIDTH        = 22
OFFSET_FRACTION    = 6
GAIN_FRACTION      = 16
LOAD_LIMIT         = 1 << 14
DITHER_SEED        = 0xACE1
DITHER_TAPS        = 0xB400


CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"


def load_case(name):
    """Module of a top-level case, by its path below the case folder without .py."""
    path = CASES / f"{name}.py"
    if not path.exists():
        sys.exit(f"no case {name} in {CASES}")
    spec = importlib.util.spec_from_file_location(f"case_{name.replace('/', '_')}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module

def clog2(value):
    return 0 if value <= 1 else int(value - 1).bit_length()


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def group_delay(lane, m):
    return 0 if lane < m // 2 else 1


# ============================================================================
# Register map
# ============================================================================

REGISTERS = {
    "ID":           (0x000, "RO"),
    "CTRL":         (0x004, "RW"),
    "CMD":          (0x008, "WO"),
    "WINDOW":       (0x00C, "RW"),
    "INTV":         (0x010, "RW"),
    "STEP":         (0x014, "RW"),
    "REJECT":       (0x018, "RW"),
    "CLIP_MAX":     (0x01C, "RW"),
    "SUPV":         (0x020, "RW"),
    "AGREE":        (0x024, "RW"),
    "STATUS":       (0x040, "RW1C"),
    "IRQ_EN":       (0x044, "RW"),
    "STATE":        (0x048, "RO"),
    "WINDOW_CNT":   (0x04C, "RO"),
    "MISSING_CNT":  (0x050, "RO"),
    "ET_ERR_CNT":   (0x054, "RO"),
    "ROT_ERR_CNT":  (0x058, "RO"),
    "OVERFLOW_CNT": (0x05C, "RO"),
    "REJECT_CNT":   (0x060, "RO"),
    "SAT_CNT":      (0x064, "RO"),
    "ROLLBACK_CNT": (0x068, "RO"),
    "REFUSED_CNT":  (0x06C, "RO"),
    "DIAG_DERIV":   (0x070, "RO"),
    "DIAG_RESIDUE": (0x074, "RO"),
    "DIAG_CAUSE":   (0x078, "RO"),
    "DIAG_POWER":   (0x07C, "RO"),
}

ARRAYS = {
    "STAGE_SKEW": (0x100, "RW", 22, True),
    "STAGE_OFS":  (0x140, "RW", 16, True),
    "STAGE_GAIN": (0x180, "RW", 16, True),
    "ACT_SKEW":   (0x200, "RO", 22, True),
    "ACT_SKEW2":  (0x240, "RO", 16, False),
    "ACT_OFS":    (0x280, "RO", 16, True),
    "ACT_GAIN":   (0x2C0, "RO", 16, True),
    "SNAP_SKEW":  (0x300, "RO", 22, True),
    "SNAP_OFS":   (0x340, "RO", 16, True),
    "SNAP_GAIN":  (0x380, "RO", 16, True),
}

# listed only in a build with the third-order term
THIRD_ORDER_ARRAYS = {
    "ACT_SKEW3":  (0x3C0, "RO", 17, True),
}

ARRAY_SPAN = 0x40

MASKS = {
    "CTRL":     0x0000001F,
    "CMD":      0x00000003,
    "WINDOW":   0x0000001F,
    "INTV":     0xFFFF001F,
    "STEP":     0x0F0F0F0F,
    "REJECT":   0x003F3F3F,
    "CLIP_MAX": 0x0001FFFF,
    "SUPV":     0xF70F0F0F,
    "AGREE":    0x000000FF,
    "STATUS":   0x00001FFF,
    "IRQ_EN":   0x00001FFF,
}

FIELDS = {
    "SKEW_EN":        ("CTRL", 0, 1),
    "OFS_EN":         ("CTRL", 1, 1),
    "GAIN_EN":        ("CTRL", 2, 1),
    "INTV_EN":        ("CTRL", 3, 1),
    "FREEZE":         ("CTRL", 4, 1),
    "LOAD":           ("CMD", 0, 1),
    "CLEAR":          ("CMD", 1, 1),
    "LOG2_L":         ("WINDOW", 0, 5),
    "LOG2_PERIOD":    ("INTV", 0, 5),
    "PHASE":          ("INTV", 16, 16),
    "SKEW_SHIFT":     ("STEP", 0, 4),
    "SKEW_SHIFT_MAX": ("STEP", 8, 4),
    "OFS_SHIFT":      ("STEP", 16, 4),
    "GAIN_SHIFT":     ("STEP", 24, 4),
    "PWR_MIN_EXP":    ("REJECT", 0, 6),
    "DEXP_MIN":       ("REJECT", 8, 6),
    "DEXP_MAX":       ("REJECT", 16, 6),
    "CLIP_MAX":       ("CLIP_MAX", 0, 17),
    "REF_SHIFT":      ("SUPV", 0, 4),
    "SNAP_RUN":       ("SUPV", 8, 4),
    "ROLL_RUN":       ("SUPV", 16, 4),
    "GROWTH_SHIFT":   ("SUPV", 24, 3),
    "GEAR_RUN":       ("SUPV", 28, 4),
    "AGREE_SHIFT":    ("AGREE", 0, 4),
    "HOLD_LIMIT":     ("AGREE", 4, 4),
}

STATUS_BITS = {
    "LOCK_TIMEOUT": 0, "MISSING": 1, "ET_ERR": 2, "ROT_ERR": 3, "OVERFLOW": 4, "WIN_DONE": 5,
    "WIN_REJECT": 6, "SATURATE": 7, "LOAD_DONE": 8, "LOAD_REFUSED": 9, "ROLLBACK": 10, "SNAPSHOT": 11,
    "HOLD": 12,
}

def field_value(word, name):
    _, lsb, width = FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)


def reset_values(m, n):
    lm = clog2(m)
    fields = {
        "SKEW_EN": 1, "OFS_EN": 1, "GAIN_EN": 1, "INTV_EN": 1, "FREEZE": 0,
        "LOG2_L": 13, "LOG2_PERIOD": 13 - lm, "PHASE": 0,
        "SKEW_SHIFT": 1, "SKEW_SHIFT_MAX": 12, "OFS_SHIFT": 2, "GAIN_SHIFT": 2,
        "PWR_MIN_EXP": 2 * n - 14, "DEXP_MIN": 8, "DEXP_MAX": 63, "CLIP_MAX": 64,
        "REF_SHIFT": 2, "SNAP_RUN": 4, "ROLL_RUN": 3, "GROWTH_SHIFT": 2, "GEAR_RUN": 1, "AGREE_SHIFT": 1,
        "HOLD_LIMIT": 2,
    }
    words = {name: 0 for name in MASKS}
    for name, value in fields.items():
        register, lsb, _ = FIELDS[name]
        words[register] |= value << lsb
    return words


# ============================================================================
# Register file model
# ============================================================================

class RegisterFile:
    """Access rules of the register map: legality, merged strobes, stored configuration."""

    def __init__(self, m, n):
        self.m, self.n, self.lm = m, n, clog2(m)
        self.arrays = {**ARRAYS, **THIRD_ORDER_ARRAYS} if third_order_default(n) else ARRAYS
        self.reset()

    def reset(self):
        self.words = reset_values(self.m, self.n)
        self.words["CMD"] = 0
        self.words["STATUS"] = 0
        self.stage = {name: [0] * self.m for name in ("STAGE_SKEW", "STAGE_OFS", "STAGE_GAIN")}

    def snapshot(self):
        return {"words": dict(self.words), "stage": copy.deepcopy(self.stage)}

    def field(self, name):
        register = FIELDS[name][0]
        return field_value(self.words[register], name)

    def decode(self, address):
        if address & 3 or not 0 <= address < 0x1000:
            return None
        for name, (offset, access) in REGISTERS.items():
            if offset == address:
                return name, None, access
        for name, (base, access, _, _) in self.arrays.items():
            if base <= address < base + ARRAY_SPAN:
                index = (address - base) >> 2
                return (name, index, access) if index < self.m else None
        return None

    def legal(self, name, word):
        def get(field):
            return field_value(word, field)

        if name == "WINDOW":
            log2_l = get("LOG2_L")
            return 10 <= log2_l <= 16 and log2_l >= self.field("LOG2_PERIOD") + self.lm
        if name == "INTV":
            log2_period = get("LOG2_PERIOD")
            return 2 <= log2_period <= self.field("LOG2_L") - self.lm and get("PHASE") <= (1 << log2_period) - 1
        if name == "STEP":
            shift = get("SKEW_SHIFT")
            return (1 <= shift <= 15 and shift <= get("SKEW_SHIFT_MAX") <= 15 and get("OFS_SHIFT") >= 1
                    and get("GAIN_SHIFT") >= 1)
        if name == "REJECT":
            return get("DEXP_MAX") >= get("DEXP_MIN")
        if name == "SUPV":
            return get("SNAP_RUN") >= 1 and get("ROLL_RUN") >= 1 and get("GROWTH_SHIFT") >= 1 and get("GEAR_RUN") >= 1
        return True

    def write(self, address, data, strobe):
        """Returns (slverr, effects); effects names LOAD and CLEAR when requested."""
        decoded = self.decode(address)
        if decoded is None:
            return True, set()
        name, index, access = decoded
        if access == "RO":
            return True, set()
        byte_mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        data &= 0xFFFFFFFF

        if index is not None:
            width = ARRAYS[name][2]
            merged = (self.stage[name][index] & 0xFFFFFFFF & ~byte_mask) | (data & byte_mask)
            if sign_extend(merged, 32) != sign_extend(merged, width):
                return True, set()
            self.stage[name][index] = sign_extend(merged, width)
            return False, set()

        if name == "CMD":
            value = data & byte_mask & MASKS["CMD"]
            effects = {flag for flag, bit in (("LOAD", 0), ("CLEAR", 1)) if value >> bit & 1}
            return False, effects
        if name == "STATUS":
            return False, set()

        merged = (self.words[name] & ~byte_mask) | (data & byte_mask)
        if not self.legal(name, merged):
            return True, set()
        self.words[name] = merged & MASKS[name]
        return False, set()

    def read(self, address):
        """Returns (slverr, data); data is None where only the block knows the value."""
        decoded = self.decode(address)
        if decoded is None:
            return True, None
        name, index, access = decoded
        if name == "ID":
            return False, (0x534B << 16) | (self.m << 8) | self.n
        if name == "CMD":
            return False, 0
        if index is not None:
            if name.startswith("STAGE"):
                return False, self.stage[name][index] & 0xFFFFFFFF
            return False, None
        if name in ("STATUS",) or access == "RO":
            return False, None
        return False, self.words[name]


def address_of(name, index=None):
    if name in REGISTERS:
        return REGISTERS[name][0]
    return {**ARRAYS, **THIRD_ORDER_ARRAYS}[name][0] + 4 * (index or 0)


# ============================================================================
# Signals
# ============================================================================

class Signal:
    """Input in full-scale units, evaluated at aggregate index plus a skew offset in Ts."""

    def evaluate(self, index, offset, tag):
        raise NotImplementedError

    def describe(self):
        raise NotImplementedError

    def __add__(self, other):
        return Sum([self, other])


def cycles_of(freq, index):
    """Fractional cycles of freq * index, exact for a rational frequency."""
    if isinstance(freq, Fraction):
        return (freq.numerator * index % freq.denominator) / freq.denominator
    return np.mod(float(freq) * index, 1.0)


class Silence(Signal):
    def evaluate(self, index, offset, tag):
        return np.zeros(np.shape(index))

    def describe(self):
        return {"kind": "silence"}


class Tone(Signal):
    def __init__(self, freq, amplitude=0.891, phase=0.0):
        self.freq, self.amplitude, self.phase = freq, amplitude, phase

    def evaluate(self, index, offset, tag):
        turns = cycles_of(self.freq, index) + float(self.freq) * offset
        return self.amplitude * np.cos(2 * np.pi * turns + self.phase)

    def describe(self):
        return {"kind": "tone", "freq": float(self.freq), "freq_ratio": str(self.freq), "amplitude": self.amplitude,
                "phase": self.phase}


class AmCarriers(Signal):
    """AM channels of the skew paper, Section IV: carriers in units of pi/512 rad per sample."""

    def __init__(self, carriers=(373, 307, 139), amplitude=0.2, depth=0.5, seed=5):
        rng = np.random.default_rng(seed)
        self.carriers = [Fraction(c, 1024) for c in carriers]
        self.amplitude, self.depth = amplitude, depth
        self.messages = [(Fraction(int(rng.integers(3, 40)), 8192), float(rng.uniform(0, 2 * np.pi)))
                         for _ in carriers]

    def evaluate(self, index, offset, tag):
        total = np.zeros(np.shape(index))
        for carrier, (message, phase) in zip(self.carriers, self.messages):
            envelope = 1 + self.depth * np.cos(2 * np.pi * (cycles_of(message, index) + float(message) * offset) + phase)
            total += envelope * np.cos(2 * np.pi * (cycles_of(carrier, index) + float(carrier) * offset))
        return self.amplitude * total

    def describe(self):
        return {"kind": "am_carriers", "carriers_pi_over_512": [int(c * 1024) for c in self.carriers],
                "amplitude": self.amplitude, "depth": self.depth,
                "messages": [float(message) for message, _ in self.messages]}


def clipping_tone(freq, overdrive=2.0, phase=0.0):
    """A sine driven past full scale, so the array clips it at the code limits."""
    return Tone(freq, amplitude=overdrive, phase=phase)


class LowpassNoise(Signal):
    """Periodic Gaussian noise of flat spectrum up to band times Nyquist.

    The process is a sum of P/2 * band sinusoids with Gaussian cosine and sine weights, so every sample is exactly
    Gaussian. Each skew offset gets its own inverse FFT with the matching phase ramp, which evaluates the process
    exactly at the skewed instants. The period P must exceed the span of indices that is played.
    """

    def __init__(self, rms=0.25, band=0.88, seed=3, period=1 << 19):
        self.rms, self.band, self.seed, self.period = rms, band, seed, period
        rng = np.random.default_rng(seed)
        self.top = int(np.floor(band * period / 2))
        weight = rms / np.sqrt(self.top)
        self.cosine = rng.normal(0, weight, self.top)
        self.sine = rng.normal(0, weight, self.top)
        self.cache = {}

    def sequence(self, offset):
        key = float(offset)
        if key not in self.cache:
            bins = np.arange(1, self.top + 1)
            spectrum = np.zeros(self.period // 2 + 1, complex)
            spectrum[1:self.top + 1] = (self.period / 2) * (self.cosine - 1j * self.sine) * np.exp(
                2j * np.pi * bins * key / self.period)
            self.cache[key] = np.fft.irfft(spectrum, self.period)
        return self.cache[key]

    def evaluate(self, index, offset, tag):
        index = np.asarray(index)
        offset = np.broadcast_to(offset, index.shape)
        result = np.empty(index.shape)
        for value in np.unique(offset):
            chosen = offset == value
            result[chosen] = self.sequence(value)[index[chosen] % self.period]
        return result

    def describe(self):
        return {"kind": "lowpass_noise", "rms": self.rms, "band": self.band, "seed": self.seed, "period": self.period,
                "method": "frequency-domain synthesis, one inverse FFT per skew offset"}


class Sum(Signal):
    def __init__(self, parts):
        self.parts = list(parts)

    def evaluate(self, index, offset, tag):
        return sum(part.evaluate(index, offset, tag) for part in self.parts)

    def describe(self):
        return {"kind": "sum", "parts": [part.describe() for part in self.parts]}


class Sequence(Signal):
    """Concatenation in time: each part plays from its start clock (nominal frame clock) on."""

    def __init__(self, m, parts):
        self.m = m
        self.parts = sorted(parts, key=lambda item: item[0])

    def evaluate(self, index, offset, tag):
        index = np.asarray(index)
        offset = np.broadcast_to(offset, index.shape)
        tag = np.broadcast_to(tag, index.shape)
        clock = index // self.m
        result = np.zeros(index.shape)
        starts = [start for start, _ in self.parts] + [np.iinfo(np.int64).max]
        for (start, part), stop in zip(self.parts, starts[1:]):
            chosen = (clock >= start) & (clock < stop)
            if chosen.any():
                result[chosen] = part.evaluate(index[chosen], offset[chosen], tag[chosen])
        return result

    def describe(self):
        return {"kind": "sequence", "parts": [{"from_clock": start, **part.describe()} for start, part in self.parts]}


class WindowSource(Signal):
    """A source made anew for every window, realization w playing from clock starts[w] on. Only the two latest
    realizations are kept, because a noise realization holds one inverse FFT per skew offset."""

    def __init__(self, m, starts, source):
        self.m, self.starts, self.source = m, np.asarray(starts, np.int64), source
        self.parts = {}

    def part(self, number):
        if number not in self.parts:
            if len(self.parts) >= 2:
                del self.parts[min(self.parts)]
            self.parts[number] = self.source(number)
        return self.parts[number]

    def evaluate(self, index, offset, tag):
        index = np.asarray(index)
        offset = np.broadcast_to(offset, index.shape)
        number = np.searchsorted(self.starts, index // self.m, side="right") - 1
        result = np.zeros(index.shape)
        for value in np.unique(number[number >= 0]):
            chosen = number == value
            result[chosen] = self.part(int(value)).evaluate(index[chosen], offset[chosen], None)
        return result

class SkewDrift(Signal):
    """Extra sampling-time offset per sub-ADC from a clock on, held for each step of the given length.

    Step j after the start adds pattern * size * growth^j (Ts), so growth 1 is a step change of the skews and a
    larger growth a run-away that the loop cannot follow. With stop, the growth ends at step stop, and every later
    step adds slope times the offset reached there, a linear drift.
    """

    def __init__(self, signal, m, start_clock, pattern, size, growth=1.0, step_clocks=None, stop=None, slope=0.0):
        self.signal, self.m, self.start = signal, m, start_clock
        self.pattern = np.asarray(pattern, float)
        self.size, self.growth = size, growth
        self.step = step_clocks or (1 << 40)
        self.stop, self.slope = stop, slope

    def amount(self, steps):
        """Offset (Ts) of the pattern's unit entries at the given step."""
        steps = np.asarray(steps)
        if self.stop is None:
            return self.size * self.growth ** steps
        reached = self.size * self.growth ** np.minimum(steps, self.stop)
        return reached * (1 + self.slope * np.maximum(steps - self.stop, 0))

    def extra(self, index, tag):
        clock = np.asarray(index) // self.m
        steps = np.maximum(clock - self.start, 0) // self.step
        if self.stop is None:
            return np.where(clock >= self.start, self.pattern[tag] * self.size * self.growth ** steps, 0.0)
        return np.where(clock >= self.start, self.pattern[tag] * self.amount(steps), 0.0)

    def evaluate(self, index, offset, tag):
        return self.signal.evaluate(index, offset + self.extra(index, tag), tag)

    def describe(self):
        described = {"kind": "skew_drift", "signal": self.signal.describe(), "from_clock": self.start,
                     "pattern": self.pattern.tolist(), "size_ts": self.size, "growth": self.growth,
                     "step_clocks": self.step}
        if self.stop is not None:
            described.update(stop_step=self.stop, slope=self.slope)
        return described


class StuckSubAdc(Signal):
    """One sub-ADC's input held at a level (full-scale units) over a span of clocks, the others unchanged."""

    def __init__(self, signal, m, sub_adc, level, first_clock, stop_clock):
        self.signal, self.m, self.sub_adc, self.level = signal, m, sub_adc, level
        self.first, self.stop = first_clock, stop_clock

    def evaluate(self, index, offset, tag):
        clock = np.asarray(index) // self.m
        held = (np.asarray(tag) == self.sub_adc) & (clock >= self.first) & (clock < self.stop)
        return np.where(held, self.level, self.signal.evaluate(index, offset, tag))

    def describe(self):
        return {"kind": "stuck_sub_adc", "signal": self.signal.describe(), "sub_adc": self.sub_adc,
                "level": self.level, "from_clock": self.first, "to_clock": self.stop}


def coherent_frequency(target, fft_size):
    """Odd FFT bin nearest target (in fs), so the tone is coherent and covers every code phase."""
    bin_index = int(round(target * fft_size))
    if bin_index % 2 == 0:
        bin_index += 1 if target * fft_size >= bin_index else -1
    return Fraction(bin_index, fft_size)


def skip_aligned_frequency(target, spacing=256):
    """Odd multiple of fs/(2*spacing) nearest target (in fs), spacing being the shortest skip period in samples.

    Each skip breaks one pair, and the pair's product carries the tone's term at twice its frequency. Skips a
    multiple of spacing apart then break their pairs at one phase of that term, so every correlator loses the same
    products and the broken pairs leave no bias in the skew estimate, whatever the skip dither.
    """
    units = int(round(target * 2 * spacing))
    if units % 2 == 0:
        units += 1 if target * 2 * spacing >= units else -1
    return Fraction(units, 2 * spacing)


# ============================================================================
# Sub-ADC array
# ============================================================================

ANALOG_FRACTION = 8
ANALOG_WIDTH    = 24


def quantize(values, n):
    """N-bit code of a fixed-point input: round half up, then clip to the code range."""
    code = (np.asarray(values, np.int64) + (1 << (ANALOG_FRACTION - 1))) >> ANALOG_FRACTION
    return np.clip(code, -(1 << (n - 1)), (1 << (n - 1)) - 1)


def terminate_early(code, unresolved):
    """An early-terminated conversion leaves its unresolved low bits at zero."""
    return (np.asarray(code, np.int64) >> unresolved) << unresolved


def noise_rms_for(n, enob):
    full_scale = 2.0 ** (n - 1)
    total = full_scale**2 / 2 / 10 ** ((6.02 * enob + 1.76) / 10)
    return float(np.sqrt(max(total - 1 / 12, 0.0)))


class SubAdcArray:
    """M sub-ADCs with skew, offset, gain, input noise and N-bit quantization."""

    def __init__(self, m, n, seed=1, skew_sigma=0.01, offset_sigma=2.0, gain_sigma=0.002, enob=None,
                 skew=None, offset=None, gain=None):
        self.m, self.n = m, n
        self.u = math.ceil(n / m)
        rng = np.random.default_rng([seed, m, n, 11])
        self.skew = np.asarray(skew if skew is not None else rng.normal(0, skew_sigma, m), float)
        self.offset = np.asarray(offset if offset is not None else rng.normal(0, offset_sigma, m), float)
        self.gain = np.asarray(gain if gain is not None else 1 + rng.normal(0, gain_sigma, m), float)
        self.enob = float(min(11.0, n - 1.0) if enob is None else enob)
        self.noise_rms = noise_rms_for(n, self.enob) if np.isfinite(self.enob) else 0.0
        self.full_scale = 2.0 ** (n - 1)

    def analog(self, signal, frames, rotation, rng):
        """Fixed-point inputs of frames x positions; position p of frame t is taken by sub-ADC (p + rot) mod M."""
        m = self.m
        positions = np.arange(m)
        tags = (positions[None, :] + np.asarray(rotation)[:, None]) % m
        index = np.asarray(frames, np.int64)[:, None] * m + positions[None, :]
        value = signal.evaluate(index, self.skew[tags], tags) * self.full_scale
        if self.noise_rms > 0:
            value = value + rng.normal(0, self.noise_rms, value.shape)
        scaled = np.floor((self.gain[tags] * value + self.offset[tags]) * 2**ANALOG_FRACTION + 0.5)
        limit = 2.0 ** (ANALOG_WIDTH - 1)
        return np.clip(scaled, -limit, limit - 1).astype(np.int64), tags

    def convert(self, signal, frames, rotation, skip_next, rng):
        """Codes of frames x positions with the early-terminated samples of each frame before a skip."""
        values, tags = self.analog(signal, frames, rotation, rng)
        early = np.asarray(skip_next, bool)[:, None] & (np.arange(self.m)[None, :] != 0)
        code = quantize(values, self.n)
        code = np.where(early, terminate_early(code, self.u), code)
        return code, early, tags

    def describe(self):
        return {"skew_ts": self.skew.tolist(), "offset_lsb": self.offset.tolist(), "gain": self.gain.tolist(),
                "enob": self.enob, "noise_rms_lsb": self.noise_rms, "early_bits": self.u}

    def staged_values(self):
        """Staging words that correct this array: skew in store units, offset and 1/gain - 1."""
        skew = np.round(self.skew * 2**STORE_FRACTION).astype(int)
        offset = np.round(self.offset * 2**OFFSET_FRACTION).astype(int)
        gain = np.round((1 / self.gain - 1) * 2**GAIN_FRACTION).astype(int)
        return skew.tolist(), offset.tolist(), gain.tolist()


def project_skews(staged, m):
    """Zero-mean projection of a host load; returns (values, in_range)."""
    total = sum(staged)
    quotient = total >> clog2(m)
    remainder = total - quotient * m
    values = [value - quotient - (1 if index < remainder else 0) for index, value in enumerate(staged)]
    limit = 1 << (STORE_WIDTH - 1)
    return values, all(-limit <= value < limit for value in values)


def load_accepted(skew, offset, gain, m):
    """Whether a host load is carried out: projected skews in the store, sums of the offsets and of the gains in the
    inner half of the range of M entries."""
    inner = all(-m * LOAD_LIMIT <= sum(values) < m * LOAD_LIMIT for values in (offset, gain))
    return project_skews(skew, m)[1] and inner


# ============================================================================
# Array and divider at the lanes
# ============================================================================

CHECKSUM_BASIS = 2166136261
CHECKSUM_PRIME = 16777619


def divider_schedule(m, rst_n, requests, spontaneous=(), held=()):
    """Skip frames, early-termination marks and rotation of the divider in every clock.

    A request in clock c makes the frame of clock c + 4 a skip frame unless rst_n is low in between. A clock in
    spontaneous is a skip frame without a request. A reset returns the rotation to 0 and drops pending requests,
    except that a reset starting in a clock of held keeps the rotation.
    """
    rst_n = np.asarray(rst_n, bool)
    clocks = len(rst_n)
    index = np.arange(clocks)
    high_run = index - np.maximum.accumulate(np.where(rst_n, -1, index))
    request = np.zeros(clocks + REQUEST_LEAD + 1, bool)
    request[[clock for clock in requests if 0 <= clock < clocks]] = True
    extra = np.zeros(clocks + 1, bool)
    extra[[clock for clock in spontaneous if 0 <= clock <= clocks]] = True

    lead = np.r_[np.zeros(REQUEST_LEAD, bool), request[:clocks - REQUEST_LEAD]]
    lead_next = np.r_[np.zeros(REQUEST_LEAD - 1, bool), request[:clocks - REQUEST_LEAD + 1]]
    skip = rst_n & ((lead & (high_run > REQUEST_LEAD)) | extra[:clocks])
    terminated = (lead_next & (high_run >= REQUEST_LEAD)) | extra[1:]

    count = np.cumsum(skip)
    starts = np.flatnonzero(~rst_n & np.r_[True, rst_n[:-1]])
    rotation = np.zeros(clocks, np.int64)
    for first, stop in zip(np.r_[0, starts], np.r_[starts, clocks]):
        base = rotation[first - 1] if first > 0 and first in held else 0
        rotation[first:stop] = (base + count[first:stop] - count[first] + skip[first]) % m
    return skip, terminated, rotation


def present_lanes(m, n, rst_n, rotation, values, requests, lane_faults=(), divider_faults=()):
    """Lane words, valid bits and flags of every clock as the array model presents them.

    rotation holds the rotation that the input of each clock was written for, or -1 where the array samples
    nothing, and values the fixed-point input of each position. The divider follows the skip requests, which
    are those of the block when it keeps to the schedule.
    """
    rst_n = np.asarray(rst_n, bool)
    rotation = np.asarray(rotation, np.int64)
    clocks = len(rst_n)
    spontaneous = [clock for clock, kind in divider_faults if kind == "s"]
    held = {clock for clock, kind in divider_faults if kind == "h"}
    _, terminated, divider = divider_schedule(m, rst_n, requests, spontaneous, held)
    sampled = rst_n & (rotation >= 0)
    wrong = np.flatnonzero(sampled & (divider != rotation))
    if len(wrong):
        clock = int(wrong[0])
        raise ValueError(f"clock {clock}: divider at rotation {divider[clock]}, input written for "
                         f"rotation {rotation[clock]}")

    # quantize, terminate early, place each position on its sub-ADC's lane
    positions = np.arange(m)
    marked = terminated[:, None] & (positions[None, :] != 0)
    code = quantize(values, n)
    code = np.where(marked, terminate_early(code, math.ceil(n / m)), code)
    position_of = (positions[None, :] - divider[:, None]) % m
    frame_word = np.take_along_axis(code, position_of, axis=1)
    frame_early = np.take_along_axis(marked, position_of, axis=1)

    # group 0 in the frame's clock, group 1 one clock later unless reset intervenes
    late_group = positions >= m // 2
    valid = np.zeros((clocks + 1, m), bool)
    early = np.zeros((clocks + 1, m), bool)
    word = np.zeros((clocks + 1, m), np.int64)
    valid[:clocks, ~late_group] = sampled[:, None]
    word[:clocks, ~late_group] = frame_word[:, ~late_group]
    early[:clocks, ~late_group] = frame_early[:, ~late_group]
    valid[1:clocks, late_group] = (sampled[:-1] & rst_n[1:])[:, None]
    word[1:clocks, late_group] = frame_word[:-1, late_group]
    early[1:clocks, late_group] = frame_early[:-1, late_group]

    # faults in clock order, a fault of an earlier clock first
    for fault in sorted(lane_faults, key=lambda item: item["clock"]):
        kind, lane, clock = fault["kind"], fault["lane"], fault["clock"]
        if kind == "silent":
            valid[clock:fault["until"], lane] = False
        elif kind == "missing":
            valid[clock, lane] = False
        elif kind == "late":
            if not valid[clock, lane]:
                raise ValueError(f"late word on lane {lane} in clock {clock} has no word to delay")
            word[clock + 1, lane], early[clock + 1, lane] = word[clock, lane], early[clock, lane]
            valid[clock + 1, lane], valid[clock, lane] = True, False
        elif kind == "flag":
            early[clock, lane] = not early[clock, lane]
        elif kind == "spurious":
            if valid[clock, lane]:
                raise ValueError(f"spurious word on lane {lane} in clock {clock} meets a real word")
            valid[clock, lane], word[clock, lane], early[clock, lane] = True, sign_extend(fault["word"], n), False
        else:
            raise ValueError(f"unknown lane fault {kind!r}")

    # no word while in reset, and an idle lane drives zero
    valid, early, word = valid[:clocks] & rst_n[:, None], early[:clocks], word[:clocks]
    early &= valid
    word = np.where(valid, word, 0)
    return valid, early, word


def lane_checksum(valid, early, word, n):
    """FNV-1a over the lanes of each clock, one 16-bit value a lane: valid, flag and the N-bit word."""
    lane_value = ((np.asarray(valid, np.uint64) << np.uint64(15)) | (np.asarray(early, np.uint64) << np.uint64(14))
                  | (np.asarray(word, np.int64) & ((1 << n) - 1)).astype(np.uint64))
    digest = np.full(len(lane_value), CHECKSUM_BASIS, np.uint64)
    for lane in range(lane_value.shape[1]):
        digest = ((digest ^ lane_value[:, lane]) * np.uint64(CHECKSUM_PRIME)) & np.uint64(0xFFFFFFFF)
    return digest


def loop_clocks(windows, log2_l=10, lock=6, tail=480):
    """Clocks that hold the given number of whole windows, the reads after the last swap and a margin."""
    return lock + FIRST_SKIP_FRAME + windows * ((1 << log2_l) + WINDOW_GAP) - (WINDOW_GAP - SWAP_OFFSET) + tail


# ============================================================================
# Scenario builder
# ============================================================================

class Scenario:
    """One top-level case, built clock by clock in the scenario format."""

    def __init__(self, m, n, seed=1, clocks=3000, array=None, reset_length=4):
        self.m, self.n, self.seed = m, n, seed
        self.lm, self.u = clog2(m), math.ceil(n / m)
        self.array = array or SubAdcArray(m, n, seed)
        self.clocks = clocks
        self.resets = [(0, reset_length)]
        self.array_delays = {}
        self.divider_holds = set()
        self.spontaneous = []
        self.faults = []
        self.tready_patterns = []
        self.signal = Silence()
        self.ops = []
        self.registers = RegisterFile(m, n)
        self.history = []
        self.applied_resets = 0
        self.measures = []
        self.expect = {}
        self.built = None
        self.locks = None

    # ------------------------------------------------------------------------
    # Resets and epochs
    # ------------------------------------------------------------------------

    def reset(self, clock, length=4):
        if self.ops and self.ops[-1]["end"] >= clock:
            raise ValueError("declare resets before the APB operations that follow them")
        self.resets.append((clock, length))
        self.resets.sort()
        self.invalidate()
        return len(self.resets) - 1

    def start_array(self, epoch, delay):
        self.array_delays[epoch] = delay
        self.invalidate()

    def rst_n(self, clock):
        return not any(start <= clock < start + length for start, length in self.resets) and clock >= 0

    def ready(self, clock):
        return self.rst_n(clock) and self.rst_n(clock - 1) and self.rst_n(clock - 2)

    def epoch_bounds(self, epoch):
        start, length = self.resets[epoch]
        release = start + length
        end = self.resets[epoch + 1][0] if epoch + 1 < len(self.resets) else self.clocks
        return release, end

    def epoch_count(self):
        return len(self.resets)

    def invalidate(self):
        self.built = None
        self.locks = None

    # ------------------------------------------------------------------------
    # Lock
    # ------------------------------------------------------------------------

    def array_start(self, epoch):
        release, _ = self.epoch_bounds(epoch)
        return release + self.array_delays.get(epoch, 0)

    def lane_base_valid(self, epoch, lane):
        release, end = self.epoch_bounds(epoch)
        first = self.array_start(epoch) + group_delay(lane, self.m)
        return first, end

    def lock_clock(self, epoch=0):
        if self.locks is None:
            self.locks = {}
        if epoch not in self.locks:
            release, end = self.epoch_bounds(epoch)
            first, last = self.lane_base_valid(epoch, 0)
            valid = np.zeros(self.clocks + 2, bool)
            valid[first:last] = True
            for fault in self.faults:
                if fault["lane"] == 0 and "clock" in fault:
                    self.apply_valid_fault(valid, fault)
            candidates = np.flatnonzero(valid[release + 2:end]) + release + 2
            self.locks[epoch] = int(candidates[0]) if len(candidates) else None
        return self.locks[epoch]

    @staticmethod
    def apply_valid_fault(valid, fault):
        clock = fault["clock"]
        if fault["kind"] == "silent":
            valid[clock:fault["until"]] = False
        elif fault["kind"] in ("missing", "late"):
            valid[clock] = False
        elif fault["kind"] == "spurious":
            valid[clock] = True

    def frame_clock(self, frame, epoch=0):
        lock = self.lock_clock(epoch)
        if lock is None:
            raise ValueError(f"epoch {epoch} never locks")
        return lock + frame

    # ------------------------------------------------------------------------
    # APB script
    # ------------------------------------------------------------------------

    def apb_timing(self, requested):
        free = self.ops[-1]["end"] + 1 if self.ops else 0
        setup = max(requested if requested is not None else free, free)
        end = setup + 1
        while not (self.ready(end - 1) and self.ready(end)):
            end += 1
        return setup, end

    def catch_up_resets(self, clock):
        while self.applied_resets < len(self.resets) and self.resets[self.applied_resets][0] < clock:
            start = self.resets[self.applied_resets][0]
            self.registers.reset()
            self.history.append((start, "reset", self.registers.snapshot()))
            self.applied_resets += 1

    def access(self, kind, address, data=0, strobe=0xF, clock=None, label=None):
        setup, end = self.apb_timing(clock)
        self.catch_up_resets(end)
        op = {"kind": kind, "address": address, "setup": setup, "end": end, "label": label}
        if kind == "w":
            slverr, effects = self.registers.write(address, data, strobe)
            op.update(data=data & 0xFFFFFFFF, strobe=strobe, slverr=slverr, effects=sorted(effects))
            self.history.append((end, "write", self.registers.snapshot()))
        else:
            slverr, value = self.registers.read(address)
            op.update(slverr=slverr, rdata=value)
        self.ops.append(op)
        self.invalidate()
        return op

    def write(self, name, value=None, index=None, clock=None, strobe=0xF, **fields):
        """Writes a raw value, or named fields over what the register holds."""
        if value is None:
            value = self.registers.words[name] if name in MASKS and name not in ("CMD", "STATUS") else 0
            for field, field_value_ in fields.items():
                owner, lsb, width = FIELDS[field]
                if owner != name:
                    raise ValueError(f"{field} is not a field of {name}")
                value = (value & ~(((1 << width) - 1) << lsb)) | ((field_value_ & ((1 << width) - 1)) << lsb)
        return self.access("w", address_of(name, index), value, strobe, clock, label=self.label(name, index))

    def clear_status(self, *names, clock=None):
        value = sum(1 << STATUS_BITS[name] for name in names)
        return self.access("w", address_of("STATUS"), value, 0xF, clock, label="STATUS")

    def read(self, name, index=None, clock=None):
        return self.access("r", address_of(name, index), clock=clock, label=self.label(name, index))

    def write_address(self, address, data, strobe=0xF, clock=None, label=None):
        return self.access("w", address, data, strobe, clock, label)

    def read_address(self, address, clock=None, label=None):
        return self.access("r", address, clock=clock, label=label)

    @staticmethod
    def label(name, index):
        return name if index is None else f"{name}[{index}]"

    def next_free_clock(self):
        return self.ops[-1]["end"] + 1 if self.ops else 0

    # ------------------------------------------------------------------------
    # Settings helpers
    # ------------------------------------------------------------------------

    def shorten_windows(self, log2_l=10, log2_period=None, phase=0, clock=None):
        """Writes LOG2_PERIOD ahead of LOG2_L, so the pair stays legal while the window shrinks."""
        if log2_period is None:
            log2_period = log2_l - self.lm
        first = self.write("INTV", clock=clock, LOG2_PERIOD=log2_period, PHASE=phase)
        return first, self.write("WINDOW", LOG2_L=log2_l)

    def disable_loops(self, intervention, clock=None):
        return self.write("CTRL", clock=clock, SKEW_EN=0, OFS_EN=0, GAIN_EN=0, INTV_EN=int(intervention), FREEZE=0)

    def enable_loops(self, intervention, clock=None, skew=1, offset=1, gain=1):
        return self.write("CTRL", clock=clock, SKEW_EN=skew, OFS_EN=offset, GAIN_EN=gain, INTV_EN=int(intervention),
                          FREEZE=0)

    def configure(self, epoch=0, log2_l=10, log2_period=None, phase=0, intervention=False, clock=None, loops=False):
        """Shortens the windows and sets the loop enables before frame 48 of the epoch."""
        if clock is None:
            clock = self.resets[epoch][0] + 1 if epoch else 0
        written = [*self.shorten_windows(log2_l, log2_period, phase, clock)]
        written.append(self.enable_loops(intervention) if loops else self.disable_loops(intervention))
        refused = [op["label"] for op in written if op["slverr"]]
        if refused:
            raise ValueError(f"configure: {', '.join(refused)} refused with PSLVERR")
        last = written[-1]
        deadline = self.frame_clock(FIRST_SAMPLE_FRAME, epoch)
        if last["end"] >= deadline:
            raise ValueError(f"settings end in clock {last['end']}, frame 48 is clock {deadline}")
        return last

    def read_coefficients(self, clock=None, names=("ACT_SKEW", "ACT_OFS", "ACT_GAIN")):
        """Reads every entry of each named array in turn, the first read from clock on."""
        first = None
        for name in names:
            for index in range(self.m):
                op = self.read(name, index=index, clock=clock if first is None else None)
                first = first or op
        return first

    def read_window(self, window, epoch=0, names=("ACT_SKEW", "ACT_OFS", "ACT_GAIN"),
                    status=("DIAG_CAUSE", "DIAG_DERIV", "DIAG_RESIDUE", "STATE")):
        """Reads a window's diagnostics and the new active bank once the swap has passed and events are visible."""
        clock = self.frame_clock(window["swap"] + STATUS_DELAY, epoch)
        for number, name in enumerate(status):
            self.read(name, clock=clock if number == 0 else None)
        return self.read_coefficients(None if status else clock, names)

    def expect_property(self, kind, label, **fields):
        """A property that the checker judges on the reads, seen or predicted."""
        self.expect.setdefault("properties", []).append({"kind": kind, "label": label, **fields})

    def skew_truth(self):
        """Array skews in store units, projected to zero mean as a host load would be."""
        return project_skews(self.array.staged_values()[0], self.m)[0]

    def host_load(self, clock=None, skew=None, offset=None, gain=None):
        """Stages one value per sub-ADC (store units) and requests the load."""
        truth = self.array.staged_values()
        skew = truth[0] if skew is None else skew
        offset = truth[1] if offset is None else offset
        gain = truth[2] if gain is None else gain
        first = None
        for index in range(self.m):
            for name, values in (("STAGE_SKEW", skew), ("STAGE_OFS", offset), ("STAGE_GAIN", gain)):
                op = self.write(name, values[index] & 0xFFFFFFFF, index=index, clock=clock if first is None else None)
                first = first or op
        return self.write("CMD", LOAD=1)

    # ------------------------------------------------------------------------
    # Configuration in effect and the schedule
    # ------------------------------------------------------------------------

    def registers_at(self, clock):
        """Register contents seen by a sampling in this clock (write ends strictly before it)."""
        last_reset = max((start for start, _ in self.resets if start < clock), default=-1)
        state, state_clock = None, -1
        for when, _, snapshot in self.history:
            if when < clock:
                state, state_clock = snapshot, when
        if state is None or state_clock < last_reset:
            return RegisterFile(self.m, self.n).snapshot()
        return state

    def windows(self, epoch=0):
        lock = self.lock_clock(epoch)
        if lock is None:
            return []
        _, end = self.epoch_bounds(epoch)
        last_frame = end - lock + REQUEST_LEAD
        result, start, index, dither = [], FIRST_SKIP_FRAME, 0, DITHER_SEED
        while start < last_frame:
            sample_clock = lock + start - SETTINGS_LEAD
            words = self.registers_at(sample_clock)["words"]
            length = 1 << field_value(words["WINDOW"], "LOG2_L")
            log2_period = field_value(words["INTV"], "LOG2_PERIOD")
            rate = index % RATES
            result.append({
                "index": index, "start": start, "length": length, "decision": start + length + DECISION_OFFSET,
                "swap": start + length + SWAP_OFFSET, "end": start + length + WINDOW_GAP,
                "sample_clock": sample_clock,
                "intervention": field_value(words["CTRL"], "INTV_EN"),
                "log2_period": log2_period,
                "rate": rate,
                "period": 1 << (log2_period - rate),
                "phase": field_value(words["INTV"], "PHASE"),
                "dither": dither,
                "ctrl": words["CTRL"],
            })
            start += length + WINDOW_GAP
            index += 1
            dither = (dither >> 1) ^ (DITHER_TAPS if dither & 1 else 0)
        return result

    def window(self, index, epoch=0):
        return self.windows(epoch)[index]

    def skip_frames(self, epoch=0):
        lock = self.lock_clock(epoch)
        if lock is None:
            return []
        _, end = self.epoch_bounds(epoch)
        frames = []
        for window in self.windows(epoch):
            if not window["intervention"]:
                continue
            period = window["period"]
            first = window["start"] + ((window["phase"] + window["dither"]) % period - window["start"]) % period
            frames.extend(range(first, window["end"], period))
        return [f for f in frames if lock + f - REQUEST_LEAD < min(end, self.clocks)]

    def block_rotation(self, epoch, frames):
        skips = np.array(self.skip_frames(epoch), np.int64)
        return (np.searchsorted(skips, np.asarray(frames), side="right")) % self.m

    # ------------------------------------------------------------------------
    # Faults and flow control
    # ------------------------------------------------------------------------

    def fault(self, kind, lane, frame=None, epoch=0, clock=None, **extra):
        entry = {"kind": kind, "lane": lane, "epoch": epoch, **extra}
        if clock is not None:
            entry["clock"] = clock
        else:
            entry["frame"] = frame
            entry["clock"] = self.frame_clock(frame, epoch) + group_delay(lane, self.m)
        lock = self.lock_clock(epoch)
        self.faults.append(entry)
        self.invalidate()
        if frame is not None and self.lock_clock(epoch) != lock:
            raise ValueError(f"fault {entry} moves the lock of epoch {epoch}")
        return entry

    def missing_word(self, lane, frame, epoch=0):
        return self.fault("missing", lane, frame, epoch)

    def late_word(self, lane, frame, epoch=0):
        return self.fault("late", lane, frame, epoch)

    def wrong_flag(self, lane, frame, epoch=0):
        return self.fault("flag", lane, frame, epoch)

    def spurious_valid(self, lane, clock, epoch=0):
        if lane == 0:
            raise ValueError("a lane 0 word before lock is a lock, not a spurious word")
        return self.fault("spurious", lane, epoch=epoch, clock=clock, word=int(0x5A5 & ((1 << self.n) - 1)))

    def silence_lane(self, lane, first_clock, until_clock, epoch=0):
        return self.fault("silent", lane, epoch=epoch, clock=first_clock, until=until_clock)

    def spontaneous_skip(self, frame, epoch=0):
        self.spontaneous.append((epoch, frame))
        self.invalidate()

    def divider_keeps_rotation(self, epoch):
        """The divider ignores the reset that starts this epoch (a breach of the port contract)."""
        self.divider_holds.add(epoch)
        self.invalidate()

    def tready_low(self, clock, length=1):
        self.tready_patterns.append({"kind": "low", "clock": clock, "length": length})

    def tready_random(self, clock, length, low_probability=0.5, seed=None):
        self.tready_patterns.append({"kind": "random", "clock": clock, "length": length,
                                     "low_probability": low_probability,
                                     "seed": self.seed * 7919 + len(self.tready_patterns) if seed is None else seed})

    def play(self, signal):
        self.signal = signal
        self.invalidate()

    def measure(self, name, first_frame, frames, epoch=0, coefficients=None, signal_freq=None, **extra):
        """Frame range for an SNDR report; coefficients are store values (skew, offset, gain), "truth" for the
        array's own, or None for zero. Carriers (in fs) with a spread in bins ask for interleaving spur levels."""
        self.measures.append({"name": name, "epoch": epoch, "first_frame": first_frame, "frames": frames,
                              "coefficients": coefficients, "signal_freq": signal_freq, **extra})

    # ------------------------------------------------------------------------
    # Build
    # ------------------------------------------------------------------------

    def build(self):
        if self.built is not None:
            return self.built
        m, clocks = self.m, self.clocks
        self.catch_up_resets(clocks + 1)
        rotation = np.full(clocks, -1, np.int64)
        values = np.zeros((clocks, m), np.int64)
        requests, epochs = [], []
        rotation_end = 0

        for epoch in range(self.epoch_count()):
            release, end = self.epoch_bounds(epoch)
            lock = self.lock_clock(epoch)
            first = self.array_start(epoch)
            block_skips = [lock + f for f in self.skip_frames(epoch)] if lock is not None else []
            requests += [clock - REQUEST_LEAD for clock in block_skips if clock - REQUEST_LEAD < min(end, clocks)]
            extra = [self.frame_clock(f, epoch) for e, f in self.spontaneous if e == epoch]
            planned = np.array(sorted(set(block_skips + extra)), np.int64)
            rotation_start = rotation_end if epoch in self.divider_holds else 0
            rotation_end = rotation_start

            # the input of each sampled frame, written for the rotation the divider will take
            frames = np.arange(first, min(end, clocks), dtype=np.int64)
            frame_rotation = (rotation_start + np.cumsum(np.isin(frames, planned))) % m
            rng = np.random.default_rng([self.seed, epoch, 29])
            if len(frames):
                values[frames], _ = self.array.analog(self.signal, frames, frame_rotation, rng)
                rotation[frames] = frame_rotation
                rotation_end = int(frame_rotation[-1])
            epochs.append({
                "index": epoch, "reset_clock": self.resets[epoch][0], "reset_length": self.resets[epoch][1],
                "release": release, "ready": release + 2, "end": end, "array_start": first, "lock": lock,
                "divider_rotation_at_start": int(rotation_start),
                "divider_keeps_rotation": epoch in self.divider_holds,
                "windows": self.windows(epoch), "skip_frames": self.skip_frames(epoch),
                "spontaneous_skip_frames": [f for e, f in self.spontaneous if e == epoch],
            })

        rst_n = np.array([self.rst_n(c) for c in range(clocks)], bool)
        requests = sorted(r for r in requests if 0 <= r < clocks)
        divider_faults = self.divider_faults()
        valid, early, word = present_lanes(m, self.n, rst_n, rotation, values, requests, self.faults, divider_faults)
        tready = np.ones(clocks, bool)
        for pattern in self.tready_patterns:
            span = slice(pattern["clock"], pattern["clock"] + pattern["length"])
            if pattern["kind"] == "low":
                tready[span] = False
            else:
                draw = np.random.default_rng(pattern["seed"]).random(pattern["length"])
                tready[span] = draw >= pattern["low_probability"]

        self.built = {"valid": valid, "early": early, "word": word, "rst_n": rst_n, "tready": tready,
                      "requests": requests, "epochs": epochs, "rotation": rotation, "values": values,
                      "divider_faults": divider_faults, "checksum": lane_checksum(valid, early, word, self.n)}
        return self.built

    def divider_faults(self):
        """Divider directives: a skip frame without a request, and a reset that keeps the rotation."""
        faults = [(self.frame_clock(frame, epoch), "s") for epoch, frame in self.spontaneous]
        faults += [(self.resets[epoch][0], "h") for epoch in sorted(self.divider_holds)]
        return sorted(faults)

    # ------------------------------------------------------------------------
    # Capture values as the specification defines them
    # ------------------------------------------------------------------------

    def capture(self, epoch, first_frame, frames):
        """Capture values x and tags of a frame range, with the block's rotation and mid-code fill."""
        built = self.build()
        lock = self.lock_clock(epoch)
        frame = np.arange(first_frame, first_frame + frames)
        rotation = self.block_rotation(epoch, frame)
        positions = np.arange(self.m)
        lanes = (positions[None, :] + rotation[:, None]) % self.m
        delays = np.array([group_delay(lane, self.m) for lane in range(self.m)])
        clock = lock + frame[:, None] + delays[lanes]
        raw = built["word"][clock, lanes]
        flagged = built["early"][clock, lanes]
        fill = (raw >> self.u << self.u) | (1 << (self.u - 1))
        return np.where(flagged, fill, raw), lanes

    # ------------------------------------------------------------------------
    # Writers
    # ------------------------------------------------------------------------

    def records(self):
        built = self.build()
        m, n = self.m, self.n
        lines = [f"cfg {m} {n} {ANALOG_FRACTION}"]
        value_format = " ".join(["{:x}"] * m)
        rotation = ["-" if r < 0 else f"{r:x}" for r in built["rotation"].tolist()]
        values = built["values"].tolist()
        for clock, (rst_n, tready, checksum) in enumerate(zip(built["rst_n"].tolist(), built["tready"].tolist(),
                                                             built["checksum"].tolist())):
            lines.append(f"c {int(rst_n)} {int(tready)} {rotation[clock]} "
                         f"{value_format.format(*values[clock])} {checksum:08x}")
        for op in self.ops:
            if op["kind"] == "w":
                lines.append(f"a {op['setup']} w {op['address']:x} {op['data']:x} {op['strobe']:x}")
            else:
                lines.append(f"a {op['setup']} r {op['address']:x}")
        lines += [f"k {clock}" for clock in built["requests"]]
        for fault in self.faults:
            detail = ""
            if fault["kind"] == "silent":
                detail = f" {fault['until']}"
            elif fault["kind"] == "spurious":
                detail = f" {fault['word'] & ((1 << n) - 1):x}"
            lines.append(f"f {fault['kind']} {fault['lane']} {fault['clock']}{detail}")
        lines += [f"d {clock} {kind}" for clock, kind in built["divider_faults"]]
        return lines

    def meta(self, name):
        built = self.build()
        loads = self.host_loads()
        measures = []
        for entry in self.measures:
            record = {key: value for key, value in entry.items() if key != "coefficients"}
            record["fft_size"] = entry["frames"] * self.m
            if entry["signal_freq"] is not None:
                record["signal_bin"] = int(round(float(entry["signal_freq"]) * record["fft_size"]))
                record["signal_freq"] = float(entry["signal_freq"])
            record["first_clock"] = self.frame_clock(entry["first_frame"], entry["epoch"])
            record["coefficients"] = entry["coefficients"]
            measures.append(record)
        return {
            "case": name, "m": self.m, "n": self.n, "seed": self.seed, "clocks": self.clocks,
            "early_bits": self.u, "first_output_frame": FIRST_OUTPUT_FRAME,
            "array": self.array.describe(), "signal": self.signal.describe(),
            "epochs": built["epochs"], "skip_requests": built["requests"],
            "faults": self.faults, "tready": self.tready_patterns,
            "apb": [{key: value for key, value in op.items()} for op in self.ops],
            "host_loads": loads, "measures": measures, "expect": self.expect,
        }

    def host_loads(self):
        """Each CMD.LOAD with the decision that takes it and the values the specification loads."""
        loads, claimed = [], set()
        for op in self.ops:
            if op["kind"] != "w" or op["slverr"] or "LOAD" not in op["effects"]:
                continue
            epoch = max(i for i, (start, _) in enumerate(self.resets) if start < op["end"])
            lock = self.lock_clock(epoch)
            _, end = self.epoch_bounds(epoch)
            decision = next((w for w in self.windows(epoch) if op["end"] < lock + w["decision"] < end), None)
            entry = {"write_end": op["end"], "epoch": epoch}
            if decision is None:
                entry["taken"] = False
            elif (epoch, decision["index"]) in claimed:
                entry.update(taken=False, merged_into_window=decision["index"])
            else:
                claimed.add((epoch, decision["index"]))
                stage = self.registers_at(lock + decision["decision"])["stage"]
                projected = project_skews(stage["STAGE_SKEW"], self.m)[0]
                accepted = load_accepted(stage["STAGE_SKEW"], stage["STAGE_OFS"], stage["STAGE_GAIN"], self.m)
                entry.update(taken=True, window=decision["index"], decision_frame=decision["decision"],
                             swap_frame=decision["swap"], accepted=accepted, staged_skew=stage["STAGE_SKEW"],
                             projected_skew=projected, offset=stage["STAGE_OFS"], gain=stage["STAGE_GAIN"])
            loads.append(entry)
        return loads

    def write_files(self, directory, name):
        directory = Path(directory)
        directory.mkdir(parents=True, exist_ok=True)
        (directory / f"{name}.scn").write_text("\n".join(self.records()) + "\n")
        meta = self.meta(name)
        (directory / f"{name}.json").write_text(json.dumps(meta, indent=1, default=json_default) + "\n")
        return meta


def json_default(value):
    if isinstance(value, (np.integer,)):
        return int(value)
    if isinstance(value, (np.floating,)):
        return float(value)
    if isinstance(value, np.ndarray):
        return value.tolist()
    if isinstance(value, (set, frozenset)):
        return sorted(value)
    if isinstance(value, Fraction):
        return str(value)
    raise TypeError(f"{type(value)} is not serializable")


# ============================================================================
# Scenario reader and consistency check
# ============================================================================

def parse_scenario(path):
    return read_scenario_text(Path(path).read_text(), str(path))


def read_scenario_text(text, path="scenario"):
    """Reads a scenario into clock arrays, with the lane words of the array model, APB operations and skips."""
    m = n = None
    rows, ops, skips, faults, divider_faults = [], [], [], [], []
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("c "):
            rows.append(line[2:])
            continue
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        kind = fields[0]
        if kind == "cfg":
            m, n = int(fields[1]), int(fields[2])
            if len(fields) != 4 or int(fields[3]) != ANALOG_FRACTION:
                raise ValueError(f"{path}:{number}: cfg record without {ANALOG_FRACTION} input fraction bits")
        elif kind == "a":
            op = {"clock": int(fields[1]), "kind": fields[2], "address": int(fields[3], 16)}
            if fields[2] == "w":
                op.update(data=int(fields[4], 16), strobe=int(fields[5], 16))
            ops.append(op)
        elif kind == "k":
            skips.append(int(fields[1]))
        elif kind == "f":
            fault = {"kind": fields[1], "lane": int(fields[2]), "clock": int(fields[3])}
            if fields[1] == "silent":
                fault["until"] = int(fields[4])
            elif fields[1] == "spurious":
                fault["word"] = int(fields[4], 16)
            faults.append(fault)
        elif kind == "d":
            divider_faults.append((int(fields[1]), fields[2]))
        else:
            raise ValueError(f"{path}:{number}: unknown record {kind!r}")
    if m is None:
        raise ValueError(f"{path}: no cfg record")

    # rst_n, tready, rotation or -, M input values and the lane checksum a clock
    tokens = " ".join(rows).split()
    width = 4 + m
    if len(tokens) != width * len(rows):
        raise ValueError(f"{path}: clock record with a lane count other than {m}")
    table = np.array(tokens, dtype=object).reshape(len(rows), width)
    rst_n = table[:, 0] == "1"
    tready = table[:, 1] == "1"
    rotation = np.array([-1 if r == "-" else int(r, 16) for r in table[:, 2]], np.int64)
    values = np.fromiter(map(int, table[:, 3:3 + m].ravel(), itertools.repeat(16)), np.int64,
                         count=len(rows) * m).reshape(len(rows), m)
    checksum = np.fromiter(map(int, table[:, 3 + m], itertools.repeat(16)), np.uint64, count=len(rows))

    skips.sort()
    valid, early, word = present_lanes(m, n, rst_n, rotation, values, skips, faults, divider_faults)
    differ = np.flatnonzero(lane_checksum(valid, early, word, n) != checksum)
    if len(differ):
        raise ValueError(f"{path}: lane checksum of clock {differ[0]} differs from the array model's words")
    return {
        "m": m, "n": n, "rst_n": rst_n, "tready": tready, "valid": valid, "early": early, "word": word,
        "raw_word": word & ((1 << n) - 1), "rotation": rotation, "values": values, "checksum": checksum,
        "ops": ops, "skips": skips, "faults": faults, "divider_faults": divider_faults,
    }


def check_scenario(scenario, path):
    """Re-derives timing, lock, rotation and flags from the written file; returns (problems, derived)."""
    parsed = parse_scenario(path)
    m, n, u = scenario.m, scenario.n, scenario.u
    problems = []
    clocks = len(parsed["rst_n"])
    if (parsed["m"], parsed["n"]) != (m, n) or clocks != scenario.clocks:
        problems.append("configuration or clock count differs from the case")
    if np.any(parsed["valid"] & ~parsed["rst_n"][:, None]):
        problems.append("a valid word while rst_n is low")

    rst_n = parsed["rst_n"]
    ready = rst_n & np.r_[False, rst_n[:-1]] & np.r_[False, False, rst_n[:-2]]
    asserted = [c for c in range(clocks) if not rst_n[c] and (c == 0 or rst_n[c - 1])]
    released = [c for c in range(1, clocks) if rst_n[c] and not rst_n[c - 1]]

    free = 0
    for op, expected in zip(parsed["ops"], scenario.ops):
        setup = max(op["clock"], free)
        end = setup + 1
        while end < clocks and not (ready[end - 1] and ready[end]):
            end += 1
        free = end + 1
        if (setup, end) != (expected["setup"], expected["end"]):
            problems.append(f"APB {expected['label']} timing {setup}/{end} against {expected['setup']}/{expected['end']}")
    if len(parsed["ops"]) != len(scenario.ops):
        problems.append("APB operation count differs")

    meta_epochs = scenario.build()["epochs"]
    derived = []
    lanes = np.arange(m)
    delays = np.array([group_delay(lane, m) for lane in lanes])
    fault_mask = np.zeros((clocks + 2, m), bool)
    for fault in scenario.faults:
        lane, clock = fault["lane"], fault["clock"]
        if fault["kind"] == "silent":
            fault_mask[clock:fault["until"], lane] = True
        elif fault["kind"] == "late":
            fault_mask[clock:clock + 2, lane] = True
        else:
            fault_mask[clock, lane] = True

    previous_rotation = 0
    for epoch, release in enumerate(released):
        end = next((a for a in asserted if a > release), clocks)
        candidates = np.flatnonzero(parsed["valid"][release + 2:end, 0])
        lock = int(candidates[0]) + release + 2 if len(candidates) else None
        info = meta_epochs[epoch]
        if lock != info["lock"]:
            problems.append(f"epoch {epoch}: lock {lock} against {info['lock']}")
        if lock is None:
            derived.append({"epoch": epoch, "lock": None})
            continue
        skip_frames = [k + REQUEST_LEAD - lock for k in parsed["skips"] if release <= k < end]
        if any(f < FIRST_SKIP_FRAME for f in skip_frames):
            problems.append(f"epoch {epoch}: a skip request before frame 64")
        if skip_frames != list(info["skip_frames"]):
            problems.append(f"epoch {epoch}: k records differ from the schedule")

        frames = np.arange(0, max(end - lock - int(delays.max()), 0))
        block_skips = np.array(sorted(skip_frames), np.int64)
        block_rotation = np.searchsorted(block_skips, frames, side="right") % m
        array_skips = np.array(sorted([f for f in skip_frames if lock + f < end]
                                      + info["spontaneous_skip_frames"]), np.int64)
        start_rotation = previous_rotation if info["divider_keeps_rotation"] else 0
        array_rotation = (start_rotation + np.searchsorted(array_skips, frames, side="right")) % m
        array_skip_next = np.isin(frames + 1, array_skips)
        block_skip_next = np.isin(frames + 1, block_skips)

        clock_of = lock + frames[:, None] + delays[None, :]
        present = parsed["valid"][clock_of, lanes]
        flags = parsed["early"][clock_of, lanes]
        words = parsed["word"][clock_of, lanes]
        faulted = fault_mask[clock_of, lanes]
        unexpected = ~present & ~faulted
        if unexpected.any():
            problems.append(f"epoch {epoch}: missing words without a fault from frame {np.argwhere(unexpected)[0][0]}")

        truth = array_skip_next[:, None] & (lanes[None, :] != array_rotation[:, None])
        wrong = (flags != truth) & present
        if np.any(wrong & ~faulted):
            problems.append(f"epoch {epoch}: flags differ from the array schedule at frame "
                            f"{np.argwhere(wrong & ~faulted)[0][0]}")
        if np.any(((words & ((1 << u) - 1)) != 0) & flags & ~faulted):
            problems.append(f"epoch {epoch}: a flagged word with resolved low bits")

        expected = block_skip_next[:, None] & (lanes[None, :] != block_rotation[:, None])
        received = np.where(present, flags, expected)
        differs = np.any(received != expected, axis=1)
        skip_pattern = received.sum(axis=1) == m - 1
        own_lane = received[np.arange(len(frames)), block_rotation]
        rotation_error = differs & skip_pattern & (~block_skip_next | own_lane)
        et_error = differs & ~rotation_error

        clean = ~faulted.any(axis=1)
        positions = (lanes[None, :] - array_rotation[:, None]) % m
        index = ((lock + frames[:, None]) * m + positions)[clean]
        tags = np.broadcast_to(lanes, (len(frames), m))[clean]
        array = scenario.array
        ideal = scenario.signal.evaluate(index, array.skew[tags], tags) * array.full_scale
        ideal = np.clip(array.gain[tags] * ideal + array.offset[tags], -(1 << (n - 1)), (1 << (n - 1)) - 1)
        tolerance = 6 * array.noise_rms + 1.5 + np.where(truth[clean], 1 << u, 0)
        sample_errors = int(np.sum(np.abs(words[clean] - ideal) > tolerance))
        if sample_errors:
            problems.append(f"epoch {epoch}: {sample_errors} words differ from the signal at their sampling instants")

        previous_rotation = int(array_rotation[-1]) if len(array_rotation) else 0
        derived.append({"epoch": epoch, "lock": lock, "missing_words": int(np.sum(~present)),
                        "et_error_frames": int(et_error.sum()), "rotation_error_frames": int(rotation_error.sum()),
                        "wrong_flags": int(wrong.sum()), "skips": len(skip_frames)})
    return problems, derived
