# ============================================================================
# third_order.py : host-loaded part beyond the second-order budget
# ============================================================================

import math

import numpy as np

import float_model
from skw_model_filters import third_order_default
from stimulus import FIRST_SKIP_FRAME, SWAP_OFFSET, Scenario, SubAdcArray, Tone, coherent_frequency

# Skews in Ts about their mean, one part per M. Each was drawn among 2000 parts of standard deviation 0.01 Ts
# (seed [2026, M]) and taken where the floating-point model of the second-order design puts its error share at
# 0.44 fs over the quantization noise of a 14-bit output: the 98th percentile at M = 2 and 4 (1.5 and 1.4). At
# M = 8 and 16 the 98th-percentile part stays inside the budget at that tone, so the parts there are the 99.5th
# (1.5) and the 99.8th (1.7). With the third-order term and the package's filters the shares are 0.3 to 0.4.
# Builds without the term (10 and 12 bits) run the same part, which must then stay inside the budget line with the
# second-order design alone.
SKEWS = {
    2:  (-0.01621, 0.01621),
    4:  (0.02219, -0.02175, 0.00135, -0.0018),
    8:  (0.01458, -0.01277, -0.01835, 0.01896, -0.01758, -0.00203, -0.00635, 0.02354),
    16: (0.02742, -0.03041, -0.01836, -0.01017, -0.01658, 0.00449, 0.0092, 0.00707, 0.00371, 0.00886, 0.02074,
         0.00271, 0.00939, 0.00013, -0.00202, -0.01617),
}

TONE_TARGET     = 0.44
AMPLITUDE       = 0.97
LOG2_L          = 10
SWAP_FRAME      = FIRST_SKIP_FRAME + (1 << LOG2_L) + SWAP_OFFSET
SWAP_MARGIN     = 32
TAIL_CLOCKS     = 80
MEASURED_LEAST  = 1024
SAMPLES_LEAST   = 4096

# A correction error equal to the quantization noise of the N-bit output, the budget of the specification's
# Section 6.5, on top of the input's own quantization and the output rounding, each of that same noise, lowers the
# SNDR by 10 log10(3) against the mismatch-free part.
BUDGET_LOSS_DB  = 10 * math.log10(3)


def mismatch_free_sndr(m, n, tone, first_frame, frames, signal_bin):
    """SNDR of the same tone on the same frames from a part without skew, offset or gain error, as the block
    presents it with zero coefficients."""
    clean = SubAdcArray(m, n, skew=np.zeros(m), offset=np.zeros(m), gain=np.ones(m), enob=np.inf)
    frame_index = np.arange(first_frame, first_frame + frames)
    code, _, _ = clean.convert(tone, frame_index, np.zeros(frames, np.int64), np.zeros(frames, bool),
                               np.random.default_rng(0))
    return float_model.spectrum_metrics(code.ravel(), m, signal_bin)["sndr_db"]


def build(m, n, seed):
    frames = max(MEASURED_LEAST, SAMPLES_LEAST // m)
    array = SubAdcArray(m, n, seed, skew=np.asarray(SKEWS[m]), offset=np.zeros(m), gain=np.ones(m), enob=np.inf)
    scenario = Scenario(m, n, seed, clocks=SWAP_FRAME + SWAP_MARGIN + frames + TAIL_CLOCKS, array=array)
    tone = Tone(coherent_frequency(TONE_TARGET, frames * m), amplitude=AMPLITUDE, phase=0.7)
    scenario.play(tone)
    scenario.configure(log2_l=LOG2_L, intervention=False)
    window = scenario.window(0)

    scenario.host_load(clock=scenario.frame_clock(100))
    first = window["swap"] + SWAP_MARGIN
    if first + frames + 64 > scenario.clocks:
        raise ValueError("the measured frames do not fit the run")
    scenario.read("ACT_SKEW3", index=0, clock=scenario.frame_clock(window["swap"] - 8))
    scenario.read("ACT_SKEW", index=0, clock=scenario.frame_clock(window["swap"] + 8))
    scenario.read("ACT_SKEW3", index=0)
    scenario.read("ACT_SKEW3", index=m - 1)
    scenario.measure("loaded", first, frames, signal_freq=tone.freq, coefficients="host_load")

    # the budget line below the mismatch-free part, and where the term is built the model of the build without it
    # must fall under that line on the same input
    signal_bin = int(round(float(tone.freq) * frames * m))
    reference = mismatch_free_sndr(m, n, tone, first, frames, signal_bin)
    line = round(reference - BUDGET_LOSS_DB, 2)
    scenario.expect_property("sndr", f"SNDR within the budget of the mismatch-free part's {reference:.2f} dB",
                             measure="loaded", min_db=line)
    if third_order_default(n):
        scenario.expect_property("sndr_second_order", "the build without the third-order term misses the budget",
                                 measure="loaded", epoch=0, first_frame=first, frames=frames,
                                 signal_freq=float(tone.freq), signal_bin=signal_bin, max_db=line)
    scenario.expect.update(load_taken=True, mismatch_free_sndr_db=reference, budget_line_db=line)
    return scenario
