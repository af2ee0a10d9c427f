# ============================================================================
# loop_tone.py : closed-loop convergence on a tone, intervention on
# ============================================================================

from stimulus import Scenario, Tone, coherent_frequency, loop_clocks

WINDOWS  = 20
MEASURED = 1024


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    tone = Tone(coherent_frequency(0.37, MEASURED * m), amplitude=0.891, phase=0.7)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=True, loops=True)

    # every window's diagnostics and the bank it leaves active
    windows = scenario.windows()[:WINDOWS]
    for window in windows:
        scenario.read_window(window)
    scenario.read("STATUS")
    scenario.read("SAT_CNT")
    scenario.read("ROLLBACK_CNT")

    first, last = windows[0], windows[-1]
    scenario.measure("before", 256, MEASURED, signal_freq=tone.freq)
    scenario.measure("after", last["swap"] - MEASURED - 200, MEASURED, signal_freq=tone.freq, coefficients="truth")

    # the loop moves toward the array's skews and keeps every sum at zero; offset and gain banks are rounded from
    # stores whose sums are kept exactly, so each bank sum may differ from zero by up to M/2
    after_first = scenario.frame_clock(first["swap"] + 200)
    scenario.expect_property("converges", "skews converge", register="ACT_SKEW", truth=scenario.skew_truth(),
                             first={"to": after_first}, last={"from": scenario.frame_clock(last["swap"])},
                             ratio=0.25)
    for name, tolerance in (("ACT_SKEW", 0), ("ACT_OFS", m // 2), ("ACT_GAIN", m // 2)):
        scenario.expect_property("sum", f"{name} sums to zero", register=name, value=0, tolerance=tolerance)
    scenario.expect_property("sndr_rise", "SNDR rises", before="before", after="after", min_db=10)
    scenario.expect_property("counter", "no rollback", register="ROLLBACK_CNT", max=0)
    return scenario
