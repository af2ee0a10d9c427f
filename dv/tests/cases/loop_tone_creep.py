# ============================================================================
# loop_tone_creep.py : a tone creeping near fs/M after convergence
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


# The tone of loop_tone_period moved by 0.05 cycle per window start, L + 256 frames, so the bias of each window is
# turned by 0.05 cycle from that of the window before.
CREEP = Fraction(1, 20)


def build(m, n, seed):
    run = load_case("loop_tone_period")
    length = 1 << run.LOG2_L
    period = length // m
    drift = CREEP / ((length + 256) * m)
    tone = Tone(Fraction(1, m) + Fraction(1, m * m * period) + drift, amplitude=0.1, phase=0.5)
    return run.bad_input_run(m, n, seed, [("tone creeping 0.05 cycle per window", tone, 12)])
