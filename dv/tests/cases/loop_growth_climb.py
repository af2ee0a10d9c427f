# ============================================================================
# loop_growth_climb.py : growth between the climb and rise thresholds
# ============================================================================

import math

from stimulus import STATUS_BITS, load_case

WINDOWS  = 140
GROWTH   = 1.06
SNAPSHOT = 1 << STATUS_BITS["SNAPSHOT"]

# Every supervisor and agreement field keeps its reset value. From window DRIFT of loop_growth_gradual on, the input
# skews run away by GROWTH per window, between the growth that climbs (about 1.03) and the growth that rises
# (1.125), so no window rises by half of REF on its own. At M = 2 the raised gear still makes the rise run order a
# rollback, and the snapshot guard that follows sees climb windows only, which it does not count, so it stays on while
# the growth goes on. WINDOWS runs the skews past the store's range and far beyond, where the residue falls again.
# From window emerge, where the step has grown fourfold, no window may take a snapshot, and every rollback must
# return to the snapshot held at that window.


def build(m, n, seed):
    growth = load_case("loop_growth_gradual")
    scenario, plan = growth.runaway(m, n, seed, WINDOWS, GROWTH)
    emerge = growth.DRIFT + math.ceil(math.log(4) / math.log(GROWTH))

    status = ("STATUS", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT")
    for window in plan[:emerge]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[emerge:]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)

    held_swap = scenario.frame_clock(plan[emerge - 1]["swap"])
    emerge_swap = scenario.frame_clock(plan[emerge]["swap"])
    scenario.expect_property("field", "no snapshot taken", register="STATUS", mask=SNAPSHOT, value=0,
                             **{"from": emerge_swap})
    scenario.expect_property("still", "snapshot held", registers=["SNAP_SKEW"], tolerance=0,
                             **{"from": held_swap})
    swaps = [scenario.frame_clock(window["swap"]) for window in plan[emerge - 1:]]
    scenario.expect_property("rollback", "every rollback returns to the snapshot", swaps=swaps, min_rollbacks=1,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"]])
    return scenario
