# ============================================================================
# reset_mid.py : resets under traffic, accesses in the first cycle after
# ============================================================================

from stimulus import Scenario, Tone


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=2300)
    scenario.play(Tone(0.3127, amplitude=0.8))
    scenario.configure(log2_l=10, log2_period=2, phase=0, intervention=True)

    pending = next(f for f in scenario.skip_frames(0) if f >= 700 and scenario.block_rotation(0, [f - 1])[0] != 0)
    first_reset = scenario.frame_clock(pending) - 2
    scenario.reset(first_reset, length=5)
    release = first_reset + 5
    scenario.read("CTRL", clock=release + 1)
    scenario.read("ID")
    scenario.configure(epoch=1, log2_l=10, log2_period=2, phase=2, intervention=True)

    second_reset = scenario.frame_clock(600, epoch=1)
    scenario.read("STATUS", clock=second_reset - 40)
    scenario.read("MISSING_CNT")
    scenario.reset(second_reset, length=1)
    scenario.read("STATE", clock=second_reset)
    scenario.configure(epoch=2, log2_l=10, intervention=False)

    scenario.read("STATUS", clock=scenario.frame_clock(300, epoch=2))
    scenario.read("STATE")
    scenario.read("MISSING_CNT")
    scenario.read("ET_ERR_CNT")
    scenario.read("ROT_ERR_CNT")
    scenario.expect.update(pending_skip_dropped=pending, status_bits_clear=["ET_ERR", "ROT_ERR", "MISSING"])
    return scenario
