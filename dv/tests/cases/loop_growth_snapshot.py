# ============================================================================
# loop_growth_snapshot.py : growth out of the noise takes no snapshot
# ============================================================================

import math

from stimulus import STATUS_BITS, load_case

WINDOWS  = 64
GROWTH   = 1.13
SNAPSHOT = 1 << STATUS_BITS["SNAPSHOT"]

# Every supervisor and agreement field keeps its reset value. From window DRIFT on, the input skews run away by GROWTH
# per window, a little above the 1.125 that the rise run needs to order a rollback, and every drift window is
# accepted. Once the skews pass the edge of the store's range, the saturation run orders further rollbacks. WINDOWS
# leaves room for two rollbacks at every configuration, because at M = 2 the first comes only in window 55.
#
# The input skews step by SIZE, about the skew error that the converged loop keeps on this tone, so the first windows
# of the growth lie inside the residue noise. From window emerge, where the step has grown fourfold, the growth is
# taken to stand clearly out of it. From there to the end no window may take a snapshot, and every rollback, before
# and after the loop has caught up with the growth again, must return to the snapshot held at that window.


def build(m, n, seed):
    return held_through_growth(m, n, seed, WINDOWS, GROWTH, min_rollbacks=2)


def held_through_growth(m, n, seed, windows, rate, min_rollbacks):
    growth = load_case("loop_growth_gradual")
    scenario, plan = growth.runaway(m, n, seed, windows, rate)
    emerge = growth.DRIFT + math.ceil(math.log(4) / math.log(rate))

    status = ("STATUS", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT")
    for window in plan[:emerge]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[emerge:]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)

    # no snapshot once the growth is out of the noise
    held_swap = scenario.frame_clock(plan[emerge - 1]["swap"])
    emerge_swap = scenario.frame_clock(plan[emerge]["swap"])
    scenario.expect_property("field", "no snapshot taken", register="STATUS", mask=SNAPSHOT, value=0,
                             **{"from": emerge_swap})
    scenario.expect_property("still", "snapshot held", registers=["SNAP_SKEW"], tolerance=0,
                             **{"from": held_swap})

    # every later rollback returns to it
    swaps = [scenario.frame_clock(window["swap"]) for window in plan[emerge - 1:]]
    scenario.expect_property("rollback", "every rollback returns to the snapshot", swaps=swaps,
                             min_rollbacks=min_rollbacks,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"]])
    return scenario
