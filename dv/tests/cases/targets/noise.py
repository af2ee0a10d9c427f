# ============================================================================
# noise.py : low-passed noise from reset, windows of 2^13 frames
# ============================================================================

from stimulus import LowpassNoise, Scenario, WindowSource, loop_clocks

WINDOWS = 600
LOG2_L  = 13
RMS     = 0.2
BAND    = 0.88
CHANGE  = 128
EVERY   = 5


class WindowNoise(WindowSource):
    """Noise low-passed to BAND of Nyquist with a fresh realization for each window, seeded as the floating-point
    model seeds it."""

    def __init__(self, m, starts, seed, period):
        super().__init__(m, starts, lambda number: LowpassNoise(rms=RMS, band=BAND, seed=[seed, number],
                                                                period=period))
        self.seed, self.period = seed, period

    def describe(self):
        return {"kind": "window_noise", "rms": RMS, "band": BAND, "seed": self.seed, "period": self.period,
                "realizations": len(self.starts), "method": "one LowpassNoise realization a window"}


def build(m, n, seed, windows=WINDOWS):
    """The floating-point model's noise run at the register reset values: part seed, RMS of full scale."""
    scenario = Scenario(m, n, seed, clocks=loop_clocks(windows, log2_l=LOG2_L))
    plan = scenario.windows()[:windows]
    starts = [0] + [scenario.frame_clock(window["start"] - CHANGE) for window in plan[1:]]
    period = 1 << (m * ((1 << LOG2_L) + 1024)).bit_length()
    scenario.play(WindowNoise(m, starts, seed, period))
    for window in plan:
        scenario.read_window(window, status=("DIAG_CAUSE", "DIAG_RESIDUE", "STATE"))
    scenario.read("REJECT_CNT")
    scenario.read("ROLLBACK_CNT")
    scenario.expect["target"] = {"kind": "noise", "windows": windows, "every": EVERY}
    return scenario
