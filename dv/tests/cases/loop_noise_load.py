# ============================================================================
# loop_noise_load.py : a host load of the part's skews during noise
# ============================================================================

import numpy as np

from stimulus import LowpassNoise, Scenario, Sequence, SubAdcArray, Tone, clog2, coherent_frequency, loop_clocks

LOG2_L   = 10
MEASURED = 1024
CHANGE   = 128
TONE     = 8
NOISE    = 20
LOAD     = 12

# The setting of loop_noise_converged, with a host load of the array's own zero-mean skews in noise window LOAD. The
# load restarts the supervisor in the middle of the noise. Noise is a good signal, so no set of skews after the load
# may lie further from the array's skews than the uncorrected skews.


def build(m, n, seed):
    windows = TONE + NOISE
    clocks = loop_clocks(windows, log2_l=LOG2_L)
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=clocks, array=array)
    scenario.shorten_windows(LOG2_L, log2_period=LOG2_L - clog2(m) - 2)
    scenario.write("SUPV", GEAR_RUN=2)
    scenario.write("AGREE", AGREE_SHIFT=3)
    plan = scenario.windows()[:windows]

    # the tone, then noise, with the load in the middle of the noise
    tone = Tone(coherent_frequency(0.2966, MEASURED * m), amplitude=0.891, phase=0.4)
    noise = LowpassNoise(rms=0.22, band=0.88, seed=seed + 31, period=1 << max(19, (clocks * m).bit_length()))
    scenario.play(Sequence(m, [(0, tone), (scenario.frame_clock(plan[TONE]["start"] - CHANGE), noise)]))
    truth = scenario.skew_truth()
    for number, window in enumerate(plan):
        if number == LOAD:
            scenario.host_load(clock=scenario.frame_clock(window["start"] + 64), skew=[int(v) for v in truth])
        scenario.read_window(window, names=("ACT_SKEW",), status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE"))

    # sets read after the swaps of windows first to last; window 0 holds every loop, so its set is all zero
    def after(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]),
                "to": scenario.frame_clock(plan[first if last is None else last]["swap"]) + 600}

    scenario.expect_property("spread", "no skew set after the load further than with no correction",
                             register="ACT_SKEW", truth=truth, first=after(0), last=after(LOAD + 1, windows - 1),
                             factor=1.0, statistic="max")
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
