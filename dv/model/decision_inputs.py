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
FULL_SCALE_LSB = 2048
WEAK_LSB       = 30
MASK_LSB       = 200
NOISY_TONE_LSB = (30, 150)
LOWPASS_EDGES  = (0.02, 0.05, 0.1)
NEAR_OFFSETS   = (-0.002, -0.001, -0.0005, 0.0, 0.0005, 0.001, 0.002)
QUARTER_UNITS  = (Fraction(-1), Fraction(-1, 2), Fraction(1, 2), Fraction(1))
HALF_UNITS     = (Fraction(1, 2), Fraction(1), Fraction(2))
MIN_LOG2_PERIOD = 6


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


def noise(m, log2_l, seed, rms=NOISE_RMS, band=NOISE_BAND):
    """Low-passed noise, a fresh realization each window, as a function of the window.

    The period covers one window's record with margin, so no window sees its own noise twice.
    """
    period = 1 << (m * ((1 << log2_l) + 1024)).bit_length()
    return lambda window: LowpassNoise(rms=rms, band=band, seed=[seed, window], period=period)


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
    period_tone = near_spur(m, log2_period, 1)
    inputs = {
        "E1 stationary": Tone(period_tone, LOW_AMPLITUDE, 0.5),
        "two-period tone": Tone(near_spur(m, log2_period, Fraction(3, 2)), LOW_AMPLITUDE, 0.5),
        "E2 drift 0.05": Tone(period_tone + DRIFT_CYCLES / (m * span), LOW_AMPLITUDE, 0.5),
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


# ============================================================================
# Bad inputs near the skip schedule's aligned frequencies
# ============================================================================

def stationary(m, log2_period, k, above=True):
    """Tone near k fs/M whose pattern on the sub-ADCs repeats from segment to segment at PERIOD, k fs/(M^2 PERIOD)
    above it or (M - k) fs/(M^2 PERIOD) below it."""
    units = k if above else k - m
    return Fraction(k, m) + Fraction(units, m * m << log2_period)


def in_band_k(m, divisor=1):
    """k of every k fs/(divisor M) from fs/(divisor M) up to 0.44 fs."""
    return range(1, int(0.44 * divisor * m) + 1)


def tone_in_noise(m, log2_l, seed, tone_lsb, noise_lsb):
    """A k = 1 stationary tone in fresh noise, both in LSB at N = 12, as a function of the window."""
    tone = Tone(stationary(m, default_log2_period(m, log2_l), 1), tone_lsb / FULL_SCALE_LSB, 0.5)
    fresh = noise(m, log2_l, seed, noise_lsb / FULL_SCALE_LSB)
    return lambda window: tone + fresh(window)


def swept_am(rate):
    """The three AM carriers with one message rate (fs) for all three."""
    carriers = AmCarriers()
    carriers.messages = [(rate, phase) for _, phase in carriers.messages]
    return carriers


def aligned_inputs(m, log2_l, seed=1):
    """Bad inputs near the aligned frequencies at the default PERIOD, by name; the name before a colon is the row.

    Stationary tones from above and below every in-band k fs/M at M = 4 to 16; two-tone masking at M = 8 and 16,
    a held stationary tone with a second one 2/(M PERIOD) or 1/(2 M PERIOD) above it; at M = 2, clean tones near fs/4
    (units of fs/(8 PERIOD)) and below fs/2 (units of fs/(4 PERIOD)) and the AM carriers with their message rate on
    fs/(4P) for every legal period P; a k = 1 stationary tone in -20 dBFS noise at M = 8 and 16; noise low-passed to
    0.02 to 0.1 fs at M = 2 and 4 (a good input, judged as the change from tone to noise).
    """
    log2_period = default_log2_period(m, log2_l)
    period = 1 << log2_period
    inputs = {}
    if m >= 4:
        for k in in_band_k(m):
            for above in (True, False):
                side = "above" if above else "below"
                inputs[f"V1 {side}: k={k}"] = Tone(stationary(m, log2_period, k, above), LOW_AMPLITUDE, 0.5)
    if m >= 8:
        first = stationary(m, log2_period, 1)
        for name, step in (("V2 +2/MP", Fraction(2, m * period)), ("V2 +1/2MP", Fraction(1, 2 * m * period))):
            inputs[name] = Tone(first, LOW_AMPLITUDE, 0.5) + Tone(first + step, LOW_AMPLITUDE, 0.1)
        for level in NOISY_TONE_LSB:
            inputs[f"S3 {level} LSB"] = tone_in_noise(m, log2_l, seed, level, MASK_LSB)
    if m == 2:
        for units in QUARTER_UNITS:
            freq = Fraction(1, 4) + units * Fraction(1, 8 * period)
            inputs[f"V3 fs/4: {float(units):+.1f}"] = Tone(freq, SINE_AMPLITUDE, 0.5)
        for units in HALF_UNITS:
            freq = Fraction(1, 2) - units * Fraction(1, 4 * period)
            inputs[f"V3 fs/2: -{float(units):.1f}"] = Tone(freq, SINE_AMPLITUDE, 0.5)
        for log2_p in range(MIN_LOG2_PERIOD, log2_period + 1):
            inputs[f"V4 AM: P={1 << log2_p}"] = swept_am(Fraction(1, 4 << log2_p))
    if m <= 4:
        for edge in LOWPASS_EDGES:
            inputs[f"S5 lowpass: {edge} fs"] = noise(m, log2_l, seed, NOISE_RMS, 2 * edge)
    return inputs


def weak_tone(m, log2_l, seed=1):
    """A WEAK_LSB stationary tone in fresh noise of MASK_LSB rms, for long runs."""
    return {"V6 weak tone": tone_in_noise(m, log2_l, seed, WEAK_LSB, MASK_LSB)}


def near_tones(m):
    """Full-scale tones around every in-band k fs/2M, NEAR_OFFSETS apart from it."""
    return [float(Fraction(k, 2 * m)) + offset for k in in_band_k(m, 2) for offset in NEAR_OFFSETS]


def describe(signal):
    return signal.describe() if isinstance(signal, Signal) else {"kind": "lowpass_noise", "fresh": "every window"}


if __name__ == "__main__":
    for m in (2, 4, 8, 16):
        log2_period = default_log2_period(m, 13)
        for name, signal in bad_inputs(m, 13, log2_period, window_start(13, 100)).items():
            print(f"M={m:<2} {name:16} {describe(signal)}")
