# ============================================================================
# loop_stationary.py : a tone stationary at one rate, then a sinusoid
# ============================================================================

from fractions import Fraction

import numpy as np

from stimulus import Scenario, Sequence, SubAdcArray, Tone, coherent_frequency, loop_clocks

# The floating-point check of row C3 of the design review plays the stationary tone for 100 windows and asks for
# convergence within 40. CI runs 6 windows of a tone stationary at rate 0, 6 of the tone of row C2, which drifts half
# a cycle per window there, and 12 of a sinusoid.
STATIONARY = 12
HALF       = 6
SINUSOID   = 12
CHANGE     = 128


def build(m, n, seed):
    windows = STATIONARY + SINUSOID
    array = SubAdcArray(m, n, seed, offset=np.zeros(m), gain=np.ones(m))
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows), array=array)
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:windows]

    # at the rate 0 period every skip takes back the drift of the frames before it, -20 dBFS; the tone is
    # stationary near fs/M only, k = 1 (near k*fs/M it lies at k*fs/M + k*fs/(M^2*P))
    period = plan[0]["period"]
    stationary = Tone(Fraction(1, m) + Fraction(1, m * m * period), amplitude=0.1, phase=0.5)
    half = Tone(Fraction(1, m) + Fraction(3, 2 * m * m * period), amplitude=0.1, phase=2.0)
    sinusoid = Tone(coherent_frequency(0.31, 1024 * m), amplitude=0.891, phase=1.3)
    scenario.play(Sequence(m, [(0, stationary), (scenario.frame_clock(plan[HALF]["start"] - CHANGE), half),
                               (scenario.frame_clock(plan[STATIONARY]["start"] - CHANGE), sinusoid)]))
    for window in plan:
        scenario.read_window(window)

    # without mismatch the offset and gain loops have nothing to correct, so they stay within 1 LSB
    end = scenario.frame_clock(plan[STATIONARY]["swap"]) - 1
    turn = scenario.frame_clock(plan[HALF]["swap"]) - 1
    for label, first, last in (("stationary", 0, turn), ("half-drifting", turn - 400, end)):
        scenario.expect_property("still", f"offsets within 1 LSB on the {label} tone", registers=["ACT_OFS"],
                                 tolerance=1 << 6, **{"from": first, "to": last})
        scenario.expect_property("still", f"gains within 1 LSB on the {label} tone", registers=["ACT_GAIN"],
                                 tolerance=1 << (17 - n), **{"from": first, "to": last})
    # a rate 0 window holds the offset loop, or is rejected where the stationary tone leaves S <= 0
    for window in plan[3:STATIONARY:3]:
        swap = scenario.frame_clock(window["swap"])
        scenario.expect_property("field", f"rate 0 window {window['index']} applies no offset update",
                                 register="DIAG_CAUSE", mask=0xBF, any=True, **{"from": swap, "to": swap + 400})

    # the sinusoid takes the skews to a tenth of their starting error
    scenario.expect_property("converges", "the sinusoid converges after", register="ACT_SKEW",
                             truth=scenario.skew_truth(), first={"to": scenario.frame_clock(plan[1]["swap"])},
                             last={"from": scenario.frame_clock(plan[-1]["swap"])}, ratio=0.1)
    scenario.measure("after", plan[-1]["swap"] - 1024 - 200, 1024, signal_freq=sinusoid.freq, coefficients="truth")
    return scenario
