# ============================================================================
# loop_spur_reset.py : tones on the spurs from reset, then a sinusoid
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import Scenario, Sequence, SubAdcArray, Tone, coherent_frequency, loop_clocks

LOG2_L     = 10
MEASURED   = 1024
CHANGE     = 128
STATIONARY = 6
HALF       = 6
CLEAN      = 40
BANKS      = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")

# An array with skews only sees from reset a -20 dBFS tone stationary at PERIOD for STATIONARY windows, then a -20 dBFS
# tone that drifts by half a cycle per window at PERIOD for HALF windows, and then a -1 dBFS tone at 0.2966 fs for
# CLEAN windows. M*PERIOD is L at every M. No skew set of the run may lie further from the array's zero-mean skews than
# the uncorrected skews, and the offsets and gains stay within 1 LSB over the spur tones. After CLEAN windows of the
# clean tone the skews must lie within 0.25 of the error they had when it started and within 0.25 of the uncorrected
# error.


def build(m, n, seed):
    spurs = STATIONARY + HALF
    windows = spurs + CLEAN
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L), array=array)
    scenario.configure(log2_l=LOG2_L, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # near fs/M, stationary and then half-drifting at PERIOD, then the clean tone
    period = plan[0]["period"]
    stationary = Tone(Fraction(1, m) + Fraction(1, m * m * period), amplitude=0.1, phase=0.5)
    half = Tone(Fraction(1, m) + Fraction(3, 2 * m * m * period), amplitude=0.1, phase=2.0)
    clean = Tone(coherent_frequency(0.2966, MEASURED * m), amplitude=0.891, phase=0.4)
    scenario.play(Sequence(m, [(0, stationary),
                               (scenario.frame_clock(plan[STATIONARY]["start"] - CHANGE), half),
                               (scenario.frame_clock(plan[spurs]["start"] - CHANGE), clean)]))

    read_end = []
    for window in plan:
        scenario.read_window(window, names=BANKS, status=("STATE", "DIAG_CAUSE", "DIAG_DERIV", "DIAG_RESIDUE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last; window 0 holds every loop, so its set is all zero
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    truth = scenario.skew_truth()
    scenario.expect_property("spread", "no skew set further than with no correction", register="ACT_SKEW",
                             truth=truth, first=reads(0), last=reads(0, windows - 1), factor=1.0, statistic="max")
    scenario.expect_property("still", "offsets within 1 LSB on the spur tones", registers=["ACT_OFS"],
                             tolerance=1 << 6, **reads(0, spurs - 1))
    scenario.expect_property("still", "gains within 1 LSB on the spur tones", registers=["ACT_GAIN"],
                             tolerance=1 << (17 - n), **reads(0, spurs - 1))
    scenario.expect_property("converges", "the clean tone converges from the set it starts with", register="ACT_SKEW",
                             truth=truth, first=reads(spurs - 1), last=reads(windows - 1), ratio=0.25)
    scenario.expect_property("converges", "the clean tone converges from no correction", register="ACT_SKEW",
                             truth=truth, first=reads(0), last=reads(windows - 1), ratio=0.25)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
