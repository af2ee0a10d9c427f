# ============================================================================
# store_limits.py : offsets and gains loaded at the top of their range
# ============================================================================

from stimulus import Scenario, Tone, coherent_frequency, loop_clocks

WINDOWS = 12
SECOND_LOAD = 5
TOP = 0x7FFF
DROP = 32
SMALL_STEP = 7


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    scenario.play(Tone(coherent_frequency(0.2113, 1024 * m), amplitude=0.3, phase=0.7))
    scenario.configure(log2_l=10, intervention=False, loops=True)
    scenario.write("CTRL", SKEW_EN=0, OFS_EN=1, GAIN_EN=1, INTV_EN=0, FREEZE=0)
    plan = scenario.windows()[:WINDOWS]
    skew, offset, gain = scenario.array.staged_values()

    # The top of the offset range is full scale at N = 10, where the output would clip whole, so the offsets
    # go to the edge from N = 12 on only
    at_edge = n >= 12
    first_offset = [TOP] * m if at_edge else offset
    second_offset = near_top(offset) if at_edge else offset
    second_gain = near_top(gain)

    # First every entry at the top, so the loops push some of them out at once. Then the largest true value at
    # the top and the others up to DROP above theirs, so that small steps carry the largest entry up past the
    # point where its bank value saturates, until its update would leave the store.
    loads = {0: (first_offset, [TOP] * m), SECOND_LOAD: (second_offset, second_gain)}
    for window in plan:
        if window["index"] in loads:
            load_offset, load_gain = loads[window["index"]]
            scenario.host_load(clock=scenario.frame_clock(window["start"] + 100), skew=skew, offset=load_offset,
                               gain=load_gain)
        if window["index"] == SECOND_LOAD:
            scenario.write("STEP", OFS_SHIFT=SMALL_STEP, GAIN_SHIFT=SMALL_STEP)
        scenario.read_window(window, names=("ACT_OFS", "ACT_GAIN"), status=("DIAG_CAUSE", "SAT_CNT", "STATUS"))

    # windows 1 to 4 are held by saturation and leave the banks as loaded
    held_from = scenario.frame_clock(plan[0]["swap"])
    held_to = scenario.frame_clock(plan[SECOND_LOAD - 1]["end"])
    scenario.expect_property("counter", "every window after the first load held", register="SAT_CNT",
                             min=SECOND_LOAD - 1, max=SECOND_LOAD - 1,
                             **{"from": scenario.frame_clock(plan[SECOND_LOAD - 1]["swap"]), "to": held_to})
    scenario.expect_property("field", "SATURATE set", register="STATUS", mask=0x80, value=0x80,
                             **{"from": scenario.frame_clock(plan[1]["swap"]), "to": held_to})
    still = ["ACT_OFS", "ACT_GAIN"] if at_edge else ["ACT_GAIN"]
    scenario.expect_property("still", "held stores unchanged", registers=still, tolerance=0,
                             **{"from": held_from, "to": held_to})
    return scenario


def near_top(values):
    largest = max(values)
    return [TOP if value == largest else min(value - largest + TOP + DROP, TOP) for value in values]
