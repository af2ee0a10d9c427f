# ============================================================================
# loop_starved_rate.py : every window of one rate rejected
# ============================================================================

import numpy as np

from stimulus import (STORE_FRACTION, Scenario, Sequence, Silence, SkewDrift, Tone, loop_clocks, project_skews,
                      skip_aligned_frequency)

QUIET     = 6
STARVED   = 1
ZERO      = 30
RESTORED  = 39
MOVED     = 48
MOVED_OUT = 2
STEP      = 54
WINDOWS   = 66
CHANGE    = 128
STEP_TS   = 0.002
CAUSE     = 0x04

# Silence rejects every window of the first QUIET, so every rate's miss count reaches HOLD_LIMIT and the first tone
# window is applied with both other rates left out. From then on silence fills exactly the measured frames of the rate
# STARVED windows, whose LOW_POWER rejection starves that rate, and the loops adapt on the other two after HOLD_LIMIT of
# its windows. HOLD_LIMIT 0 from window ZERO holds every loop on the starved rate's invalid entry, and HOLD_LIMIT 2 from
# RESTORED lets them go on. From window MOVED the starved rate measures again and rate MOVED_OUT is silenced instead,
# whose valid entry from before is left out after two misses. The input skews then step by STEP_TS in window STEP, and
# the loops follow the step on the two rates that measure.


def starved(window):
    index = window["index"]
    if index < QUIET:
        return True
    return window["rate"] == (STARVED if index < MOVED else MOVED_OUT)


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(skip_aligned_frequency(0.31), amplitude=0.891, phase=0.9)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]
    length = plan[0]["length"]

    # silence from before the first measured frame of a starved window to the gap after its last
    pattern = np.where(np.arange(m) % 2 == 0, 1.0, -1.0)
    stepped = SkewDrift(tone, m, scenario.frame_clock(plan[STEP]["start"] - CHANGE), pattern, STEP_TS)
    parts = [(0, Silence())]
    for window in plan[QUIET:]:
        if starved(window):
            parts.append((scenario.frame_clock(window["start"] - CHANGE), Silence()))
            parts.append((scenario.frame_clock(window["start"] + length + CHANGE), stepped))
        elif window["index"] == QUIET:
            parts.append((scenario.frame_clock(window["start"] - CHANGE), stepped))
    scenario.play(Sequence(m, parts))

    # HOLD_LIMIT written while the window before measures is sampled for the window named
    names = ("ACT_SKEW", "ACT_OFS", "ACT_GAIN")
    status = ("DIAG_CAUSE", "DIAG_RESIDUE", "REJECT_CNT")
    read_end = []
    for window in plan:
        if window["index"] in (ZERO - 1, RESTORED - 1):
            limit = 0 if window["index"] == ZERO - 1 else 2
            scenario.write("AGREE", clock=scenario.frame_clock(window["start"] + length // 2), HOLD_LIMIT=limit)
        scenario.read_window(window, names=names, status=status)
        read_end.append(scenario.ops[-1]["end"])
    scenario.read("ROLLBACK_CNT")

    def reads(first, last):
        return {"from": scenario.frame_clock(plan[first]["swap"]), "to": read_end[last]}

    # each window's own cause: LOW_POWER for a starved window, no hold past HOLD_LIMIT otherwise
    for window in plan:
        index = window["index"]
        if starved(window):
            scenario.expect_property("field", f"window {index} rejected", register="DIAG_CAUSE", mask=0x1C0 | CAUSE,
                                     value=CAUSE, **reads(index, index))
        elif index == QUIET:
            scenario.expect_property("field", f"window {index} applied with both other rates left out",
                                     register="DIAG_CAUSE", mask=0x1FF, value=0, **reads(index, index))
        elif ZERO <= index < RESTORED:
            scenario.expect_property("field", f"window {index} held at HOLD_LIMIT 0", register="DIAG_CAUSE",
                                     mask=0x1FF, value=0x1C0, **reads(index, index))
    rejected = sum(starved(window) for window in plan)
    scenario.expect_property("counter", "only the starved windows rejected", register="REJECT_CNT", min=rejected,
                             max=rejected, **reads(WINDOWS - 1, WINDOWS - 1))

    # the loops converge on the two rates that measure, stand still at HOLD_LIMIT 0 and follow the step
    truth = scenario.skew_truth()
    scenario.expect_property("converges", "skews converge with a starved rate", register="ACT_SKEW", truth=truth,
                             first=reads(QUIET - 1, QUIET - 1), last=reads(ZERO - 1, ZERO - 1), ratio=0.25)
    scenario.expect_property("still", "nothing moves at HOLD_LIMIT 0", registers=list(names), tolerance=0,
                             **reads(ZERO - 1, RESTORED - 1))
    step = np.round(pattern * STEP_TS * 2**STORE_FRACTION).astype(int)
    stepped_truth = project_skews([value + int(extra) for value, extra in zip(truth, step)], m)[0]
    scenario.expect_property("converges", "skews follow the step with a stale entry left out", register="ACT_SKEW",
                             truth=stepped_truth, first=reads(STEP - 1, STEP - 1), last=reads(WINDOWS - 1, WINDOWS - 1),
                             ratio=0.25)
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0)
    return scenario
