# ============================================================================
# loop_tone_midbins.py : tones exactly at k*fs/(2M) after convergence
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


# k = 1, then the largest odd k with k*fs/(2M) inside 0.88 Nyquist (k = 1 again at M = 2). loop_spur_tone covers
# one full-scale tone of this kind from reset.
def build(m, n, seed):
    run = load_case("loop_tone_period")
    edge = max(k for k in range(1, 2 * m, 2) if k <= 0.88 * m)
    phases = [(f"tone at {k}*fs/(2M) (run {number})", Tone(Fraction(k, 2 * m), amplitude=0.1, phase=0.45), 6)
              for number, k in enumerate((1, edge), 1)]
    return run.bad_input_run(m, n, seed, phases)
