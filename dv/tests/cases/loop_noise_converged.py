# ============================================================================
# loop_noise_converged.py : wideband noise after a converged tone
# ============================================================================

import numpy as np

from stimulus import (FIRST_SAMPLE_FRAME, LowpassNoise, Scenario, Sequence, SubAdcArray, Tone, clog2,
                      coherent_frequency, loop_clocks)

LOG2_L   = 10
MEASURED = 1024
CHANGE   = 128
TONE     = 8
NOISE    = 20
SPAN     = 4

# An array with skews only converges on a -1 dBFS tone at 0.2966 fs for TONE windows, and noise low-passed to 0.88
# Nyquist at 0.22 of full scale rms follows from the gap of the last tone window for NOISE windows. M*PERIOD is L/4 at
# every M (PERIOD 16 at M = 16), GEAR_RUN is 2 and AGREE_SHIFT 3, and CTRL keeps its reset value. Noise is a good
# signal, so the skews must stay converged on it. The mean rms distance of the last SPAN sets from the array's
# zero-mean skews may not exceed that of the set in effect when the noise starts, and no set of the noise phase may lie
# further from them than the uncorrected skews (design review, row B2).


def build(m, n, seed):
    return noise_run(m, n, seed, amplitude=0.891, tone_windows=TONE, status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE"))


def noise_run(m, n, seed, amplitude, tone_windows, status, noise_rms=0.22):
    """The tone of the given amplitude for tone_windows windows, then NOISE windows of noise of the given rms, with the
    checks."""
    windows = tone_windows + NOISE
    clocks = loop_clocks(windows, log2_l=LOG2_L)
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=clocks, array=array)
    scenario.shorten_windows(LOG2_L, log2_period=LOG2_L - clog2(m) - 2)
    scenario.write("SUPV", GEAR_RUN=2)
    last = scenario.write("AGREE", AGREE_SHIFT=3)
    if last["end"] >= scenario.frame_clock(FIRST_SAMPLE_FRAME):
        raise ValueError("settings end after frame 48")
    plan = scenario.windows()[:windows]

    tone = Tone(coherent_frequency(0.2966, MEASURED * m), amplitude=amplitude, phase=0.4)
    noise = LowpassNoise(rms=noise_rms, band=0.88, seed=seed + 31, period=1 << max(19, (clocks * m).bit_length()))
    scenario.play(Sequence(m, [(0, tone), (scenario.frame_clock(plan[tone_windows]["start"] - CHANGE), noise)]))
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",), status=status)
    truth = scenario.skew_truth()

    # sets read after the swaps of windows first to last; window 0 holds every loop, so its set is all zero
    def after(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]),
                "to": scenario.frame_clock(plan[first if last is None else last]["swap"]) + 600}

    scenario.expect_property("converges", "the tone converges first", register="ACT_SKEW", truth=truth,
                             first=after(0), last=after(tone_windows - 1), ratio=0.25)
    scenario.expect_property("spread", "skew spread at the end of the noise at most that when the noise starts",
                             register="ACT_SKEW", truth=truth, first=after(tone_windows - 1),
                             last=after(windows - SPAN, windows - 1), factor=1.0)
    scenario.expect_property("spread", "no skew set on the noise further than with no correction",
                             register="ACT_SKEW", truth=truth, first=after(0), last=after(tone_windows, windows - 1),
                             factor=1.0, statistic="max")
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
