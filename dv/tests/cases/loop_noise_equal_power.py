# ============================================================================
# loop_noise_equal_power.py : noise of the same power after a tone
# ============================================================================

from stimulus import load_case


# The setting of loop_noise_converged with a tone at 0.4 of full scale and noise at 0.3 of full scale rms, the same
# power, as when a carrier gives way to wideband traffic. The noise's derivative exponent lies one below the tone's.
# Noise is a good signal, so the skews must stay converged on it.
def build(m, n, seed):
    return load_case("loop_noise_converged").noise_run(
        m, n, seed, amplitude=0.4, tone_windows=8, status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE"), noise_rms=0.3)
