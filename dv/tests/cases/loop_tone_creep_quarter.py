# ============================================================================
# loop_tone_creep_quarter.py : a full-scale tone creeping near fs/4
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


# The -1 dBFS creeping tone of loop_tone_creep_full placed at fs/4, which is k*fs/M with k = M/4 from M = 4 up and
# fs/(2M) at M = 2. It moves by 0.05 cycle per window start, L + 256 frames. M*PERIOD is L at every M, the setting of
# loop_tone_period.
CREEP = Fraction(1, 20)


def build(m, n, seed):
    run = load_case("loop_tone_period")
    drift = CREEP / (((1 << run.LOG2_L) + 256) * m)
    tone = Tone(Fraction(1, 4) + drift, amplitude=0.891, phase=0.5)
    return run.bad_input_run(m, n, seed, [("full-scale tone creeping 0.05 cycle per window near fs/4", tone, 12)])
