# ============================================================================
# loop_growth_slow.py : slow skew growth is followed, the snapshot kept
# ============================================================================

import numpy as np

from stimulus import (STATUS_BITS, STORE_FRACTION, STORE_WIDTH, Scenario, SkewDrift, Tone, loop_clocks,
                      project_skews, skip_aligned_frequency)

DRIFT    = 24
EDGE     = 56
WINDOWS  = 68
SIZE     = 0.0006
GROWTH   = 1.05
SNAP_RUN = 15
GEAR_RUN = 15
BEYOND   = 0.14
INSIDE   = 4096
ROLLBACK = 1 << STATUS_BITS["ROLLBACK"]
SATURATE = 1 << STATUS_BITS["SATURATE"]
BANKS    = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")
SNAPS    = ("SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")

# After DRIFT windows of a skip-aligned tone the input skews move away by SIZE * (GROWTH^k - 1) in window DRIFT + k, a
# growth by GROWTH per window that starts from nothing, and the loops follow it. Once the growth stands out of the
# residue's noise, every window lies more than an eighth above REF with a consistent direction and completes no good
# run, so the snapshot keeps a bank from before the growth while the active bank travels with it. In the first windows
# the growth is still within the noise, where no rule tells it from a converged loop, so SNAP_RUN 15 asks for a good run
# longer than that onset. Every growth window also counts toward the gear, and at GEAR_RUN 1 each gear step halves the
# loop gain, so the residue outruns the growth and the rise run orders a rollback. GEAR_RUN 15 keeps the gear within
# one step of zero through the growth. The other supervisor and agreement fields keep their reset values, and up to
# window EDGE the skews stay far inside the store's range.
#
# Followed growth ends at the edge of the range. From window EDGE the input skews step out by BEYOND, past the range,
# and a host load puts the skews INSIDE store units within its edge, so every skew update saturates. ROLL_RUN held
# updates then order a rollback to the loaded snapshot.


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(skip_aligned_frequency(0.29), amplitude=0.891, phase=1.7)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("SUPV", SNAP_RUN=SNAP_RUN, GEAR_RUN=GEAR_RUN)
    plan = scenario.windows()[:WINDOWS]

    # two drifts from one clock, growing and constant, cancel at the start
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    step = plan[1]["start"] - plan[0]["start"]
    start = scenario.frame_clock(plan[DRIFT]["start"] - 128)
    growing = SkewDrift(tone, m, start, pattern, SIZE, growth=GROWTH, step_clocks=step)

    # skews past the range from the edge window on, and a load next to the edge at its decision
    edge = [int(value * ((1 << (STORE_WIDTH - 1)) - INSIDE)) for value in pattern]
    outside = SkewDrift(SkewDrift(growing, m, start, pattern, -SIZE), m,
                        scenario.frame_clock(plan[EDGE]["start"] - 128), pattern, BEYOND)
    scenario.play(outside)

    for window in plan[:DRIFT]:
        scenario.read_window(window, names=BANKS + SNAPS, status=("DIAG_CAUSE", "DIAG_RESIDUE"))
    scenario.clear_status("ROLLBACK")
    for window in plan[DRIFT:EDGE]:
        scenario.read_window(window, names=BANKS + SNAPS, status=("DIAG_CAUSE", "DIAG_RESIDUE", "ROLLBACK_CNT"))
    scenario.read("STATUS")
    scenario.host_load(clock=scenario.frame_clock(plan[EDGE]["start"] + 64), skew=edge)
    for window in plan[EDGE:]:
        scenario.read_window(window, names=BANKS + SNAPS, status=("DIAG_CAUSE", "ROLLBACK_CNT", "SAT_CNT"))
    scenario.read("STATUS")

    before = scenario.frame_clock(plan[DRIFT - 1]["swap"])
    before_reads = {"from": before, "to": before + 600}
    growth = {"from": scenario.frame_clock(plan[DRIFT]["swap"])}
    last_swap = scenario.frame_clock(plan[EDGE - 1]["swap"])
    last_reads = {"from": last_swap, "to": last_swap + 600}
    growth["to"] = last_reads["to"]

    # premise: every growth window is accepted, and the residue grows
    scenario.expect_property("field", "every growth window accepted", register="DIAG_CAUSE", mask=0x3F, value=0,
                             **growth)
    scenario.expect_property("rises", "residue grows at least fourfold", register="DIAG_RESIDUE", factor=4,
                             first={"from": scenario.frame_clock(plan[DRIFT - 4]["swap"]), "to": before},
                             last=last_reads)

    # followed without a rollback
    grown = np.round(pattern * SIZE * (GROWTH ** (EDGE - 1 - DRIFT) - 1) * 2**STORE_FRACTION).astype(int)
    truth = project_skews([value + int(extra) for value, extra in zip(scenario.skew_truth(), grown)], m)[0]
    scenario.expect_property("converges", "skews follow the growth", register="ACT_SKEW", truth=truth,
                             first=before_reads, last=last_reads, ratio=0.75)
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0, **growth)
    scenario.expect_property("field", "no rollback reported", register="STATUS", mask=ROLLBACK, value=0,
                             **last_reads)

    # the snapshot keeps a bank that was in effect before the growth
    for bank, snap in zip(BANKS, SNAPS):
        scenario.expect_property("member", f"{snap} holds a bank from before the growth", register=snap,
                                 reference=bank, reference_to=before_reads["to"], **growth)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)

    # at the edge the saturation run rolls back to the loaded snapshot
    loaded = scenario.frame_clock(plan[EDGE]["swap"])
    edge_reads = {"from": loaded}
    swaps = [scenario.frame_clock(window["swap"]) for window in plan[EDGE:]]
    scenario.expect_property("equals", "snapshot loaded next to the edge", register="SNAP_SKEW", values=edge,
                             what="loaded skews", **edge_reads)
    scenario.expect_property("rollback", "held updates roll back to the snapshot", swaps=swaps, min_rollbacks=2,
                             pairs=[["ACT_SKEW", "SNAP_SKEW"], ["ACT_OFS", "SNAP_OFS"], ["ACT_GAIN", "SNAP_GAIN"]])
    scenario.expect_property("counter", "held updates counted", register="SAT_CNT", min=4,
                             **{"from": scenario.frame_clock(plan[-1]["swap"])})
    scenario.expect_property("field", "saturation and rollback reported", register="STATUS",
                             mask=SATURATE | ROLLBACK, value=SATURATE | ROLLBACK, **edge_reads)
    return scenario
