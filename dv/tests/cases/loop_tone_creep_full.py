# ============================================================================
# loop_tone_creep_full.py : a full-scale tone creeping near k*fs/M
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


# The creeping tone of loop_tone_creep at -1 dBFS, which keeps the derivative exponent of the sinusoid the loop
# converged on, so the precision watch cannot tell its windows by k.
CREEP = Fraction(1, 20)


def build(m, n, seed):
    run = load_case("loop_tone_period")
    length = 1 << run.LOG2_L
    period = length // m
    drift = CREEP / ((length + 256) * m)
    k = max(1, round(0.31 * m))
    tone = Tone(Fraction(k, m) + Fraction(k, m * m * period) + drift, amplitude=0.891, phase=0.5)
    return run.bad_input_run(m, n, seed, [("full-scale tone creeping 0.05 cycle per window", tone, 12)])
