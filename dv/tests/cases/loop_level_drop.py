# ============================================================================
# loop_level_drop.py : a skew step after the tone drops by 13 dB
# ============================================================================

import numpy as np

from stimulus import Scenario, Sequence, SkewDrift, Tone, coherent_frequency, load_case, loop_clocks

LOG2_L   = 10
MEASURED = 1024
CHANGE   = 128
GOOD     = 8
LEAD     = 4
RECOVER  = 12
STEP_TS  = 0.002

# The array's skews, offsets and gains converge on a -1 dBFS tone at 0.2966 fs for GOOD windows. The same tone then
# drops to 0.2 of full scale, 13 dB down, and LEAD windows later the input skews step by STEP_TS, alternating in sign.
# A weaker clean tone is a good input, so the skews must follow the step to 0.25 of the error read before the first
# stepped window within RECOVER windows. The offsets and gains must keep converging after the drop, to 0.75 of their
# error at the drop by the last window. The margin above one half is for the gain loop at N = 10, which closes only
# about a third of its error over these windows when the tone keeps its level.


def build(m, n, seed):
    return step_run(m, n, seed)


def step_run(m, n, seed, step=STEP_TS, recover=RECOVER):
    """The run above with a step of the given size (Ts) and recover windows after it."""
    windows = GOOD + LEAD + recover
    clocks = loop_clocks(windows, log2_l=LOG2_L)
    scenario = Scenario(m, n, seed, clocks=clocks)
    scenario.configure(log2_l=LOG2_L, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # the tone, the same tone 13 dB down, then the stepped skews
    frequency = coherent_frequency(0.2966, MEASURED * m)
    pattern, stepped_truth = load_case("loop_tone_period").skew_step(scenario, step)
    step_window = GOOD + LEAD
    dropped = scenario.frame_clock(plan[GOOD]["start"] - CHANGE)
    stepped = scenario.frame_clock(plan[step_window]["start"] - CHANGE)
    signal = Sequence(m, [(0, Tone(frequency, amplitude=0.891, phase=0.4)),
                          (dropped, Tone(frequency, amplitude=0.2, phase=0.4))])
    scenario.play(SkewDrift(signal, m, stepped, pattern, step))

    read_end = []
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW", "ACT_OFS", "ACT_GAIN"),
                             status=("STATE", "DIAG_CAUSE", "DIAG_DERIV", "DIAG_RESIDUE"))
        read_end.append(scenario.ops[-1]["end"])

    # sets read after the swaps of windows first to last
    def reads(first, last=None):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[first if last is None else last]}

    truth = scenario.skew_truth()
    _, offset, gain = scenario.array.staged_values()
    scenario.expect_property("converges", "the tone converges first", register="ACT_SKEW", truth=truth,
                             first=reads(0), last=reads(GOOD - 1), ratio=0.25)
    scenario.expect_property("converges", "skews follow a step after the drop", register="ACT_SKEW",
                             truth=stepped_truth, first=reads(step_window - 1), last=reads(windows - 1), ratio=0.25)
    for name, values in (("ACT_OFS", offset), ("ACT_GAIN", gain)):
        target = (np.asarray(values, float) - np.mean(values)).tolist()
        scenario.expect_property("converges", f"{name} keeps converging after the drop", register=name,
                                 truth=target, first=reads(GOOD - 1), last=reads(windows - 1), ratio=0.75)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
