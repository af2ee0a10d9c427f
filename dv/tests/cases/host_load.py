# ============================================================================
# host_load.py : array truth loaded by the host, SNDR across swap
# ============================================================================

from stimulus import Scenario, Tone, coherent_frequency

MEASURED_FRAMES = 1024


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=2480)
    tone = Tone(coherent_frequency(0.4, MEASURED_FRAMES * m), amplitude=0.891, phase=0.4)
    scenario.play(tone)
    scenario.configure(log2_l=10, intervention=False)
    window = scenario.window(0)

    scenario.host_load(clock=scenario.frame_clock(100))
    scenario.read("STATE", clock=scenario.frame_clock(400))
    scenario.read("ACT_SKEW", index=m - 1, clock=scenario.frame_clock(window["swap"] - 8))
    scenario.read("STATUS", clock=scenario.frame_clock(window["swap"] + 8))
    for index in range(m):
        scenario.read("ACT_SKEW", index=index)
    scenario.read("ACT_OFS", index=0)
    scenario.read("ACT_GAIN", index=0)
    scenario.read("SNAP_SKEW", index=0)
    scenario.read("STATE")

    scenario.measure("before", 256, MEASURED_FRAMES, signal_freq=tone.freq)
    scenario.measure("after", window["swap"] + 32, MEASURED_FRAMES, signal_freq=tone.freq,
                     coefficients="host_load")
    scenario.expect.update(load_taken=True, status_bits=["LOAD_DONE", "WIN_DONE"])
    return scenario
