# ============================================================================
# skw_model_metrics.py : SNDR and SFDR of an output record
# ============================================================================

import numpy as np

DC_GUARD      = 1
LEAKAGE_GUARD = 6


def blackman_harris(length):
    weights = (0.35875, 0.48829, 0.14128, 0.01168)
    index = np.arange(length)
    return sum((-1) ** i * w * np.cos(2 * np.pi * i * index / length) for i, w in enumerate(weights))


def tone_metrics(samples, frequency=None):
    # coherent tones (an integer number of cycles) use a rectangular window and one bin,
    # any other tone a Blackman-Harris window and a guard of LEAKAGE_GUARD bins
    samples = np.asarray(samples, dtype=np.float64)
    length = len(samples)
    cycles = None if frequency is None else frequency * length
    coherent = cycles is not None and abs(cycles - round(cycles)) < 1e-9
    if coherent:
        spectrum = np.abs(np.fft.rfft(samples)) ** 2
        guard = 0
        signal_bin = int(round(cycles)) % length
        signal_bin = min(signal_bin, length - signal_bin)
        dc_guard = 0
    else:
        spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * blackman_harris(length))) ** 2
        guard = LEAKAGE_GUARD
        dc_guard = LEAKAGE_GUARD
        if cycles is None:
            signal_bin = int(np.argmax(spectrum[dc_guard + 1:])) + dc_guard + 1
        else:
            signal_bin = int(round(cycles))
    low, high = max(signal_bin - guard, 0), signal_bin + guard + 1
    signal = spectrum[low:high].sum()
    rest = spectrum.copy()
    rest[:dc_guard + 1] = 0.0
    rest[low:high] = 0.0
    noise = rest.sum()
    lobes = np.convolve(rest, np.ones(2 * guard + 1), mode="same") if guard else rest
    spur = lobes.max() if lobes.size else 0.0
    return {
        "sndr_db":   10 * np.log10(signal / noise) if noise > 0 else np.inf,
        "sfdr_db":   10 * np.log10(signal / spur) if spur > 0 else np.inf,
        "coherent":  coherent,
        "bin":       signal_bin,
        "length":    length,
    }
