# ============================================================================
# rotation_error.py : divider one rotation off, then a spontaneous skip
# ============================================================================

from stimulus import Scenario, Tone


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=1200)
    scenario.play(Tone(0.2371, amplitude=0.8))
    scenario.configure(log2_l=10, log2_period=6, phase=0, intervention=True)

    scenario.reset(scenario.frame_clock(96), length=4)
    scenario.divider_keeps_rotation(1)
    scenario.configure(epoch=1, log2_l=10, log2_period=2, phase=0, intervention=True)
    scenario.read("STATUS", clock=scenario.frame_clock(400, epoch=1))
    scenario.read("ROT_ERR_CNT")
    scenario.read("ET_ERR_CNT")
    scenario.read("STATE")

    scenario.reset(scenario.frame_clock(450, epoch=1), length=4)
    scenario.configure(epoch=2, log2_l=10, intervention=False)
    scenario.spontaneous_skip(200, epoch=2)
    scenario.read("STATUS", clock=scenario.frame_clock(320, epoch=2))
    scenario.read("ROT_ERR_CNT")
    scenario.read("ET_ERR_CNT")
    scenario.read("STATE")
    scenario.expect.update(rotation_errors_epoch2=1, status_bits=["ROT_ERR"])
    return scenario
