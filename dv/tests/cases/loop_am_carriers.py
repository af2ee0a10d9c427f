# ============================================================================
# loop_am_carriers.py : three AM carriers, intervention on then off
# ============================================================================

from stimulus import AmCarriers, Scenario, loop_clocks

WINDOWS  = 12
MEASURED = 1024

# message bandwidth in bins of the measured record plus the window's main lobe
SPREAD   = 16


def build(m, n, seed):
    each = loop_clocks(WINDOWS)
    scenario = Scenario(m, n, seed, clocks=2 * each)
    signal = AmCarriers(seed=seed + 5)
    scenario.play(signal)
    carriers = [float(carrier) for carrier in signal.carriers]

    # first lock with intervention, the second, after a reset, without
    scenario.configure(log2_l=10, intervention=True, loops=True)
    for window in scenario.windows(0)[:WINDOWS]:
        scenario.read_window(window, names=("ACT_SKEW",), status=("DIAG_CAUSE",))
    scenario.reset(each, length=4)
    scenario.configure(epoch=1, log2_l=10, intervention=False, loops=True)
    for window in scenario.windows(1)[:WINDOWS]:
        scenario.read_window(window, epoch=1, names=("ACT_SKEW",), status=("DIAG_CAUSE",))

    for epoch, label in ((0, "intervention on"), (1, "intervention off")):
        last = scenario.windows(epoch)[WINDOWS - 1]
        scenario.measure(label, last["swap"] - MEASURED - 200, MEASURED, epoch=epoch, carriers=carriers,
                         spread=SPREAD)

    # the 25 dB target is stated for M = 2; the other configurations report theirs
    if m == 2:
        scenario.expect_property("spur_max", "skew spurs 25 dB down with intervention", measure="intervention on",
                                 max_dbc=-25)
    return scenario
