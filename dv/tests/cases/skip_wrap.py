# ============================================================================
# skip_wrap.py : rotation cycles, last-lane skips and a tone at k fs/2M
# ============================================================================

from fractions import Fraction

from stimulus import Scenario, Tone


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=1530)
    k = min(range(1, 2 * m, 2), key=lambda odd: abs(odd - 0.75 * m))
    tone = Tone(Fraction(k, 2 * m), amplitude=0.7, phase=0.3)
    scenario.play(tone)
    scenario.configure(log2_l=10, log2_period=3, phase=1, intervention=True)
    scenario.write("INTV", clock=scenario.frame_clock(300), LOG2_PERIOD=2, PHASE=0)

    second = scenario.window(1)
    scenario.read("STATE", clock=scenario.frame_clock(second["start"] + 100))
    scenario.read("STATUS")
    scenario.read("ET_ERR_CNT")
    scenario.read("ROT_ERR_CNT")
    scenario.expect.update(tone_k=k, status_bits_clear=["ET_ERR", "ROT_ERR", "MISSING"])
    return scenario
