# ============================================================================
# clip_early_rail.py : clip count decided by early-terminated rail words
# ============================================================================

from fractions import Fraction
from math import pi

import numpy as np

from stimulus import Scenario, Sequence, Tone, group_delay, loop_clocks

LOG2_L = 10
WINDOWS = 6
CHANGE = 128


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    length = 1 << LOG2_L
    total = m * length

    # Every sample sits at a rail, as in clip_long_window, so a window counts M*L clipped samples only when the
    # early-terminated words at the positive rail, which arrive with their unresolved bits at zero, are counted.
    k = min(range(1, 2 * m, 2), key=lambda odd: abs(odd - 0.75 * m))
    tone = Tone(Fraction(k, 2 * m), amplitude=100.0, phase=pi / (2 * m))
    scenario.play(tone)
    scenario.configure(log2_l=LOG2_L, intervention=True, loops=True)
    scenario.write("REJECT", PWR_MIN_EXP=0, DEXP_MIN=0, DEXP_MAX=63)

    # CLIP_MAX alternates between one below the count and the count itself, so every rate sees both
    limits = [total - 1 if index % 2 == 0 else total for index in range(WINDOWS)]
    scenario.write("CLIP_MAX", limits[0])
    plan = scenario.windows()[:WINDOWS]
    for window in plan:
        index = window["index"]
        if index + 1 < WINDOWS:
            scenario.write("CLIP_MAX", limits[index + 1], clock=scenario.frame_clock(window["start"] + 100))
        scenario.read_window(window, names=(), status=("DIAG_CAUSE", "REJECT_CNT", "STATUS"))

    # The tone's period divides every skip period, so at M = 2 the one early-terminated word of every skip in a
    # window sits at the same rail. The tone is inverted from the gap before each window where that is the
    # negative rail.
    inverted = [window for window, (_, raised) in zip(plan, rail_words(scenario, plan)) if raised == 0]
    if inverted:
        opposite = Tone(tone.freq, amplitude=tone.amplitude, phase=tone.phase + pi)
        parts = [(0, tone)]
        for window in plan[1:]:
            chosen = opposite if window in inverted else tone
            parts.append((scenario.frame_clock(window["start"] - CHANGE), chosen))
        if plan[0] in inverted:
            parts[0] = (0, opposite)
        scenario.play(Sequence(m, parts))

    # the premise, from the lane words: every measured sample at a rail and early-terminated words at the
    # positive rail in every window, so a count of full conversions alone stays under CLIP_MAX
    rails = rail_words(scenario, plan)
    for window, (at_rail, raised) in zip(plan, rails):
        if at_rail != total or raised == 0:
            raise ValueError(f"window {window['index']}: {at_rail} of {total} words at a rail, {raised} of them "
                             "early-terminated at the positive rail")

    # a rejected window holds no loop, and an accepted one may hold any
    rejected = 0
    for window, limit in zip(plan, limits):
        index = window["index"]
        swap = scenario.frame_clock(window["swap"])
        span = {"from": swap, "to": swap + 400}
        over = total > limit
        rejected += over
        scenario.expect_property("field", f"window {index} with CLIP_MAX {limit}: causes", register="DIAG_CAUSE",
                                 mask=0x1FF if over else 0x3F, value=0x08 if over else 0, **span)
        scenario.expect_property("counter", f"window {index}: {rejected} windows rejected", register="REJECT_CNT",
                                 min=rejected, max=rejected, **span)
    scenario.expect.update(clipped_samples=total, rail_words=[list(entry) for entry in rails])
    return scenario


def rail_words(scenario, plan):
    """Per window, the measured words at a rail as the specification counts them, and the early-terminated
    words of them at the positive rail."""
    m, n, u = scenario.m, scenario.n, scenario.u
    built = scenario.build()
    lock = scenario.lock_clock()
    delays = np.array([group_delay(lane, m) for lane in range(m)])
    lanes = np.arange(m)
    high, low = (1 << (n - 1)) - 1, -(1 << (n - 1))
    result = []
    for window in plan:
        frames = np.arange(window["start"], window["start"] + window["length"])
        clocks = lock + frames[:, None] + delays[None, :]
        words = built["word"][clocks, lanes]
        early = built["early"][clocks, lanes]
        shift = np.where(early, u, 0)
        at_rail = ((words >> shift) == (high >> shift)) | ((words >> shift) == (low >> shift))
        raised = early & ((words >> shift) == (high >> shift))
        result.append((int(at_rail.sum()), int(raised.sum())))
    return result
