# ============================================================================
# loop_growth_snapshot.py : growth out of the noise takes no snapshot
# ============================================================================

import math

import numpy as np

from stimulus import STATUS_BITS, Scenario, SkewDrift, Tone, coherent_frequency, loop_clocks

WINDOWS  = 64
DRIFT    = 10
SIZE     = 0.0005
GROWTH   = 1.13
EMERGE   = DRIFT + math.ceil(math.log(4) / math.log(GROWTH))
SNAPSHOT = 1 << STATUS_BITS["SNAPSHOT"]

# Every supervisor and agreement field keeps its reset value. From window DRIFT on, the input skews run away by GROWTH
# per window, a little above the 1.125 that the rise run needs to order a rollback, and every drift window is
# accepted. Once the skews pass the edge of the store's range, the saturation run orders further rollbacks. WINDOWS
# leaves room for two rollbacks at every configuration, because at M = 2 the first comes only in window 55.
#
# The input skews step by SIZE, about the skew error that the converged loop keeps on this tone, so the first windows
# of the growth lie inside the residue noise. From window EMERGE, where the step has grown fourfold, the growth is
# taken to stand clearly out of it. From there to the end no window may take a snapshot, and every rollback, before
# and after the loop has caught up with the growth again, must return to the snapshot held at that window.


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.27, 1024 * m), amplitude=0.891, phase=2.1)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]

    # skews run away after convergence
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    scenario.play(SkewDrift(tone, m, scenario.frame_clock(plan[DRIFT]["start"] - 128), pattern, SIZE, growth=GROWTH,
                            step_clocks=step))
    status = ("STATUS", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT")
    for window in plan[:EMERGE]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[EMERGE:]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)

    # premise of the case
    drift_swap = scenario.frame_clock(plan[DRIFT]["swap"])
    held_swap = scenario.frame_clock(plan[EMERGE - 1]["swap"])
    emerge_swap = scenario.frame_clock(plan[EMERGE]["swap"])
    last_swap = scenario.frame_clock(plan[-1]["swap"])
    scenario.expect_property("field", "every drift window accepted", register="DIAG_CAUSE", mask=0x3F, value=0,
                             **{"from": drift_swap})
    scenario.expect_property("rises", "residue grows at least eightfold", register="DIAG_RESIDUE", factor=8,
                             first={"from": scenario.frame_clock(plan[DRIFT - 2]["swap"]), "to": drift_swap},
                             last={"from": last_swap, "to": last_swap + 400})

    # no snapshot once the growth is out of the noise
    scenario.expect_property("field", "no snapshot taken", register="STATUS", mask=SNAPSHOT, value=0,
                             **{"from": emerge_swap})
    scenario.expect_property("still", "snapshot held", registers=["SNAP_SKEW"], tolerance=0,
                             **{"from": held_swap})

    # every later rollback returns to it
    swaps = [scenario.frame_clock(window["swap"]) for window in plan[EMERGE - 1:]]
    scenario.expect_property("rollback", "every rollback returns to the snapshot", swaps=swaps, min_rollbacks=2,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"]])
    return scenario
