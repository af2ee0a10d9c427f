# ============================================================================
# loop_noise_long_step.py : a skew step after a long run of noise
# ============================================================================

from stimulus import load_case


# loop_noise_then_step with 24 windows of noise, long enough for KREF to fall below the tone's exponent while the
# noise plays, and 16 windows of the stepped tone after it.
def build(m, n, seed):
    return load_case("loop_noise_then_step").step_run(m, n, seed, recover=16, noise_windows=24)
