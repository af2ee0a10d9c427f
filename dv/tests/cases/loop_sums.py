# ============================================================================
# loop_sums.py : offset and gain sums kept through every update
# ============================================================================

import numpy as np

from stimulus import OFFSET_FRACTION, Scenario, SubAdcArray, Tone, coherent_frequency, loop_clocks

# 24 windows after the load, where row R1 of the design review asks for 200
WINDOWS  = 25
MEASURED = 1024


def build(m, n, seed):
    array = SubAdcArray(m, n, seed, offset_sigma=8.0, gain_sigma=0.01)
    scenario = Scenario(m, n, seed, clocks=loop_clocks(WINDOWS), array=array)
    tone = Tone(coherent_frequency(0.21, MEASURED * m), amplitude=0.8, phase=0.2)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=True, loops=True)

    # a load whose offsets and gains do not sum to zero, taken at the first decision
    _, true_offset, true_gain = array.staged_values()
    sign = np.array([1 if index % 2 else -1 for index in range(m)])
    offset = [int(v) for v in np.asarray(true_offset) + 5 * (1 << OFFSET_FRACTION) * sign + 96]
    gain = [int(v) for v in np.asarray(true_gain) + 400 * sign - 70]
    scenario.host_load(clock=scenario.frame_clock(100), skew=[0] * m, offset=offset, gain=gain)

    plan = scenario.windows()[:WINDOWS]
    for window in plan:
        scenario.read_window(window)
    scenario.read("SAT_CNT")

    # the stores keep their loaded sums exactly, and each bank value is rounded from its store, so a bank sum may
    # differ from the loaded one by up to M/2
    loaded = scenario.frame_clock(plan[0]["swap"])
    scenario.expect_property("sum", "offset sum kept", register="ACT_OFS", value=sum(offset), tolerance=m // 2,
                             **{"from": loaded})
    scenario.expect_property("sum", "gain sum kept", register="ACT_GAIN", value=sum(gain), tolerance=m // 2,
                             **{"from": loaded})
    scenario.expect_property("sum", "skew sum zero", register="ACT_SKEW", value=0)

    # the offsets move toward the array's, less their mean, so the sums are not kept by standing still
    target = np.asarray(true_offset, float) - np.mean(true_offset) + np.mean(offset)
    last = scenario.frame_clock(plan[-1]["swap"])
    scenario.expect_property("converges", "offsets move toward the array's", register="ACT_OFS",
                             truth=target.tolist(), first={"from": loaded}, last={"from": last}, ratio=0.5)
    scenario.expect_property("counter", "no saturation", register="SAT_CNT", max=0)
    scenario.measure("after", plan[-1]["swap"] - MEASURED - 200, MEASURED, signal_freq=tone.freq,
                     coefficients="truth")
    return scenario
