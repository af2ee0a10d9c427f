# ============================================================================
# store_limits.py : load limits of offsets and gains, store saturation
# ============================================================================

import numpy as np

from stimulus import (GAIN_FRACTION, OFFSET_FRACTION, Scenario, Sequence, Signal, Tone, coherent_frequency,
                      loop_clocks)

TOP = 0x7FFF
HIGH = (1 << 14) - 1
LOW = -(1 << 14)
CHANGE = 128
MOVING = 12
FAST = 8
LAST_SHIFT = 15
HELD = 2
AMPLITUDE = 0.237
OFFSET_TARGET = 560
GAIN_TARGET = 0.6

# windows of the loads; each saturation phase takes its load, FAST windows at a step shift of 1, one window at
# each larger shift and HELD windows at the last
REFUSED = (0, 1, 2)
AT_LIMIT = 3
PHASE = 1 + FAST + (LAST_SHIFT - 1) + HELD
OFFSET_PHASE = AT_LIMIT + 1 + MOVING
GAIN_PHASE = OFFSET_PHASE + PHASE
WINDOWS = GAIN_PHASE + PHASE


class SubAdcError(Signal):
    """An extra offset (full-scale units) and gain factor of one sub-ADC over a span of clocks."""

    def __init__(self, signal, m, sub_adc, first_clock, stop_clock, offset=0.0, gain=1.0):
        self.signal, self.m, self.sub_adc = signal, m, sub_adc
        self.first, self.stop, self.offset, self.gain = first_clock, stop_clock, offset, gain

    def evaluate(self, index, offset, tag):
        value = self.signal.evaluate(index, offset, tag)
        clock = np.asarray(index) // self.m
        chosen = (np.asarray(tag) == self.sub_adc) & (clock >= self.first) & (clock < self.stop)
        return np.where(chosen, value * self.gain + self.offset, value)

    def describe(self):
        return {"kind": "sub_adc_error", "signal": self.signal.describe(), "sub_adc": self.sub_adc,
                "from_clock": self.first, "to_clock": self.stop, "offset": self.offset, "gain": self.gain}


class Level(Signal):
    """A constant input in full-scale units."""

    def __init__(self, level):
        self.level = level

    def evaluate(self, index, offset, tag):
        return np.full(np.shape(index), self.level)

    def describe(self):
        return {"kind": "level", "level": self.level}


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    scenario.configure(log2_l=10, intervention=False, loops=True)
    scenario.write("CTRL", SKEW_EN=0, OFS_EN=1, GAIN_EN=1, INTV_EN=0, FREEZE=0)
    plan = scenario.windows()[:WINDOWS]
    _, true_offset, _ = scenario.array.staged_values()
    skew = [0] * m

    # Loads whose sum of offsets or of gains leaves the inner half of the range of M entries are refused whole:
    # first every entry at the top of the field, then offsets and then gains whose mean lies just outside.
    # Offsets at the upper limit and gains at the lower one are then taken, which pins both means at the limit.
    offset_outside = [HIGH + 1] * m
    gain_outside = [LOW] * (m - 1) + [LOW - 1]
    loads = {0: ([TOP] * m, [TOP] * m), 1: (offset_outside, [0] * m), 2: ([0] * m, gain_outside),
             AT_LIMIT: ([HIGH] * m, [LOW] * m), OFFSET_PHASE: ([HIGH] * m, [0] * m),
             GAIN_PHASE: (true_offset, [HIGH] * m)}
    enables = {OFFSET_PHASE: (1, 0), GAIN_PHASE: (0, 1)}

    # Loads at the top of the store are refused now, so saturation is reached by the loops from a legal load.
    # The stores keep half their range about each mean, and only a sub-ADC whose own error exceeds that drives
    # an entry to the edge of its store. In the offset phase one sub-ADC gets an offset that puts its entry at
    # OFFSET_TARGET LSB, past the top of the store, and in the gain phase another a gain that needs a gain of
    # GAIN_TARGET, with the other loop off. The entry runs up with a step shift of 1 until its update is held by
    # saturation, and the shift then grows by one each window. Each step is about half the one before, so the
    # entry closes on the top of its store by halves and ends within half a bank LSB of it, where the bank value
    # saturates, and every later update of that store is held.
    offset_sub_adc, gain_sub_adc = m - 1, 0
    mean_offset = HIGH / (1 << OFFSET_FRACTION)
    deviation = (OFFSET_TARGET - mean_offset) * m / (m - 1) / (1 << (n - 1))
    mean_gain = 1 + HIGH / (1 << GAIN_FRACTION)
    outlier_gain = (m * mean_gain - (1 + GAIN_TARGET)) / ((m - 1) * (1 + GAIN_TARGET))
    offset_start = scenario.frame_clock(plan[OFFSET_PHASE]["start"] - CHANGE)
    gain_start = scenario.frame_clock(plan[GAIN_PHASE]["start"] - CHANGE)
    # Up to the offset phase the input carries a DC level equal to the loaded mean offset, so y has no common
    # DC. Such a DC would add twice its product with each residual offset to that sub-ADC's power and pull the
    # gains away from the array's. The tone leaves room at N = 10 for the outlying offset of about 320 LSB.
    tone = Tone(coherent_frequency(0.2113, 1024 * m), amplitude=AMPLITUDE, phase=0.7)
    signal = Sequence(m, [(0, tone + Level(mean_offset / (1 << (n - 1)))), (offset_start, tone)])
    signal = SubAdcError(signal, m, offset_sub_adc, offset_start, gain_start, offset=deviation)
    scenario.play(SubAdcError(signal, m, gain_sub_adc, gain_start, scenario.clocks, gain=outlier_gain))

    shifts = {}
    for phase in (OFFSET_PHASE, GAIN_PHASE):
        shifts.update({phase + 1 + FAST + step: 2 + step for step in range(LAST_SHIFT - 1)})
        shifts[phase + 1] = 1
    for window in plan:
        index = window["index"]
        during = scenario.frame_clock(window["start"] + 100)
        if index in loads:
            offset, gain = loads[index]
            scenario.host_load(clock=during, skew=skew, offset=offset, gain=gain)
            during = None
        if index in enables:
            offset_enable, gain_enable = enables[index]
            scenario.write("CTRL", clock=during, SKEW_EN=0, OFS_EN=offset_enable, GAIN_EN=gain_enable, INTV_EN=0,
                           FREEZE=0)
            during = None
        if index + 1 in shifts:
            shift = shifts[index + 1]
            scenario.write("STEP", clock=during, OFS_SHIFT=shift, GAIN_SHIFT=shift)
        scenario.read_window(window, names=("ACT_OFS", "ACT_GAIN"),
                             status=("DIAG_CAUSE", "SAT_CNT", "REFUSED_CNT", "STATUS"))

    def swap(index):
        return scenario.frame_clock(plan[index]["swap"])

    def between(first, last):
        return {"from": swap(first), "to": swap(last + 1) - 1 if last + 1 < WINDOWS else scenario.clocks}

    # refused loads change nothing
    for count, index in enumerate(REFUSED, start=1):
        scenario.expect_property("counter", f"load of window {index} refused", register="REFUSED_CNT", min=count,
                                 max=count, **between(index, index))
    scenario.expect_property("field", "LOAD_REFUSED set", register="STATUS", mask=0x200, value=0x200,
                             **between(REFUSED[0], AT_LIMIT - 1))
    for name in ("ACT_OFS", "ACT_GAIN"):
        scenario.expect_property("equals", f"{name} unchanged by refused loads", register=name, values=[0] * m,
                                 what="reset values", **between(REFUSED[0], REFUSED[-1]))

    # a load at the limits is taken, and the loops move from it without saturating
    offset_truth, gain_truth = truth(scenario, mean_offset, HIGH, LOW)
    scenario.expect_property("equals", "offsets loaded at the upper limit", register="ACT_OFS", values=[HIGH] * m,
                             what="staged offsets", **between(AT_LIMIT, AT_LIMIT))
    scenario.expect_property("equals", "gains loaded at the lower limit", register="ACT_GAIN", values=[LOW] * m,
                             what="staged gains", **between(AT_LIMIT, AT_LIMIT))
    moving = {"first": between(AT_LIMIT, AT_LIMIT), "last": between(OFFSET_PHASE - 1, OFFSET_PHASE - 1),
              "ratio": 0.5}
    scenario.expect_property("converges", "offsets move from the limit", register="ACT_OFS", truth=offset_truth,
                             **moving)
    scenario.expect_property("converges", "gains move from the limit", register="ACT_GAIN", truth=gain_truth,
                             **moving)
    scenario.expect_property("counter", "no update held at the limits", register="SAT_CNT", max=0,
                             **between(REFUSED[0], OFFSET_PHASE - 1))
    scenario.expect_property("field", "SATURATE clear at the limits", register="STATUS", mask=0x80, value=0,
                             **between(REFUSED[0], OFFSET_PHASE - 1))

    # the outlying entry reaches the top, where its bank value saturates and every later update is held
    for phase, name, index in ((OFFSET_PHASE, "ACT_OFS", offset_sub_adc), (GAIN_PHASE, "ACT_GAIN", gain_sub_adc)):
        last = phase + PHASE - 1
        held = between(last - HELD + 1, last)
        scenario.expect_property("counter", f"{name}[{index}] bank value saturated", register=name, index=index,
                                 min=TOP, max=TOP, **held)
        scenario.expect_property("still", f"held {name} unchanged", registers=[name], tolerance=0, **held)
        scenario.expect_property("field", f"SATURATE set in the {name} phase", register="STATUS", mask=0x80,
                                 value=0x80, **held)
        scenario.expect_property("field_rises", f"{name} updates held by saturation", register="SAT_CNT", shift=0,
                                 width=32, first=between(last - HELD, last - HELD), last=held)
    return scenario


def truth(scenario, level, offset_mean, gain_mean):
    """Bank values where the loops settle from loads with the given means, from the array's own errors, when the
    input carries a DC level (LSB) that each sub-ADC scales by its gain."""
    array = scenario.array
    mean = array.offset + array.gain * level
    offset = (mean - mean.mean()) * (1 << OFFSET_FRACTION) + offset_mean
    inverse = 1 / array.gain
    gain = ((1 + gain_mean / (1 << GAIN_FRACTION)) * inverse / inverse.mean() - 1) * (1 << GAIN_FRACTION)
    return offset.tolist(), gain.tolist()
