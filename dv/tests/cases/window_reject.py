# ============================================================================
# window_reject.py : each reject cause alone, coefficients unchanged
# ============================================================================

from stimulus import Scenario, Sequence, StuckSubAdc, Tone, coherent_frequency, loop_clocks

CHANGE = 128

# window, cause, DIAG_CAUSE bit; the rotation fault stays latched, so it comes last and rejects every window after
CAUSES = ((1, "bad frame", 0x01), (2, "low power", 0x04), (3, "clipping", 0x08), (4, "stuck sub-ADC", 0x10),
          (5, "derivative", 0x20), (6, "rotation", 0x02), (7, "rotation still latched", 0x02))
WINDOWS = 8


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    scenario.configure(log2_l=10, intervention=False, loops=True)
    plan = scenario.windows()[:WINDOWS]

    def start(index):
        return scenario.frame_clock(plan[index]["start"] - CHANGE)

    # the quiet tone sits about 2 bits below PWR_MIN_EXP at every N; the loud one clips about a fifth of the samples
    tone = Tone(coherent_frequency(0.2113, 1024 * m), amplitude=0.891, phase=0.3)
    quiet = Tone(0.2113, amplitude=0.0093, phase=0.3)
    loud = Tone(0.2113, amplitude=1.05, phase=0.3)
    stuck = StuckSubAdc(tone, m, m - 1, 2.0, start(4), start(5))
    scenario.play(Sequence(m, [(0, tone), (start(2), quiet), (start(3), loud), (start(4), stuck)]))

    # a lost word, a sub-ADC stuck at full scale with the clip check opened, DEXP_MAX below k, a divider glitch
    scenario.missing_word(1 % m, plan[1]["start"] + 300)
    scenario.spontaneous_skip(plan[6]["start"] + 301)
    for window in plan:
        index = window["index"]
        during = scenario.frame_clock(window["start"] + 100)
        if index == 3:
            scenario.write("CLIP_MAX", (1 << 17) - 1, clock=during)
        elif index == 4:
            scenario.write("CLIP_MAX", 64, clock=during)
            scenario.write("REJECT", DEXP_MAX=8)
        elif index == 5:
            scenario.write("REJECT", clock=during, DEXP_MAX=63)
        scenario.read_window(window, names=("ACT_SKEW", "ACT_OFS", "ACT_GAIN"), status=("DIAG_CAUSE", "STATE"))
    scenario.read("REJECT_CNT")
    scenario.read("STATUS")

    # a stuck sub-ADC and misordered frames may upset the derivative too, which is left out of their check
    for index, cause, bit in CAUSES:
        swap = scenario.frame_clock(plan[index]["swap"])
        mask = {0x02: 0x1C2, 0x10: 0x1DF}.get(bit, 0x1FF)
        scenario.expect_property("field", f"window {index} rejected for {cause}", register="DIAG_CAUSE", mask=mask,
                                 value=bit, **{"from": swap, "to": swap + 400})
    scenario.expect_property("field", "window 0 accepted", register="DIAG_CAUSE", mask=0x1FF, value=0,
                             **{"from": scenario.frame_clock(plan[0]["swap"]),
                                "to": scenario.frame_clock(plan[0]["swap"]) + 400})
    scenario.expect_property("still", "no coefficient moves while rejected",
                             registers=["ACT_SKEW", "ACT_OFS", "ACT_GAIN"], tolerance=0,
                             **{"from": scenario.frame_clock(plan[0]["swap"])})
    scenario.expect_property("counter", "seven windows rejected", register="REJECT_CNT", min=7, max=7)
    return scenario
