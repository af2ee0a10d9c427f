# ============================================================================
# loop_growth_climb.py : growth between the climb and rise thresholds
# ============================================================================

from stimulus import load_case

WINDOWS  = 140
GROWTH   = 1.06

# Every supervisor and agreement field keeps its reset value. From window DRIFT of loop_growth_gradual on, the input
# skews run away by GROWTH per window, between the growth that climbs (about 1.03) and the growth that rises
# (1.125), so no window rises by half of REF on its own. At M = 2 the raised gear still makes the rise run order a
# rollback, and the snapshot guard that follows sees climb windows only, which it does not count, so it stays on while
# the growth goes on. WINDOWS runs the skews past the store's range and far beyond, where the residue falls again.
# From window emerge, where the step has grown fourfold, no window may take a snapshot, and every rollback must
# return to the snapshot held at that window.


def build(m, n, seed):
    return load_case("loop_growth_snapshot").held_through_growth(m, n, seed, WINDOWS, GROWTH, min_rollbacks=1)
