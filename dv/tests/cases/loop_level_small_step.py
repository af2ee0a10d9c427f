# ============================================================================
# loop_level_small_step.py : a small skew step after a 13 dB drop
# ============================================================================

from stimulus import load_case


# The run of loop_level_drop with a step of 0.001 Ts, alternating in sign, and RECOVER windows from the first stepped
# window, the 40 cycles of the settling target. The skews must follow the step to 0.25 of the error read before the
# first stepped window, and the offsets and gains keep converging after the drop as in loop_level_drop.
STEP_TS = 0.001
RECOVER = 40


def build(m, n, seed):
    return load_case("loop_level_drop").step_run(m, n, seed, step=STEP_TS, recover=RECOVER)
