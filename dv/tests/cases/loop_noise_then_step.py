# ============================================================================
# loop_noise_then_step.py : a skew step after noise has raised the gear
# ============================================================================

import numpy as np

from stimulus import (LowpassNoise, Scenario, Sequence, SkewDrift, SubAdcArray, Tone, coherent_frequency, load_case,
                      loop_clocks)

LOG2_L   = 10
MEASURED = 1024
CHANGE   = 128
TONE     = 8
NOISE    = 6
RECOVER  = 12
STEP_TS  = 0.002

# An array with skews only converges on a -1 dBFS tone at 0.2966 fs for TONE windows. Noise low-passed to 0.88 Nyquist
# at 0.22 of full scale rms then plays for NOISE windows, which raises the gear, and the tone returns for RECOVER
# windows with the input skews stepped by STEP_TS, alternating in sign, from the second of them. The step is a real
# change of the part, so the skews must follow it as they would with no noise before it, to 0.25 of the error read
# before the first stepped window.


def build(m, n, seed):
    return step_run(m, n, seed)


def step_run(m, n, seed, step=STEP_TS, recover=RECOVER, noise_windows=NOISE):
    """The run above with a step of the given size (Ts), noise_windows of noise and recover windows of the tone after
    it."""
    windows = TONE + noise_windows + recover
    clocks = loop_clocks(windows, log2_l=LOG2_L)
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=clocks, array=array)
    scenario.configure(log2_l=LOG2_L, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # tone, noise, then the tone again with the stepped skews
    tone = Tone(coherent_frequency(0.2966, MEASURED * m), amplitude=0.891, phase=0.4)
    noise = LowpassNoise(rms=0.22, band=0.88, seed=seed + 31, period=1 << max(19, (clocks * m).bit_length()))
    back = TONE + noise_windows
    pattern, stepped_truth = load_case("loop_tone_period").skew_step(scenario, step)
    stepped = scenario.frame_clock(plan[back + 1]["start"] - CHANGE)
    scenario.play(SkewDrift(Sequence(m, [(0, tone),
                                         (scenario.frame_clock(plan[TONE]["start"] - CHANGE), noise),
                                         (scenario.frame_clock(plan[back]["start"] - CHANGE), tone)]),
                            m, stepped, pattern, step))

    read_end = []
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",), status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    truth = scenario.skew_truth()
    scenario.expect_property("converges", "the tone converges first", register="ACT_SKEW", truth=truth,
                             first=reads(0), last=reads(TONE - 1), ratio=0.25)
    scenario.expect_property("converges", "skews follow a step after the noise", register="ACT_SKEW",
                             truth=stepped_truth, first=reads(back), last=reads(windows - 1), ratio=0.25)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
