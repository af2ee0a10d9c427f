# ============================================================================
# loop_tone_bins.py : tones exactly at k*fs/M after convergence
# ============================================================================

import math
from fractions import Fraction

from stimulus import Tone, load_case


# k = 1, then the largest k with k*fs/M inside 0.88 Nyquist. At M = 2 and 4 there is none other than k = 1
# (fs/2 at M = 2), which then plays in both runs.
def build(m, n, seed):
    run = load_case("loop_tone_period")
    edge = max(1, math.floor(0.44 * m))
    phases = [(f"tone at {k}*fs/M (run {number})", Tone(Fraction(k, m), amplitude=0.1, phase=0.0), 6)
              for number, k in enumerate((1, edge), 1)]
    return run.bad_input_run(m, n, seed, phases)
