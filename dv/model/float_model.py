# ============================================================================
# float_model.py : floating-point yardstick of correction and estimation
# ============================================================================

import re
from functools import lru_cache
from pathlib import Path

import numpy as np

from stimulus import SubAdcArray, Tone, clog2

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "skw_filter_pkg.sv"
WINDOW_GAP = 256
BLACKMAN_HARRIS = (0.35875, 0.48829, 0.14128, 0.01168)
LEAKAGE_BINS = 5


# ============================================================================
# Differentiator filters
# ============================================================================

@lru_cache(maxsize=None)
def ideal_filters(half=64, band=0.92):
    """Least-squares differentiators of first and second order over 0 to band*pi, taps h[k] for x[n+H-k]."""
    grid = np.linspace(0, band * np.pi, 1200)
    lags = np.arange(1, half + 1)
    first = np.linalg.lstsq(2 * np.sin(np.outer(grid, lags)), grid, rcond=None)[0]
    basis = np.hstack([np.ones((len(grid), 1)), 2 * np.cos(np.outer(grid, lags))])
    second = np.linalg.lstsq(basis, -grid**2, rcond=None)[0]
    centred_first = np.r_[-first[::-1], 0.0, first]
    centred_second = np.r_[second[:0:-1], second]
    h1 = centred_first[::-1].copy()
    h2 = centred_second[::-1].copy()
    return {"name": "ideal", "hc": h1, "h1": h1, "h2": h2}


def case_tree(text, name):
    """Walks nested case blocks; returns {(outer key, ..., inner key): value}."""
    match = re.search(rf"function\s+automatic\s+int\s+{name}\s*\(.*?\);(.*?)endfunction", text, re.S)
    if match is None:
        raise ValueError(f"function {name} not found in the filter package")
    values, depth_keys = {}, []
    for raw in match.group(1).splitlines():
        line = raw.strip()
        if re.match(r"case\s*\(", line):
            depth_keys.append(None)
        elif line.startswith("endcase"):
            depth_keys.pop()
        elif line == "end":
            depth_keys[-1] = None
        else:
            item = re.match(r"(-?\d+)\s*:\s*(begin|return\s+(-?\d+)\s*;)", line)
            if item is None:
                continue
            key = int(item.group(1))
            if item.group(2) == "begin":
                depth_keys[-1] = key
            else:
                values[tuple(depth_keys[:-1] + [key])] = int(item.group(3))
    return values


def localparam(text, name):
    match = re.search(rf"localparam\s+int\s+{name}\s*=\s*(-?\d+)\s*;", text)
    if match is None:
        raise ValueError(f"localparam {name} not found in the filter package")
    return int(match.group(1))


@lru_cache(maxsize=None)
def package_filters(m, n, path=None):
    """Coefficients of the filter package as floats, with their integer taps and fraction widths."""
    text = Path(path or PACKAGE).read_text()
    hc_frac = localparam(text, "HC_FRAC")
    hc_taps = localparam(text, "HC_TAPS")
    hc_table = case_tree(text, "hc_coef")
    hc = np.array([hc_table[(k,)] for k in range(hc_taps)])
    result = {"name": "package", "hc_int": hc, "hc_frac": hc_frac, "hc": hc / 2.0**hc_frac}
    for order in (1, 2):
        taps = case_tree(text, f"h{order}_taps")[(m, n)]
        frac = case_tree(text, f"h{order}_frac")[(m, n)]
        table = case_tree(text, f"h{order}_coef")
        coefficients = np.array([table[(m, n, k)] for k in range(taps)])
        result[f"h{order}_int"] = coefficients
        result[f"h{order}_frac"] = frac
        result[f"h{order}"] = coefficients / 2.0**frac
    return result


def filters_for(m, n, kind="ideal", path=None):
    if kind == "ideal":
        return ideal_filters()
    if kind == "package":
        return package_filters(m, n, str(path) if path else None)
    raise ValueError(f"unknown filter kind {kind}")


def magnitude_error(h, order, w):
    """|(jw)^order - H(w)| for taps h[k] applied to x[n+H-k]."""
    half = (len(h) - 1) // 2
    response = np.exp(1j * np.outer(w, half - np.arange(len(h)))) @ h
    return np.abs((1j * w) ** order - response)


# ============================================================================
# Correction, the skew paper's equation (23) with a coarse first stage
# ============================================================================

def centred(x, h):
    return np.convolve(x, h, mode="same")


def correct(x, tags, skew, offset=None, gain=None, filters=None):
    """Offset, gain and two-stage Taylor skew correction; returns (output, first derivative)."""
    filters = filters or ideal_filters()
    tags = np.asarray(tags)
    x = np.asarray(x, float)
    offset = np.zeros(np.max(tags) + 1) if offset is None else np.asarray(offset, float)
    gain = np.zeros(np.max(tags) + 1) if gain is None else np.asarray(gain, float)
    tau = np.asarray(skew, float)[tags]

    y = (x - offset[tags]) * (1 + gain[tags])
    coarse = y - tau * centred(y, filters["hc"])
    first = centred(coarse, filters["h1"])
    second = centred(coarse, filters["h2"])
    return y - tau * first - tau**2 / 2 * second, first


def genie_coefficients(array):
    """Correction coefficients from the array truth, skews referenced to their mean."""
    return array.skew - array.skew.mean(), array.offset, 1 / array.gain - 1


def store_coefficients(skew=None, offset=None, gain=None):
    """Store integers (skew 2^-24 Ts, offset 2^-6 LSB, gain 2^-16) as floats."""
    convert = [(skew, 2.0**-24), (offset, 2.0**-6), (gain, 2.0**-16)]
    return [None if values is None else np.asarray(values, float) * scale for values, scale in convert]


def output_round(xf, n):
    """Output rounding and saturation to N bits, as the block presents samples."""
    return np.clip(np.floor(xf + 0.5), -(1 << (n - 1)), (1 << (n - 1)) - 1)


# ============================================================================
# Spectrum metrics
# ============================================================================

def fold(bin_index, size):
    bin_index = np.mod(bin_index, size)
    return np.where(bin_index > size // 2, size - bin_index, bin_index)


def skew_spur_bins(signal_bin, size, m):
    """Spurs at +-f_in + k fs/M (IEICE letter, Section 2), folded into the first Nyquist zone."""
    spurs = {int(fold(sign * signal_bin + k * size // m, size)) for k in range(1, m) for sign in (1, -1)}
    return sorted(spurs - {int(signal_bin)})


def offset_spur_bins(size, m):
    return sorted({int(fold(k * size // m, size)) for k in range(1, m)})


def spectrum_metrics(x, m=None, signal_bin=None, coherent=None, full_scale=None):
    """SNDR, SFDR and spur levels.

    A coherent record (integer signal bin) uses a rectangular window and single bins. Any other record uses a
    four-term Blackman-Harris window, and the signal, DC and each spur are taken over +-5 bins. DC is left out of
    the noise in both cases.
    """
    x = np.asarray(x, float)
    size = len(x)
    if coherent is None:
        coherent = signal_bin is not None and float(signal_bin).is_integer()
    if coherent:
        window, spread = np.ones(size), 0
    else:
        phase = 2 * np.pi * np.arange(size) / size
        a0, a1, a2, a3 = BLACKMAN_HARRIS
        window = a0 - a1 * np.cos(phase) + a2 * np.cos(2 * phase) - a3 * np.cos(3 * phase)
        spread = LEAKAGE_BINS
    power = np.abs(np.fft.rfft(x * window)) ** 2
    power[1:-1] *= 2
    power /= (np.sum(window) ** 2)
    if signal_bin is None:
        signal_bin = int(np.argmax(power[spread + 1:]) + spread + 1)
    signal_bin = int(round(signal_bin))

    def band(centre):
        low, high = max(centre - spread, 0), min(centre + spread, len(power) - 1)
        return slice(low, high + 1)

    signal = power[band(signal_bin)].sum()
    rest = power.copy()
    rest[band(signal_bin)] = 0
    rest[band(0)] = 0
    noise = rest.sum()

    result = {
        "size": size, "signal_bin": signal_bin, "window": "rectangular" if coherent else "blackman-harris",
        "sndr_db": float(10 * np.log10(signal / noise)),
        "sfdr_db": float(10 * np.log10(power[signal_bin] / np.max(rest))),
        "spur_bin": int(np.argmax(rest)),
    }
    if full_scale is not None:
        result["signal_dbfs"] = float(10 * np.log10(signal / (full_scale**2 / 2)))
    if m is not None:
        skew = [float(10 * np.log10(max(power[band(b)].sum(), 1e-300) / signal))
                for b in skew_spur_bins(signal_bin, size, m)]
        offset = [float(10 * np.log10(max(power[band(b)].sum(), 1e-300) / signal)) for b in offset_spur_bins(size, m)]
        result.update(skew_spur_bins=skew_spur_bins(signal_bin, size, m), skew_spurs_dbc=skew,
                      worst_skew_spur_dbc=max(skew) if skew else None, offset_spurs_dbc=offset)
    return result


def reference_sndr(output, reference):
    """SNDR against the exact input, after a least-squares fit of gain and DC."""
    basis = np.vstack([reference, np.ones_like(reference)]).T
    fit = basis @ np.linalg.lstsq(basis, output, rcond=None)[0]
    error = output - fit
    return float(10 * np.log10(np.var(fit) / np.mean(error**2)))


def skew_limited_sndr(skew, freq):
    """SNDR of a sinusoid whose only impairment is the skew spread about its mean (first order)."""
    omega = 2 * np.pi * float(freq)
    spread = np.mean((np.asarray(skew) - np.mean(skew)) ** 2)
    return float(-10 * np.log10(omega**2 * spread))


# ============================================================================
# Estimation, the skew paper's equations (6) to (16)
# ============================================================================

def u_matrix(m):
    return 2 * np.eye(m) - np.roll(np.eye(m), 1, axis=1) - np.roll(np.eye(m), -1, axis=1)


def u_pseudo_inverse(m):
    return np.linalg.pinv(u_matrix(m))


def u_integer(m):
    """12M times the pseudo-inverse as the integers u(d) = (M^2 - 1) - 6 d (M - d)."""
    distance = np.minimum(np.arange(m), m - np.arange(m))
    row = (m * m - 1) - 6 * distance * (m - distance)
    return np.array([np.roll(row, j) for j in range(m)])


def ceil_pow2(value):
    return 2.0 ** np.ceil(np.log2(value))


def mitchell(a, b, q=16):
    """Mitchell's logarithmic product of signed integers."""
    a, b = np.asarray(a, np.int64), np.asarray(b, np.int64)
    magnitude_a, magnitude_b = np.abs(a), np.abs(b)
    zero = (magnitude_a == 0) | (magnitude_b == 0)
    safe_a, safe_b = np.maximum(magnitude_a, 1), np.maximum(magnitude_b, 1)
    ka = np.frexp(safe_a.astype(float))[1].astype(np.int64) - 1
    kb = np.frexp(safe_b.astype(float))[1].astype(np.int64) - 1
    fa = np.where(q >= ka, (safe_a - (1 << ka)) << np.maximum(q - ka, 0), (safe_a - (1 << ka)) >> np.maximum(ka - q, 0))
    fb = np.where(q >= kb, (safe_b - (1 << kb)) << np.maximum(q - kb, 0), (safe_b - (1 << kb)) >> np.maximum(kb - q, 0))
    total = fa + fb
    magnitude = np.where(total < (1 << q), ((1 << q) + total) << (ka + kb), total << (ka + kb + 1)) >> q
    sign = np.sign(a) * np.sign(b)
    return np.where(zero, 0, sign * magnitude)


def leading_one_product(a, b):
    a, b = np.asarray(a, np.int64), np.asarray(b, np.int64)
    zero = (a == 0) | (b == 0)
    ka = np.frexp(np.maximum(np.abs(a), 1).astype(float))[1] - 1
    kb = np.frexp(np.maximum(np.abs(b), 1).astype(float))[1] - 1
    return np.where(zero, 0, np.sign(a) * np.sign(b) * (2.0 ** (ka + kb)))


def window_statistics(r, derivative, tags, broken, m, products="exact"):
    """Correlator sums C_m over unbroken pairs and the derivative sum S of pairs starting on tag 0."""
    first, second = r[:-1], r[1:]
    keep = ~broken
    if products == "mitchell":
        pair = mitchell(np.round(first), np.round(second)).astype(float)
        slope = leading_one_product(np.round(second), np.floor(derivative[:-1])).astype(float)
    else:
        pair = first * second
        slope = second * derivative[:-1]
    correlations = np.bincount(tags[:-1][keep], weights=pair[keep], minlength=m)
    start_zero = keep & (tags[:-1] == 0)
    return correlations, float(np.sum(slope[start_zero]))


def skew_update(correlations, slope, m, step, power_of_two=True):
    """Residue estimate of equation (16) scaled by the step; zero-sum by construction."""
    e = correlations - np.roll(correlations, 1)
    if slope <= 0:
        return np.zeros(m), e
    scale = ceil_pow2(slope) if power_of_two else slope
    return step * (u_pseudo_inverse(m) @ e) / scale, e


# ============================================================================
# Closed-loop float estimator
# ============================================================================

def skip_count(frames, period, phase, first_frame=64):
    """Skips up to and including each frame, with skip frames f >= 64 and f mod period = phase."""
    frames = np.asarray(frames, np.int64)
    first = first_frame + (phase - first_frame) % period
    return np.where(frames >= first, (frames - first) // period + 1, 0)


def run_loop(m, n, signal, cycles, log2_l=13, seed=1, array=None, filters="ideal", skew_shift=1, step=None,
             power_of_two=True, products="exact", intervention=False, log2_period=None, phase=0,
             offset_gain=False, offset_shift=2, gain_shift=2, measure_every=1, package_path=None,
             gear=False, skew_shift_max=9, gear_run_limit=8, ref_shift=3):
    """Runs the estimation and correction loop window by window; returns per-cycle figures.

    With gear set, the step shift grows as the supervisor's residue watch orders: the residue is the sum of the
    differences e normalized by the derivative term, and its running reference is an average of past residues.
    """
    array = array or SubAdcArray(m, n, seed, offset_sigma=0.0, gain_sigma=0.0)
    chosen = filters_for(m, n, filters, package_path) if isinstance(filters, str) else filters
    length = 1 << log2_l
    period = 1 << (log2_period if log2_period is not None else log2_l - clog2(m))
    base_step = 12 * m / 2 ** (clog2(m) + 4) * 2.0**-skew_shift if step is None else step
    gear_value, gear_count, residue_reference = 0, 0, None
    reach = max(len(chosen["h1"]), len(chosen["h2"])) + len(chosen["hc"])
    pad = -(-reach // m) + 2
    skew = np.zeros(m)
    offset = np.zeros(m)
    gain = np.zeros(m)
    rng = np.random.default_rng([seed, 101])
    frame0 = 64
    history = []

    for cycle in range(cycles):
        source = signal(cycle) if callable(signal) and not hasattr(signal, "evaluate") else signal
        frames = np.arange(frame0 - pad, frame0 + length + pad, dtype=np.int64)
        if intervention:
            counts = skip_count(frames, period, phase)
            skip_here = np.diff(np.r_[skip_count(frames[:1] - 1, period, phase), counts]) > 0
            skip_next = np.r_[skip_here[1:], skip_count(frames[-1:] + 1, period, phase) > counts[-1]]
            rotation = counts % m
        else:
            skip_here = np.zeros(len(frames), bool)
            skip_next = skip_here
            rotation = np.zeros(len(frames), np.int64)
        code, early, tags = array.convert(source, frames, rotation, skip_next, rng)
        u = array.u
        x = np.where(early, (code >> u << u) | (1 << (u - 1)), code).astype(float).ravel()
        tags = tags.ravel()

        xf, derivative = correct(x, tags, skew, offset, gain, chosen)
        r = output_round(xf, n)
        inner = slice(pad * m, (pad + length) * m + 1)
        window_r, window_d, window_tags = r[inner], derivative[inner], tags[inner]
        second = np.arange(pad * m + 1, pad * m + len(window_r))
        broken = (second % m == 0) & skip_here[second // m]

        correlations, slope = window_statistics(window_r, window_d, window_tags, broken, m, products)
        update, differences = skew_update(correlations, slope, m, base_step * 2.0**-gear_value, power_of_two)

        figures = {"cycle": cycle, "slope": slope, "gear": gear_value}
        if gear and slope > 0:
            residue_sum = np.sum(np.abs(differences)) / ceil_pow2(slope)
            if residue_reference is None:
                residue_reference = residue_sum
            else:
                gear_count = gear_count + 1 if residue_sum >= residue_reference else 0
                if gear_count >= gear_run_limit and skew_shift + gear_value < skew_shift_max:
                    gear_value, gear_count = gear_value + 1, 0
                residue_reference += (residue_sum - residue_reference) * 2.0**-ref_shift
        if cycle % measure_every == 0 or cycle == cycles - 1:
            measured = r[pad * m:(pad + length) * m]
            freq = getattr(source, "freq", None)
            if freq is not None:
                size = len(measured)
                figures.update(spectrum_metrics(measured, m, float(freq) * size, coherent=False))
            else:
                ideal_index = np.arange(frame0 * m, (frame0 + length) * m)
                exact = source.evaluate(ideal_index, np.full(len(ideal_index), array.skew.mean()), 0)
                figures["sndr_db"] = reference_sndr(measured, exact)
        residue = array.skew - array.skew.mean() - skew
        figures["residue_rms"] = float(np.sqrt(np.mean(residue**2)))

        if offset_gain:
            y = ((x - offset[tags]) * (1 + gain[tags]))[pad * m:(pad + length) * m]
            y_tags = tags[pad * m:(pad + length) * m]
            means = np.bincount(y_tags, weights=np.round(y), minlength=m) / length
            powers = np.bincount(y_tags, weights=np.round(y) ** 2, minlength=m) / length
            offset += 2.0**-offset_shift * (means - means.mean())
            gain += 2.0 ** -(gain_shift + 1) * (powers.mean() - powers) / ceil_pow2(powers.mean())

        skew = skew + update
        history.append(figures)
        frame0 += length + WINDOW_GAP

    return {"history": history, "skew": skew, "offset": offset, "gain": gain, "array": array,
            "filters": chosen["name"]}


def sinusoid_sweep(m, n, frequencies, cycles=100, seeds=(1,), **options):
    """Final SNDR of the loop for each sinusoid and array seed, and their mean."""
    figures = []
    for seed in seeds:
        for freq in frequencies:
            run = run_loop(m, n, Tone(freq, amplitude=0.891, phase=0.2 + seed), cycles, seed=seed, **options)
            figures.append({"seed": seed, "freq": freq, "sndr_db": run["history"][-1]["sndr_db"],
                            "settled_cycle": converged_within(run["history"])})
    return figures, float(np.mean([entry["sndr_db"] for entry in figures]))


def converged_within(history, margin_db=1.0, key="sndr_db"):
    """First cycle from which every later figure stays within margin of the final one."""
    values = [entry[key] for entry in history if key in entry]
    final = values[-1]
    for index in range(len(values)):
        if all(abs(v - final) <= margin_db for v in values[index:]):
            return index
    return len(values)


# ============================================================================
# Genie correction of a sample stream
# ============================================================================

def genie_stream(m, n, signal, frames, array=None, seed=1, filters="ideal", first_frame=64, package_path=None):
    """Raw and genie-corrected output of a run without intervention; returns both N-bit streams."""
    array = array or SubAdcArray(m, n, seed)
    chosen = filters_for(m, n, filters, package_path) if isinstance(filters, str) else filters
    pad = 8
    frame_index = np.arange(first_frame - pad, first_frame + frames + pad, dtype=np.int64)
    rotation = np.zeros(len(frame_index), np.int64)
    code, _, tags = array.convert(signal, frame_index, rotation, np.zeros(len(frame_index), bool),
                                  np.random.default_rng([seed, 202]))
    x, tags = code.ravel().astype(float), tags.ravel()
    skew, offset, gain = genie_coefficients(array)
    xf, _ = correct(x, tags, skew, offset, gain, chosen)
    inner = slice(pad * m, (pad + frames) * m)
    return x[inner], output_round(xf, n)[inner]
