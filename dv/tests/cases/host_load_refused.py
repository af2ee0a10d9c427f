# ============================================================================
# host_load_refused.py : load refused by the projection, then a legal load
# ============================================================================

from stimulus import STORE_FRACTION, STORE_WIDTH, Scenario, Tone, project_skews


def refused_pattern(m):
    """One sub-ADC at +0.10 Ts and the rest at -0.10 Ts; at M = 2 the store's two extremes."""
    if m == 2:
        return [-(1 << (STORE_WIDTH - 1)), (1 << (STORE_WIDTH - 1)) - 1]
    step = round(0.10 * 2**STORE_FRACTION)
    return [step] + [-step] * (m - 1)


def build(m, n, seed):
    scenario = Scenario(m, n, seed, clocks=2700)
    scenario.play(Tone(0.3917, amplitude=0.85))
    scenario.configure(log2_l=10, intervention=False)
    first, second = scenario.window(0), scenario.window(1)

    pattern = refused_pattern(m)
    if project_skews(pattern, m)[1]:
        raise ValueError("the refused pattern projects inside the store range")
    scenario.host_load(clock=scenario.frame_clock(100), skew=pattern)
    scenario.read("STATE", clock=scenario.frame_clock(first["decision"] - 40))
    scenario.read("STATUS", clock=scenario.frame_clock(first["decision"] + 20))
    scenario.read("REFUSED_CNT")
    scenario.read("ACT_SKEW", index=0)
    scenario.read("STATE")

    scenario.host_load(clock=scenario.frame_clock(second["start"] + 100))
    scenario.read("ACT_SKEW", index=0, clock=scenario.frame_clock(second["swap"] - 3 - 2 * m))
    for index in range(1, m):
        scenario.read("ACT_SKEW", index=index)
    scenario.read("ACT_SKEW", index=m - 1, clock=scenario.frame_clock(second["swap"] - 3))
    scenario.read("ACT_SKEW", index=m - 1, clock=scenario.frame_clock(second["swap"] - 1))
    scenario.read("ACT_SKEW", index=m - 1, clock=scenario.frame_clock(second["swap"] + 1))
    for index in range(m):
        scenario.read("ACT_SKEW", index=index)
    scenario.read("ACT_SKEW2", index=0)
    scenario.read("STATUS")
    scenario.read("REFUSED_CNT")
    scenario.expect.update(first_load_refused=True, second_load_taken=True,
                           status_bits=["LOAD_REFUSED", "LOAD_DONE"])
    return scenario
