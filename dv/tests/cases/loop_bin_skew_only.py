# ============================================================================
# loop_bin_skew_only.py : a tone at 3*fs/M with the skew loop alone
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import (FIRST_SAMPLE_FRAME, Scenario, Sequence, SubAdcArray, Tone, clog2, coherent_frequency,
                      loop_clocks)

LOG2_L   = 10
GOOD     = 20
BAD      = 20
SPAN     = 3
MEASURED = 1024
CHANGE   = 128
BANKS    = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")

# CTRL enables the skew loop and intervention only (0x9), and M*PERIOD is L/4 at every M (PERIOD 16 at M = 16). An
# array with skews only converges for GOOD windows on a -1 dBFS tone at 0.37 fs, and a -20 dBFS tone alone at 3*fs/M
# (6*fs/32 at M = 16), folded into the first Nyquist zone, follows from the gap of the last of them for BAD windows.
# The fold puts it at fs/4 at M = 4 and at fs/2 at M = 2. Over the bad windows no offset or gain entry may move by more
# than 1 LSB, and no set of skews may lie further from the array's skews than the furthest of the last SPAN converged
# sets (one per rate).


def build(m, n, seed):
    windows = GOOD + BAD
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L), array=array)
    scenario.shorten_windows(LOG2_L, log2_period=LOG2_L - clog2(m) - 2)
    last = scenario.enable_loops(intervention=True, offset=0, gain=0)
    if last["slverr"] or last["end"] >= scenario.frame_clock(FIRST_SAMPLE_FRAME):
        raise ValueError("settings refused or ending after frame 48")
    plan = scenario.windows()[:windows]

    sinusoid = Tone(coherent_frequency(0.37, MEASURED * m), amplitude=0.891, phase=0.7)
    bin_tone = Fraction(3, m) % 1
    tone = Tone(min(bin_tone, 1 - bin_tone), amplitude=0.1, phase=0.0)
    scenario.play(Sequence(m, [(0, sinusoid), (scenario.frame_clock(plan[GOOD]["start"] - CHANGE), tone)]))
    read_end = []
    for window in plan:
        scenario.read_window(window, names=BANKS, status=("DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    label = "tone at 3*fs/M"
    truth = scenario.skew_truth()
    scenario.expect_property("converges", "the sinusoid converges first", register="ACT_SKEW", truth=truth,
                             first=reads(0), last=reads(GOOD - 1), ratio=0.25)
    span = {"from": scenario.frame_clock(plan[GOOD - 1]["swap"]), "to": read_end[windows - 1]}
    scenario.expect_property("still", f"offsets within 1 LSB on the {label}", registers=["ACT_OFS"],
                             tolerance=1 << 6, **span)
    scenario.expect_property("still", f"gains within 1 LSB on the {label}", registers=["ACT_GAIN"],
                             tolerance=1 << (17 - n), **span)
    scenario.expect_property("spread", f"skews within their converged spread on the {label}", register="ACT_SKEW",
                             truth=truth, first=reads(GOOD - SPAN, GOOD - 1), last=reads(GOOD, windows - 1),
                             factor=1.0, statistic="max")
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.expect.update(bad_input=[{"label": label, "signal": tone.describe(), "windows": BAD}])
    return scenario
