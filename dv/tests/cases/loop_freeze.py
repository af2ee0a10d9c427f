# ============================================================================
# loop_freeze.py : snapshot, freeze, residue rise and a load under freeze
# ============================================================================

import numpy as np

from stimulus import SkewDrift, Scenario, Tone, loop_clocks, project_skews, skip_aligned_frequency

WINDOWS = 14
FROZEN  = 8
STEP    = 9
LOAD    = 11
STEP_TS = 0.008


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))

    # The tone sits on a skip-aligned frequency, so the broken pairs leave no bias and the residue before freeze falls
    # to the convergence error. A step of 0.008 Ts then raises the residue 25 to 90 times, and still about 7 times with
    # the window-to-window bias of a tone that the skips do not line up with.
    tone = Tone(skip_aligned_frequency(0.33), amplitude=0.891, phase=0.4)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("SUPV", SNAP_RUN=2)

    # the widest agreement, so the skew step would reach the residue watch if the loop were not frozen
    scenario.write("AGREE", AGREE_SHIFT=15)
    plan = scenario.windows()[:WINDOWS]

    # the input skews step away while the loop is frozen
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    scenario.play(SkewDrift(tone, m, scenario.frame_clock(plan[STEP]["start"] - 128), pattern, STEP_TS))

    # FREEZE written while window FROZEN - 1 measures is sampled for window FROZEN
    names = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN", "SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")
    for window in plan[:FROZEN - 1]:
        scenario.read_window(window, names=names)
    scenario.write("CTRL", clock=scenario.frame_clock(plan[FROZEN - 1]["start"] + 100), FREEZE=1)
    for window in plan[FROZEN - 1:LOAD]:
        scenario.read_window(window, names=names)

    # a load under freeze is carried out at the decision of window LOAD
    staged = scenario.skew_truth()
    scenario.host_load(clock=scenario.frame_clock(plan[LOAD]["start"] + 64), skew=staged, offset=[0] * m,
                       gain=[0] * m)
    for window in plan[LOAD:]:
        scenario.read_window(window, names=names)
    scenario.read("STATUS")
    scenario.read("ROLLBACK_CNT")

    frozen_from = scenario.frame_clock(plan[FROZEN - 1]["swap"])
    load_swap = scenario.frame_clock(plan[LOAD]["swap"])
    scenario.expect_property("still", "nothing moves under freeze", registers=list(names), tolerance=0,
                             **{"from": frozen_from, "to": load_swap - 1})
    scenario.expect_property("field", "snapshot taken before freeze", register="STATUS", mask=1 << 11,
                             value=1 << 11, **{"from": frozen_from})
    scenario.expect_property("rises", "residue rises under freeze", register="DIAG_RESIDUE", factor=4,
                             first={"from": frozen_from, "to": scenario.frame_clock(plan[STEP]["start"])},
                             last={"from": scenario.frame_clock(plan[STEP]["swap"]), "to": load_swap})
    projected = project_skews(staged, m)[0]
    for name in ("ACT_SKEW", "SNAP_SKEW"):
        scenario.expect_property("equals", f"{name} loaded under freeze", register=name, values=projected,
                                 what="projected staged skews", **{"from": load_swap})
    scenario.expect_property("still", "nothing moves after the load", registers=list(names), tolerance=0,
                             **{"from": load_swap})
    scenario.expect_property("field", "load done", register="STATUS", mask=1 << 8, value=1 << 8,
                             **{"from": load_swap})
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0)
    return scenario
