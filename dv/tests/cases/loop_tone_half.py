# ============================================================================
# loop_tone_half.py : a tone half-drifting at PERIOD after convergence
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


def build(m, n, seed):
    # +1/2 cycle per window at PERIOD and -1/2 at PERIOD/2, the tone that defeats two periods
    run = load_case("loop_tone_period")
    period = (1 << run.LOG2_L) // m
    tone = Tone(Fraction(1, m) + Fraction(3, 2 * m * m * period), amplitude=0.1, phase=2.0)
    return run.bad_input_run(m, n, seed, [("tone half-drifting at PERIOD", tone, 12)])
