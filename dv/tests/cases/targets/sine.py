# ============================================================================
# sine.py : a sinusoid from reset, windows of 2^13 frames
# ============================================================================

from stimulus import Scenario, Tone, loop_clocks

WINDOWS   = 100
LOG2_L    = 13
AMPLITUDE = 0.891


def build(m, n, seed, freq=0.44, windows=WINDOWS):
    """The floating-point model's sinusoid run at the register reset values: part seed, -1 dBFS, phase 0.2 + seed."""
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L))
    scenario.play(Tone(float(freq), amplitude=AMPLITUDE, phase=0.2 + seed))
    for window in scenario.windows()[:windows]:
        scenario.read_window(window, status=("DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
    scenario.read("REJECT_CNT")
    scenario.read("ROLLBACK_CNT")
    scenario.expect["target"] = {"kind": "sine", "freq": float(freq), "windows": windows}
    return scenario
