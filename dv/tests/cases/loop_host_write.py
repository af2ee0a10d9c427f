# ============================================================================
# loop_host_write.py : host staging and loads while the loop adapts
# ============================================================================

from stimulus import STORE_WIDTH, Scenario, Tone, coherent_frequency, loop_clocks, project_skews

WINDOWS = 16
STAGED  = 4
LOADED  = 5
LATE    = 6
PENDING = 7


def exactly(op, clock, what):
    if op["end"] != clock:
        raise ValueError(f"{what} completes in clock {op['end']}, not {clock}")
    return op


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.39, 1024 * m), amplitude=0.891, phase=0.3)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]
    truth = scenario.skew_truth()
    limit = 1 << (STORE_WIDTH - 1)

    # staging written while window STAGED measures changes nothing until the LOAD in window LOADED
    first = [value + 3000 * (1 if index % 2 else -1) + 777 for index, value in enumerate(truth)]
    for window in plan:
        index = window["index"]
        decision = scenario.frame_clock(window["decision"])
        if index == STAGED:
            for sub_adc in range(m):
                scenario.write("STAGE_SKEW", first[sub_adc] & 0xFFFFFFFF, index=sub_adc,
                               clock=scenario.frame_clock(window["start"] + 100) if sub_adc == 0 else None)
        elif index == LOADED:
            scenario.write("CMD", clock=scenario.frame_clock(window["start"] + 100), LOAD=1)

        # a staging write completing in the decision clock is kept for the next load
        elif index == LATE:
            second = list(first)
            second[0] = min(first[0] + 400000, limit - 1)
            exactly(scenario.write("STAGE_SKEW", second[0] & 0xFFFFFFFF, index=0, clock=decision - 1), decision,
                    "the late staging write")

        # a LOAD completing in the decision clock waits for the next decision
        elif index == PENDING:
            exactly(scenario.write("CMD", clock=decision - 1, LOAD=1), decision, "the late LOAD")
        scenario.read_window(window, names=("ACT_SKEW", "SNAP_SKEW"), status=("STATE", "DIAG_CAUSE"))
    scenario.read("STATUS")

    def after(index):
        return {"from": scenario.frame_clock(plan[index]["swap"]), "to": scenario.frame_clock(plan[index]["end"]) + 400}

    scenario.expect_property("equals", "first load taken", register="ACT_SKEW", values=project_skews(first, m)[0],
                             what="projected first staging", **after(LOADED))
    scenario.expect_property("equals", "late staging in the next load", register="ACT_SKEW",
                             values=project_skews(second, m)[0], what="projected second staging",
                             **after(PENDING + 1))
    scenario.expect_property("field", "late LOAD still pending", register="STATE", mask=0x2, value=0x2,
                             **after(PENDING))
    scenario.expect_property("field", "no load pending at the end", register="STATE", mask=0x2, value=0,
                             **after(WINDOWS - 1))
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)
    scenario.expect_property("converges", "the loop adapts after the loads", register="ACT_SKEW", truth=truth,
                             first=after(PENDING + 1), last=after(WINDOWS - 1), ratio=0.5)
    return scenario
