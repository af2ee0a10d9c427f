# ============================================================================
# loop_rollback.py : a run-away skew drift rolls back to the snapshot
# ============================================================================

import numpy as np

from stimulus import SkewDrift, Scenario, Tone, coherent_frequency, loop_clocks

WINDOWS = 16
DRIFT   = 8


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.27, 1024 * m), amplitude=0.891, phase=2.1)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    # REF still carries the first windows' residue when the drift starts, so two growth windows order the rollback
    scenario.write("SUPV", SNAP_RUN=2, ROLL_RUN=2)

    # the widest agreement, so the growing residue reaches the residue watch instead of being held
    scenario.write("AGREE", AGREE_SHIFT=15)
    plan = scenario.windows()[:WINDOWS]

    # from window DRIFT on the input skews run away faster than the loop follows, always the same way
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    scenario.play(SkewDrift(tone, m, scenario.frame_clock(plan[DRIFT]["start"] - 128), pattern, 0.0005, growth=3.0,
                            step_clocks=step))
    names = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")
    for window in plan:
        scenario.read_window(window, names=names, status=("ROLLBACK_CNT", "DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
    scenario.read("STATUS")

    swaps = [scenario.frame_clock(window["swap"]) for window in plan]
    scenario.expect_property("rollback", "rollback restores the snapshot bit-exact", swaps=swaps, min_rollbacks=1,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"], ["ACT_OFS", "SNAP_OFS"], ["ACT_GAIN", "SNAP_GAIN"]])
    scenario.expect_property("field", "rollback reported", register="STATUS", mask=1 << 10, value=1 << 10)
    # offset and gain banks are rounded from stores whose sums are kept exactly
    for name, tolerance in (("ACT_SKEW", 0), ("ACT_OFS", m // 2), ("ACT_GAIN", m // 2)):
        scenario.expect_property("sum", f"{name} sums to zero", register=name, value=0, tolerance=tolerance)
    return scenario
