# ============================================================================
# loop_tone_start.py : a tone at fs/16 starting mid-window after convergence
# ============================================================================

from fractions import Fraction

from stimulus import Tone, load_case


# The tone is at fs/16 at M = 16 and at fs/M at smaller M (k = 1 of k*fs/M, fs/2 at M = 2), where each sub-ADC sees
# a constant that only whole rotation cycles average out. It joins the sinusoid in the middle of the first bad
# window, so that window holds half the cycles of its rate, and stays for the bad run.
def build(m, n, seed):
    run = load_case("loop_tone_period")
    tone = Tone(Fraction(1, m), amplitude=0.1, phase=0.0)
    return run.bad_input_run(m, n, seed, [("tone at fs/M that starts mid-window", tone, 12)],
                             onset=(1 << run.LOG2_L) // 2, mixed=True)
