# ============================================================================
# noise.py : low-passed noise from reset, windows of 2^13 frames
# ============================================================================

import numpy as np

from stimulus import LowpassNoise, Scenario, Signal, loop_clocks

WINDOWS = 600
LOG2_L  = 13
RMS     = 0.2
BAND    = 0.88
CHANGE  = 128
EVERY   = 5


class WindowNoise(Signal):
    """Noise low-passed to BAND of Nyquist with a fresh realization for each window, seeded as the floating-point
    model seeds it. Realization w plays from clock starts[w] on. Only the two latest realizations are kept, because
    each holds one inverse FFT per skew offset."""

    def __init__(self, m, starts, seed, period):
        self.m, self.starts, self.seed, self.period = m, np.asarray(starts, np.int64), seed, period
        self.parts = {}

    def part(self, number):
        if number not in self.parts:
            if len(self.parts) >= 2:
                del self.parts[min(self.parts)]
            self.parts[number] = LowpassNoise(rms=RMS, band=BAND, seed=[self.seed, number], period=self.period)
        return self.parts[number]

    def evaluate(self, index, offset, tag):
        index = np.asarray(index)
        offset = np.broadcast_to(offset, index.shape)
        number = np.searchsorted(self.starts, index // self.m, side="right") - 1
        result = np.zeros(index.shape)
        for value in np.unique(number[number >= 0]):
            chosen = number == value
            result[chosen] = self.part(int(value)).evaluate(index[chosen], offset[chosen], None)
        return result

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
