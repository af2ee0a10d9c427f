# ============================================================================
# lock_timeout.py : lane 0 silent past the lock time-out, then lock
# ============================================================================

from stimulus import LOCK_TIMEOUT, STATUS_DELAY, Scenario, Tone

SILENT_CLOCKS = 1200


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=1640)
    scenario.play(Tone(0.1713, amplitude=0.8))
    release = scenario.resets[0][1]
    scenario.silence_lane(0, 0, release + SILENT_CLOCKS)
    scenario.configure(log2_l=10, intervention=True)

    scenario.read("STATE", clock=release + 2 + LOCK_TIMEOUT + STATUS_DELAY + 40)
    scenario.read("STATUS")
    scenario.read("STATE", clock=scenario.frame_clock(300))
    scenario.read("STATUS")
    scenario.read("MISSING_CNT")
    scenario.expect.update(status_bits=["LOCK_TIMEOUT"], lock_clock=release + SILENT_CLOCKS)
    return scenario
