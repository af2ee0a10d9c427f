# ============================================================================
# loop_stationary_late.py : a tone stationary at PERIOD after a long convergence
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import (FIRST_SAMPLE_FRAME, Scenario, Sequence, SubAdcArray, Tone, clog2, coherent_frequency,
                      loop_clocks)

LOG2_L   = 10
GOOD     = 15
BAD      = 12
SPAN     = 3
MEASURED = 1024
CHANGE   = 128
BANKS    = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")

# An array with skews only converges for GOOD windows on a -1 dBFS tone at 0.2966 fs, which is not skip-aligned, and a
# -20 dBFS tone alone follows from the gap of the last of them for BAD windows. Only LOG2_L and LOG2_PERIOD are
# written, M*PERIOD being L at every M (PERIOD 64 at M = 16 and 512 at M = 2), so AGREE_SHIFT and HOLD_LIMIT keep
# their reset values. Over the bad windows no offset or gain entry may move by more than 1 LSB, and no set of skews may
# lie further from the array's skews than the furthest of the last SPAN converged sets (one per rate).


def late_run(m, n, seed, bad_tone, label):
    windows = GOOD + BAD
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L), array=array)
    _, last = scenario.shorten_windows(LOG2_L, log2_period=LOG2_L - clog2(m))
    if last["end"] >= scenario.frame_clock(FIRST_SAMPLE_FRAME):
        raise ValueError("settings end after frame 48")
    plan = scenario.windows()[:windows]

    sinusoid = Tone(coherent_frequency(0.2966, MEASURED * m), amplitude=0.891, phase=1.3)
    return judge_late(scenario, plan, GOOD, sinusoid, bad_tone, label)


def judge_late(scenario, plan, good, sinusoid, bad_tone, label):
    """Plays the bad tone from the gap of window good - 1 and judges the windows that follow it."""
    m, n = scenario.m, scenario.n
    windows = len(plan)
    scenario.play(Sequence(m, [(0, sinusoid), (scenario.frame_clock(plan[good]["start"] - CHANGE), bad_tone)]))
    read_end = []
    for window in plan:
        scenario.read_window(window, names=BANKS, status=("DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    truth = scenario.skew_truth()
    scenario.expect_property("converges", "the sinusoid converges first", register="ACT_SKEW", truth=truth,
                             first=reads(0), last=reads(good - 1), ratio=0.25)
    span = {"from": scenario.frame_clock(plan[good - 1]["swap"]), "to": read_end[windows - 1]}
    scenario.expect_property("still", f"offsets within 1 LSB on the {label}", registers=["ACT_OFS"],
                             tolerance=1 << 6, **span)
    scenario.expect_property("still", f"gains within 1 LSB on the {label}", registers=["ACT_GAIN"],
                             tolerance=1 << (17 - n), **span)
    scenario.expect_property("spread", f"skews within their converged spread on the {label}", register="ACT_SKEW",
                             truth=truth, first=reads(good - SPAN, good - 1), last=reads(good, windows - 1),
                             factor=1.0, statistic="max")
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.expect.update(bad_input=[{"label": label, "signal": bad_tone.describe(), "windows": windows - good}])
    return scenario


def build(m, n, seed):
    # fs/M + fs/(M^2*PERIOD), which each skip at PERIOD takes back (design review, row B4); at M = 2 it lies
    # fs/2048 above Nyquist
    period = 1 << (LOG2_L - clog2(m))
    tone = Tone(Fraction(1, m) + Fraction(1, m * m * period), amplitude=0.1, phase=0.5)
    return late_run(m, n, seed, tone, "tone stationary at PERIOD")
