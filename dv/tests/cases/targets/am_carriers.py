# ============================================================================
# am_carriers.py : three AM carriers, windows of 2^13 frames
# ============================================================================

from stimulus import AmCarriers, Scenario, loop_clocks

WINDOWS  = 40
LOG2_L   = 13
MEASURED = 1024

# message bandwidth in bins of the measured record plus the window's main lobe
SPREAD   = 16


def build(m, n, seed, intervention=1, windows=WINDOWS):
    """The CI case loop_am_carriers at the full window length, one run for each intervention setting."""
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L))
    signal = AmCarriers(seed=seed + 5)
    scenario.play(signal)
    scenario.configure(log2_l=LOG2_L, intervention=bool(intervention), loops=True)
    plan = scenario.windows()[:windows]
    for window in plan:
        scenario.read_window(window, names=("ACT_SKEW",), status=("DIAG_CAUSE",))
    label = "intervention on" if intervention else "intervention off"
    scenario.measure(label, plan[-1]["swap"] - MEASURED - 200, MEASURED,
                     carriers=[float(carrier) for carrier in signal.carriers], spread=SPREAD)
    scenario.expect["target"] = {"kind": "spurs", "measure": label, "intervention": int(intervention),
                                 "windows": windows}
    return scenario
