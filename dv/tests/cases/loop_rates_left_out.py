# ============================================================================
# loop_rates_left_out.py : a tone below fs/M that can starve every rate
# ============================================================================

from fractions import Fraction

from stimulus import Tone, clog2, load_case


# The run of loop_stationary_late with its -20 dBFS tone at fs/M - fs/(M^2*PERIOD). At M = 2 that is fs/2 -
# fs/2048 (0.4995117 fs at PERIOD 512), the alias of the tone of loop_stationary_late, stationary at PERIOD. Where
# it leaves S <= 0 at every rate, windows are rejected until both other rates of an accepted window are left out at
# HOLD_LIMIT, and that window is compared with nothing. At M >= 4 the tone is stationary at none of the three periods.
def build(m, n, seed):
    run = load_case("loop_stationary_late")
    period = 1 << (run.LOG2_L - clog2(m))
    tone = Tone(Fraction(1, m) - Fraction(1, m * m * period), amplitude=0.1, phase=0.5)
    return run.late_run(m, n, seed, tone, "tone below fs/M")
