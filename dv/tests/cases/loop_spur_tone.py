# ============================================================================
# loop_spur_tone.py : a tone exactly at k*fs/(2M), intervention on
# ============================================================================

from fractions import Fraction

from stimulus import Scenario, Tone, loop_clocks

WINDOWS  = 20
MEASURED = 1024


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS))
    k = min(range(1, 2 * m, 2), key=lambda odd: abs(odd - 0.75 * m))
    tone = Tone(Fraction(k, 2 * m), amplitude=0.891, phase=0.45)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:WINDOWS]
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",), status=("DIAG_CAUSE", "DIAG_DERIV"))

    last = plan[-1]
    scenario.measure("before", 256, MEASURED, signal_freq=tone.freq)
    scenario.measure("after", last["swap"] - MEASURED - 200, MEASURED, signal_freq=tone.freq, coefficients="truth")
    scenario.expect_property("converges", "skews converge on the spur-coincident tone", register="ACT_SKEW",
                             truth=scenario.skew_truth(), first={"to": scenario.frame_clock(plan[1]["swap"])},
                             last={"from": scenario.frame_clock(last["swap"])}, ratio=0.25)
    scenario.expect_property("sndr_rise", "SNDR rises", before="before", after="after", min_db=10)
    scenario.expect.update(tone_k=k)
    return scenario
