# ============================================================================
# loop_rollback_drift.py : growth rolled back, then a slow drift followed
# ============================================================================

import math

import numpy as np

from stimulus import (STATUS_BITS, STORE_FRACTION, Scenario, SkewDrift, Tone, coherent_frequency, loop_clocks,
                      project_skews)

WINDOWS   = 85
DRIFT     = 10
SIZE      = 0.0005
GROWTH    = 1.2
STOP      = 27
SLOPE     = 0.0005
GUARD     = 8
REF_SHIFT = 2
SNAP_RUN  = 4
SNAPSHOT  = 1 << STATUS_BITS["SNAPSHOT"]

# Every supervisor and agreement field keeps its reset value. From window DRIFT on, the input skews run away by
# GROWTH per window, as in loop_growth_gradual, and the rise run orders a rollback by window 35 at every
# configuration. The growth stops at step STOP, in window DRIFT + STOP, where the skews have moved by about 0.07 Ts,
# and from there they drift on by SLOPE of that offset per window, a real change that the loop has to follow.
#
# From window emerge, where the step has grown eightfold, to the end of the growth no window may take a snapshot,
# the windows after the rollback included. After the rollback the snapshot guard allows a snapshot once REF is back
# within twice the level held with the snapshot, and at the latest with the first good run after GUARD << REF_SHIFT
# counted windows. The last windows of the growth climb and do not count, but every applied window after the growth
# is good here, so the next snapshot comes within (GUARD << REF_SHIFT) + SNAP_RUN applied windows of its end.


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.27, 1024 * m), amplitude=0.891, phase=2.1)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]

    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    drift = SkewDrift(tone, m, scenario.frame_clock(plan[DRIFT]["start"] - 128), pattern, SIZE, growth=GROWTH,
                      step_clocks=step, stop=STOP, slope=SLOPE)
    scenario.play(drift)

    emerge = DRIFT + math.ceil(math.log(8) / math.log(GROWTH))
    end = DRIFT + STOP
    status = ("STATUS", "DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT")
    for window in plan[:emerge]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[emerge:end + 1]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)
    scenario.clear_status("SNAPSHOT")
    for window in plan[end + 1:]:
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=status)

    # premise: every drift window accepted, a rollback before the growth ends
    swap = {number: scenario.frame_clock(window["swap"]) for number, window in enumerate(plan)}
    scenario.expect_property("field", "every drift window accepted", register="DIAG_CAUSE", mask=0x3F, value=0,
                             **{"from": swap[DRIFT]})
    scenario.expect_property("counter", "rollback during the growth", register="ROLLBACK_CNT", min=1,
                             **{"from": swap[end], "to": swap[end + 1] - 1})

    # no snapshot while the growth goes on, before the rollback or after it
    scenario.expect_property("field", "no snapshot taken in the growth", register="STATUS", mask=SNAPSHOT, value=0,
                             **{"from": swap[emerge], "to": swap[end + 1] - 1})
    scenario.expect_property("still", "snapshot held through the growth", registers=["SNAP_SKEW"], tolerance=0,
                             **{"from": swap[emerge - 1], "to": swap[end + 1] - 1})
    scenario.expect_property("rollback", "the rollback returns to the held snapshot", swaps=list(swap.values()),
                             min_rollbacks=1, pairs=[["ACT_SKEW", "SNAP_SKEW"]])

    # a snapshot again within the guard's bound, while the loop follows the drift
    scenario.expect_property("resnapshot", "snapshot again within the guard and one good run",
                             swaps=list(swap.values()), start=end, applied=(GUARD << REF_SHIFT) + SNAP_RUN)
    scenario.expect_property("field", "snapshot taken in the drift", register="STATUS", mask=SNAPSHOT,
                             value=SNAPSHOT, **{"from": swap[WINDOWS - 1]})
    offset = np.round(pattern * drift.amount(WINDOWS - 1 - DRIFT) * 2**STORE_FRACTION).astype(int)
    truth = project_skews([value + int(extra) for value, extra in zip(scenario.skew_truth(), offset)], m)[0]
    scenario.expect_property("converges", "skews follow the drift", register="ACT_SKEW", truth=truth,
                             first={"from": swap[end], "to": swap[end + 1] - 1},
                             last={"from": swap[WINDOWS - 1]}, ratio=0.1)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
