# ============================================================================
# loop_bin_skew_only.py : a tone at 3*fs/M with the skew loop alone
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import (FIRST_SAMPLE_FRAME, Scenario, SubAdcArray, Tone, clog2, coherent_frequency, load_case,
                      loop_clocks)

LOG2_L   = 10
GOOD     = 20
BAD      = 20
MEASURED = 1024

# CTRL enables the skew loop and intervention only (0x9), and M*PERIOD is L/4 at every M (PERIOD 16 at M = 16). An
# array with skews only converges for GOOD windows on a -1 dBFS tone at 0.37 fs, and a -20 dBFS tone alone at 3*fs/M
# (6*fs/32 at M = 16), folded into the first Nyquist zone, follows from the gap of the last of them for BAD windows.
# The fold puts it at fs/4 at M = 4 and at fs/2 at M = 2. Over the bad windows no offset or gain entry may move by more
# than 1 LSB, and no set of skews may lie further from the array's skews than the furthest of the last three converged
# sets (one per rate), judged as in loop_stationary_late.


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
    return load_case("loop_stationary_late").judge_late(scenario, plan, GOOD, sinusoid, tone, "tone at 3*fs/M")
