# ============================================================================
# loop_noise_same_level.py : noise after a weak tone of like derivative
# ============================================================================

from stimulus import load_case


# The setting of loop_noise_converged with the tone at 0.2 of full scale, which the skews converge on for TONE windows,
# and the same noise (0.22 of full scale rms, low-passed to 0.88 Nyquist) for NOISE windows. Tone and noise then have
# the same derivative exponent k, so the precision watch sees no deficit in k. Noise is a good signal, so the skews must
# stay converged on it. The mean rms distance of the last SPAN sets from the array's zero-mean skews may not exceed that
# of the set in effect when the noise starts, and no set of the noise phase may lie further from them than the
# uncorrected skews.
TONE = 12


def build(m, n, seed):
    return load_case("loop_noise_converged").noise_run(
        m, n, seed, amplitude=0.2, tone_windows=TONE, status=("STATE", "DIAG_CAUSE", "DIAG_DERIV", "DIAG_RESIDUE"))
