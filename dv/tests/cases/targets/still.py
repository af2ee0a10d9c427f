# ============================================================================
# still.py : 50 silent and 50 clipped windows of 2^13 frames
# ============================================================================

from stimulus import load_case

LOG2_L = 13


def build(m, n, seed):
    """The CI case loop_still_long at the full window length."""
    module = load_case("loop_still_long")
    return module.still_run(m, n, seed, log2_l=LOG2_L)
