# ============================================================================
# loop_rates.py : PHASE past the shorter periods, LOG2_PERIOD written mid-run
# ============================================================================

from stimulus import Scenario, Tone, coherent_frequency, loop_clocks

WINDOWS = 18

# first window of each new setting, with the INTV fields written while the window before measures
CHANGES = ((6, "period"), (10, "shortest"), (14, "phase"))


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.23, 1024 * m), amplitude=0.891, phase=0.6)
    scenario.play(tone)

    # PHASE at the last frame of PERIOD, past PERIOD/2 and PERIOD/4, applied modulo the period in use
    log2_period = 10 - scenario.lm
    scenario.configure(log2_l=10, log2_period=log2_period, phase=(1 << log2_period) - 1, intervention=True,
                       loops=True)
    plan = scenario.windows()[:WINDOWS]
    settings = {"period": (log2_period - 1, 3), "shortest": (2, 3), "phase": (2, 1)}

    changes = dict(CHANGES)
    for window in plan:
        following = window["index"] + 1
        if following in changes:
            period, phase = settings[changes[following]]
            written = scenario.write("INTV", clock=scenario.frame_clock(window["start"] + 100), LOG2_PERIOD=period,
                                     PHASE=phase)
            if written["slverr"]:
                raise ValueError(f"INTV with LOG2_PERIOD {period} and PHASE {phase} refused")
        scenario.read_window(window, names=("ACT_SKEW",))
    scenario.read("STATUS")
    scenario.read("ET_ERR_CNT")
    scenario.read("ROT_ERR_CNT")

    # every skip lands where the model puts it, with no lane error, and each change holds every loop twice
    scenario.expect_property("field", "no lane error", register="STATUS", mask=0xE, value=0)
    for first, kind in CHANGES:
        for window in plan[first:first + 2]:
            swap = scenario.frame_clock(window["swap"])
            scenario.expect_property("field", f"window {window['index']} after the {kind} change holds every loop",
                                     register="DIAG_CAUSE", mask=0x1FF, value=0x1C0,
                                     **{"from": swap, "to": swap + 400})
    scenario.expect_property("converges", "skews converge through the changes", register="ACT_SKEW",
                             truth=scenario.skew_truth(), first={"to": scenario.frame_clock(plan[1]["swap"])},
                             last={"from": scenario.frame_clock(plan[-1]["swap"])}, ratio=0.1)
    return scenario
