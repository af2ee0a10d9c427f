# ============================================================================
# decision_inputs.py : inputs of the schedule and guard decision table
# ============================================================================

from fractions import Fraction

from stimulus import (FIRST_SKIP_FRAME, WINDOW_GAP, AmCarriers, LowpassNoise, Sequence, Signal, Silence, Tone,
                      clipping_tone, clog2)

SINE_AMPLITUDE = 0.891
LOW_AMPLITUDE  = 0.1
NOISE_RMS      = 0.2
NOISE_BAND     = 0.88
SETTLE_FREQ    = 0.2871
CLIP_FREQ      = 0.1234
C2_UNITS       = [Fraction(u, 4) for u in range(-8, 9)]
DRIFT_CYCLES   = Fraction(1, 20)


# ============================================================================
# Schedule facts
# ============================================================================

def default_log2_period(m, log2_l):
    return log2_l - clog2(m)


def window_start(log2_l, window):
    """First frame of a window, windows being L + 256 frames apart from frame 64."""
    return FIRST_SKIP_FRAME + window * ((1 << log2_l) + WINDOW_GAP)


def near_spur(m, log2_period, units, k=1):
    """Tone at k fs/M + units fs/(M^2 PERIOD); one unit is stationary on every sub-ADC at PERIOD."""
    return Fraction(k, m) + Fraction(units) * Fraction(k, m * m << log2_period)


# ============================================================================
# Good inputs
# ============================================================================

def band_tones(count=9):
    """Tones evenly spread up to 0.88 Nyquist, the top one at 0.44 fs."""
    return [0.44 * (index + 1) / count for index in range(count)]


def good_tone(freq, seed):
    return Tone(freq, SINE_AMPLITUDE, 0.2 + seed)


def settle_tone():
    """The sinusoid that a loop converges on before a bad input and must converge on again after it."""
    return Tone(SETTLE_FREQ, SINE_AMPLITUDE, 0.3)


def noise(m, log2_l, seed):
    """Low-passed noise, a fresh realization each window, as a function of the window.

    The period covers one window's record with margin, so no window sees its own noise twice.
    """
    period = 1 << (m * ((1 << log2_l) + 1024)).bit_length()
    return lambda window: LowpassNoise(rms=NOISE_RMS, band=NOISE_BAND, seed=[seed, window], period=period)


# ============================================================================
# Bad inputs, each played after convergence on settle_tone
# ============================================================================

def mid_window_frequency(m):
    """fs/16 where it is a multiple of fs/M, otherwise fs/M."""
    return Fraction(m // 16, m) if m >= 16 else Fraction(1, m)


def aligned_tones(m):
    """k fs/M and odd k fs/2M, at k = 1 and at the largest k at or below 0.44 fs."""
    edge = max(1, int(0.44 * m))
    odd_edge = int(0.88 * m)
    odd_edge -= 1 - odd_edge % 2
    tones = {f"{k} fs/M": Fraction(k, m) for k in sorted({1, edge})}
    tones.update({f"{k} fs/2M": Fraction(k, 2 * m) for k in sorted({1, odd_edge})})
    return tones


def bad_inputs(m, log2_l, log2_period, start_frame, seed=1):
    """Bad inputs by name; start_frame is the first frame of the first bad window.

    Each is a Signal, or a function of the window for noise.
    """
    span = (1 << log2_l) + WINDOW_GAP
    stationary = near_spur(m, log2_period, 1)
    inputs = {
        "E1 stationary": Tone(stationary, LOW_AMPLITUDE, 0.5),
        "two-period tone": Tone(near_spur(m, log2_period, Fraction(3, 2)), LOW_AMPLITUDE, 0.5),
        "E2 drift 0.05": Tone(stationary + DRIFT_CYCLES / (m * span), LOW_AMPLITUDE, 0.5),
        "E4 mid-window": Sequence(m, [(0, settle_tone()),
                                      (start_frame + (1 << log2_l) // 2,
                                       Tone(mid_window_frequency(m), LOW_AMPLITUDE, 0.5))]),
    }
    for name, freq in aligned_tones(m).items():
        inputs[name] = Tone(freq, SINE_AMPLITUDE, 0.5)
    inputs["silence"] = Silence()
    inputs["clipping"] = clipping_tone(CLIP_FREQ, 2.0, 0.5)
    inputs["tone to noise"] = noise(m, log2_l, seed)
    return inputs


def c2_inputs(m, log2_period):
    """C2 sweep: 17 tones across fs/M +- 2 fs/(M^2 PERIOD) at -20 dBFS."""
    return {f"C2 {float(units):+.2f}": Tone(near_spur(m, log2_period, units), LOW_AMPLITUDE, 0.5)
            for units in C2_UNITS}


def am_carriers():
    """The skew paper's three AM carriers (373, 307 and 139 pi/512), for M = 2."""
    return AmCarriers()


def describe(signal):
    return signal.describe() if isinstance(signal, Signal) else {"kind": "lowpass_noise", "fresh": "every window"}


if __name__ == "__main__":
    for m in (2, 4, 8, 16):
        log2_period = default_log2_period(m, 13)
        for name, signal in bad_inputs(m, 13, log2_period, window_start(13, 100)).items():
            print(f"M={m:<2} {name:16} {describe(signal)}")
