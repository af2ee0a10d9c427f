# ============================================================================
# loop_tone_period.py : a tone stationary at PERIOD after convergence
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import (STORE_FRACTION, Scenario, Sequence, SkewDrift, SubAdcArray, Tone, loop_clocks, project_skews,
                      skip_aligned_frequency)

LOG2_L   = 10
GOOD     = 12
RECOVER  = 12
SPAN     = 3
MEASURED = 1024
CHANGE   = 128
STEP_TS  = 0.002
SPREAD   = 4
SPUR_DB  = 1.0
BANKS    = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")

# The decision table (design review, Section 9.2) runs a bad input for 50 windows of 2^13 frames. CI converges on a
# skip-aligned sinusoid for GOOD windows, plays the bad input for 12, and then the sinusoid again for RECOVER, with the
# input skews stepped by STEP_TS from the second of those windows. The array has skews only, so the offset and gain
# loops have nothing to correct.
#
# Over the bad windows no offset or gain entry may move by more than 1 LSB, and no set of skews may lie further from the
# array's skews than the furthest of the last SPAN converged sets (one per rate). The interleaving spurs of the sinusoid
# in the first recovery window, on the bank that the bad input left, may exceed the worst of the last SPAN converged
# windows by SPUR_DB, the 1 dB resolution of the settling target. The bank that the last good window decides is measured
# only under the bad input, so a loop that holds still is judged against the banks before it. The skews must then follow
# the step, which no stalled loop does.


def bad_input_run(m, n, seed, phases, onset=None, mixed=False):
    """phases lists (label, signal, windows) of the bad input. The input changes in the gap before each phase's
    first window, or onset frames into the first measured window. With mixed the bad input is added to the
    sinusoid instead of replacing it."""
    bad = sum(count for _, _, count in phases)
    windows = GOOD + bad + RECOVER
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L), array=array)
    scenario.configure(log2_l=LOG2_L, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # input of each run of windows
    sinusoid = Tone(skip_aligned_frequency(0.31), amplitude=0.891, phase=1.3)
    pattern, stepped_truth = skew_step(scenario, STEP_TS)
    stepped = scenario.frame_clock(plan[GOOD + bad + 1]["start"] - CHANGE)
    parts, first = [(0, sinusoid)], GOOD
    for number, (_, signal, count) in enumerate(phases):
        frame = plan[first]["start"] - CHANGE
        if number == 0 and onset is not None:
            frame = plan[first]["start"] + onset
        parts.append((scenario.frame_clock(frame), sinusoid + signal if mixed else signal))
        first += count
    parts.append((scenario.frame_clock(plan[first]["start"] - CHANGE),
                  SkewDrift(sinusoid, m, stepped, pattern, STEP_TS)))
    scenario.play(Sequence(m, parts))

    read_end = []
    for window in plan:
        scenario.read_window(window, names=BANKS, status=("DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    truth = scenario.skew_truth()
    scenario.expect_property("converges", "the sinusoid converges first", register="ACT_SKEW", truth=truth,
                             first=reads(0), last=reads(GOOD - 1), ratio=0.25)

    # each bad phase, from the bank it starts with to the one its last window leaves
    first = GOOD
    for label, _, count in phases:
        last = first + count - 1
        span = {"from": scenario.frame_clock(plan[first - 1]["swap"]), "to": read_end[last]}
        scenario.expect_property("still", f"offsets within 1 LSB on the {label}", registers=["ACT_OFS"],
                                 tolerance=1 << 6, **span)
        scenario.expect_property("still", f"gains within 1 LSB on the {label}", registers=["ACT_GAIN"],
                                 tolerance=1 << (17 - n), **span)
        scenario.expect_property("spread", f"skews within their converged spread on the {label}",
                                 register="ACT_SKEW", truth=truth, first=reads(GOOD - SPAN, GOOD - 1),
                                 last=reads(first, last), factor=1.0, statistic="max")
        first = last + 1

    # spurs of the sinusoid on the converged banks and on the bank that the bad input left
    converged = []
    for window in plan[GOOD - SPAN:GOOD]:
        converged.append(f"converged {window['index']}")
        scenario.measure(converged[-1], window["start"], MEASURED, carriers=[float(sinusoid.freq)], spread=SPREAD)
    scenario.measure("after", plan[first]["start"], MEASURED, carriers=[float(sinusoid.freq)], spread=SPREAD)
    scenario.expect_property("spur_rise", "interleaving spurs no worse after the bad input", before=converged,
                             after="after", max_db=SPUR_DB)

    # the loop follows a skew step afterwards
    scenario.expect_property("converges", "skews follow a step after the bad input", register="ACT_SKEW",
                             truth=stepped_truth, first=reads(first), last=reads(windows - 1), ratio=0.25)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.expect.update(bad_input=[{"label": label, "signal": signal.describe(), "windows": count}
                                      for label, signal, count in phases])
    return scenario


def skew_step(scenario, size):
    """Sign pattern of a skew step of size Ts, alternating by sub-ADC, and the array's projected skews after it."""
    pattern = np.where(np.arange(scenario.m) % 2 == 0, 1.0, -1.0)
    step = np.round(pattern * size * 2**STORE_FRACTION).astype(int)
    stepped = [value + int(extra) for value, extra in zip(scenario.skew_truth(), step)]
    return pattern, project_skews(stepped, scenario.m)[0]


def build(m, n, seed):
    # stationary at rate 0, where each skip takes back the drift of the PERIOD frames before it
    period = (1 << LOG2_L) // m
    tone = Tone(Fraction(1, m) + Fraction(1, m * m * period), amplitude=0.1, phase=0.5)
    return bad_input_run(m, n, seed, [("tone stationary at PERIOD", tone, 12)])
