# ============================================================================
# backpressure.py : TREADY low for one clock, for long and at random
# ============================================================================

from stimulus import Scenario, Sequence, Silence, Tone, clipping_tone


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=1260)
    scenario.configure(log2_l=10, intervention=True)
    scenario.play(Sequence(m, [
        (0, Tone(0.3611, amplitude=0.85)),
        (scenario.frame_clock(650), clipping_tone(0.0713)),
        (scenario.frame_clock(950), Silence()),
    ]))

    scenario.tready_low(scenario.frame_clock(300), 1)
    scenario.tready_low(scenario.frame_clock(500), 150)
    scenario.tready_random(scenario.frame_clock(800), 300, low_probability=0.5)

    scenario.read("OVERFLOW_CNT", clock=scenario.frame_clock(480))
    scenario.read("OVERFLOW_CNT", clock=scenario.frame_clock(1150))
    scenario.read("STATUS")
    scenario.expect.update(overflow_after_single_low=1, status_bits=["OVERFLOW"])
    return scenario
