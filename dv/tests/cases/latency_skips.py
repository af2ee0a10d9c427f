# ============================================================================
# latency_skips.py : skip frames in the stream, down to every frame
# ============================================================================

from stimulus import LowpassNoise, Scenario


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=2760)
    scenario.play(LowpassNoise(rms=0.22, seed=seed + 3))
    scenario.configure(log2_l=10, log2_period=2, phase=1, intervention=True)

    scenario.write("INTV", clock=scenario.frame_clock(200), LOG2_PERIOD=2, PHASE=0)
    # the first skip of window 2 lands 8 frames after its start, so PHASE takes back that window's dither
    log2_period = 10 - scenario.lm
    second = scenario.window(1)
    phase = (second["end"] + 8 - scenario.window(2)["dither"]) % (1 << log2_period)
    scenario.write("INTV", clock=scenario.frame_clock(second["start"] + 60), LOG2_PERIOD=log2_period, PHASE=phase)

    scenario.read("STATUS", clock=scenario.frame_clock(second["start"] + 200))
    scenario.read("STATE")
    scenario.read("ET_ERR_CNT")
    scenario.read("ROT_ERR_CNT")
    scenario.expect.update(status_bits_clear=["ET_ERR", "ROT_ERR", "MISSING"])
    return scenario
