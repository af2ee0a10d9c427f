# ============================================================================
# loop_noise_small_step.py : a small skew step after noise
# ============================================================================

from stimulus import load_case


# The run of loop_noise_then_step with a step of 0.001 Ts, alternating in sign, and RECOVER windows of the tone after
# the noise, the 40 cycles of the settling target. The skews must follow the step to 0.25 of the error read before the
# first stepped window.
STEP_TS = 0.001
RECOVER = 40


def build(m, n, seed):
    return load_case("loop_noise_then_step").step_run(m, n, seed, step=STEP_TS, recover=RECOVER)
