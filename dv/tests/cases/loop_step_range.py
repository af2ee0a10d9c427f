# ============================================================================
# loop_step_range.py : skew convergence at both ends of the step range
# ============================================================================

from stimulus import REGISTERS, Scenario, Tone, loop_clocks, skip_aligned_frequency

MEASURED = 1024

# SKEW_SHIFT 6 moves the skews by about a sixty-fourth of their error a window, so CI checks only the direction of
# every move over SLOW windows; SKEW_SHIFT 1, the smallest legal shift, then converges over FAST windows. Each end
# has SKEW_SHIFT_MAX equal to SKEW_SHIFT, so the gear cannot change the step. The tone sits on a skip-aligned
# frequency, which is also coherent over MEASURED frames, because the bias that the broken pairs of other tones
# leave in a window reaches the whole skew error at M = 2 and can turn a small move around.
SLOW    = 12
FAST    = 12
LARGE   = 6
SMALL   = 1
ILLEGAL = 4


def build(m, n, seed):
    windows = SLOW + FAST
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows))
    tone = Tone(skip_aligned_frequency(0.23), amplitude=0.891, phase=1.9)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    scenario.write("STEP", SKEW_SHIFT=LARGE, SKEW_SHIFT_MAX=LARGE)
    plan = scenario.windows()[:windows]
    truth = scenario.skew_truth()

    # a skew step of 1 (SKEW_SHIFT 0) is illegal, and the refused writes leave STEP as it was
    for window in plan:
        index = window["index"]
        if index == ILLEGAL:
            rejected = scenario.write("STEP", clock=scenario.frame_clock(window["start"] + 100), SKEW_SHIFT=0,
                                      SKEW_SHIFT_MAX=0)
            scenario.write("STEP", SKEW_SHIFT=0)
            scenario.read("STEP")

        # written while the last slow window measures, so the next window is sampled with the small shift
        elif index == SLOW - 1:
            scenario.write("STEP", clock=scenario.frame_clock(window["start"] + 600), SKEW_SHIFT=SMALL,
                           SKEW_SHIFT_MAX=SMALL)
        scenario.read_window(window, names=("ACT_SKEW",), status=("STATE", "DIAG_CAUSE", "DIAG_RESIDUE"))

    # the large shift moves toward the array's skews every time it moves; the agreement check holds the windows
    # before its history is full, so five moves are required
    slow_from = scenario.frame_clock(plan[0]["swap"])
    slow_to = scenario.frame_clock(plan[SLOW]["swap"]) - 1
    scenario.expect_property("toward", "every move at SKEW_SHIFT 6 points toward the skews", register="ACT_SKEW",
                             truth=truth, min_moves=5, **{"from": slow_from, "to": slow_to})
    scenario.expect_property("converges", "the error falls at SKEW_SHIFT 6", register="ACT_SKEW", truth=truth,
                             first={"from": slow_from, "to": slow_to}, last={"from": slow_from, "to": slow_to},
                             ratio=0.95)
    step = REGISTERS["STEP"][0]
    scenario.expect_property("slverr", "SKEW_SHIFT 0 refused", address=step, value=True,
                             **{"from": rejected["end"], "to": scenario.frame_clock(plan[ILLEGAL]["swap"])})
    scenario.expect_property("counter", "STEP unchanged by the refused writes", register="STEP",
                             field="SKEW_SHIFT", shift=0, width=4, min=LARGE, max=LARGE,
                             **{"from": rejected["end"], "to": slow_to})
    scenario.expect_property("counter", "gear held at 0 by SKEW_SHIFT_MAX", register="STATE", field="GEAR",
                             shift=8, width=4, min=0, max=0)

    # the small shift converges from where the large one left the skews, first moves toward them included
    fast_from = scenario.frame_clock(plan[SLOW - 1]["swap"])
    fast_first = scenario.frame_clock(plan[SLOW + 5]["swap"]) + 400
    scenario.expect_property("toward", "the first moves at SKEW_SHIFT 1 point toward the skews",
                             register="ACT_SKEW", truth=truth, min_moves=2, **{"from": fast_from, "to": fast_first})
    scenario.expect_property("converges", "skews converge at SKEW_SHIFT 1", register="ACT_SKEW", truth=truth,
                             first={"from": fast_from, "to": fast_first},
                             last={"from": scenario.frame_clock(plan[-1]["swap"])}, ratio=0.25)
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.measure("after", plan[-1]["swap"] - MEASURED - 200, MEASURED, signal_freq=tone.freq,
                     coefficients="truth")
    return scenario
