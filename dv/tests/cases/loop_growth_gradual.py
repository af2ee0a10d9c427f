# ============================================================================
# loop_growth_gradual.py : a residue that grows gradually rolls back
# ============================================================================

import numpy as np

from stimulus import STATUS_BITS, Scenario, SkewDrift, Tone, coherent_frequency, loop_clocks

WINDOWS  = 40
DRIFT    = 10
SIZE     = 0.0005
GROWTH   = 1.2
ROLLBACK = 1 << STATUS_BITS["ROLLBACK"]

# Every supervisor and agreement field keeps its reset value. From window DRIFT on, the input skews run away by GROWTH
# per window, which the agreement check lets through, so the residue grows in accepted windows whose skew updates are
# applied. REF follows at about half the residue and no window is a jump, yet a rollback is required.


def runaway(m, n, seed, windows, growth):
    """Scenario and window plan with the input skews running away from window DRIFT, and the premise checks."""
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows))
    tone = Tone(coherent_frequency(0.27, 1024 * m), amplitude=0.891, phase=2.1)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # skews run away after convergence
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    scenario.play(SkewDrift(tone, m, scenario.frame_clock(plan[DRIFT]["start"] - 128), pattern, SIZE, growth=growth,
                            step_clocks=step))

    # premise of the case
    drift_swap = scenario.frame_clock(plan[DRIFT]["swap"])
    last_swap = scenario.frame_clock(plan[-1]["swap"])
    scenario.expect_property("field", "every drift window accepted", register="DIAG_CAUSE", mask=0x3F, value=0,
                             **{"from": drift_swap})
    scenario.expect_property("rises", "residue grows at least eightfold", register="DIAG_RESIDUE", factor=8,
                             first={"from": scenario.frame_clock(plan[DRIFT - 2]["swap"]), "to": drift_swap},
                             last={"from": last_swap, "to": last_swap + 400})
    return scenario, plan


def build(m, n, seed):
    scenario, plan = runaway(m, n, seed, WINDOWS, GROWTH)
    names = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")
    for window in plan:
        scenario.read_window(window, names=names, status=("DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT"))
    scenario.read("STATUS")

    # rollback in status and counters
    last_swap = scenario.frame_clock(plan[-1]["swap"])
    swaps = [scenario.frame_clock(window["swap"]) for window in plan]
    scenario.expect_property("rollback", "gradual growth rolls back to the snapshot", swaps=swaps, min_rollbacks=1,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"], ["ACT_OFS", "SNAP_OFS"], ["ACT_GAIN", "SNAP_GAIN"]])
    scenario.expect_property("counter", "rollback counted", register="ROLLBACK_CNT", min=1, **{"from": last_swap})
    scenario.expect_property("field", "rollback reported", register="STATUS", mask=ROLLBACK, value=ROLLBACK)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    return scenario
