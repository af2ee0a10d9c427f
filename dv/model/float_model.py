# ============================================================================
# float_model.py : floating-point yardstick of correction and estimation
# ============================================================================

import re
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

from skw_model_filters import third_order_default
from stimulus import Signal, SubAdcArray, clog2

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "skw_filter_pkg.sv"
BLACKMAN_HARRIS = (0.35875, 0.48829, 0.14128, 0.01168)
LEAKAGE_BINS = 5

# window timing, field ranges and store widths of the specification
WINDOW_GAP         = 256
FIRST_WINDOW_FRAME = 64
RATES              = 3
LOG2_L_RANGE       = (10, 16)
LOG2_PERIOD_LOW    = 2
RESIDUE_LIMIT      = 2**32 - 1
MISS_LIMIT         = 15
NORM_LIMIT         = 2**32 - 1
SKEW_STORE_WIDTH   = 22
OFFSET_BANK_WIDTH  = 16
GAIN_BANK_WIDTH    = 16
LOOPS              = ("skew", "offset", "gain")

# segment taper, split guard and quality step
TAPER_BITS         = 4
SPLIT_FLOOR_SHIFT  = 6
SPLIT_HOLD_WINDOWS = 2
QUALITY_BIAS       = 4
QUALITY_MAX        = 6
TAPER_LOG2_PERIOD  = 6
QUARTER_FACTOR     = 2
QUARTER_FACTOR_TWO = 8
FLOOR_SHIFT_RESET  = 1
FLOOR_SHIFT_TWO    = 3
GAP_SKIP_FIRST     = 128

# skip phase dither, a 16-bit Galois LFSR of x^16 + x^14 + x^13 + x^11 + 1
DITHER_SEED        = 0xACE1
DITHER_TAPS        = 0xB400


# ============================================================================
# Differentiator filters
# ============================================================================

@lru_cache(maxsize=None)
def ideal_filters(half=64, band=0.92, third_order=False):
    """Least-squares differentiators of first, second and third order over 0 to band*pi, taps h[k] for x[n+H-k].

    With third_order the set holds the second-order coarse stage and h3 too, its coarse filters being the ideal
    derivatives themselves, so the coarse stage's second-order residual cancels."""
    grid = np.linspace(0, band * np.pi, 1200)
    lags = np.arange(1, half + 1)
    sines = 2 * np.sin(np.outer(grid, lags))
    first = np.linalg.lstsq(sines, grid, rcond=None)[0]
    basis = np.hstack([np.ones((len(grid), 1)), 2 * np.cos(np.outer(grid, lags))])
    second = np.linalg.lstsq(basis, -grid**2, rcond=None)[0]
    third = np.linalg.lstsq(sines, -grid**3, rcond=None)[0]
    h1 = np.r_[-first[::-1], 0.0, first][::-1].copy()
    h2 = np.r_[second[:0:-1], second][::-1].copy()
    h3 = np.r_[-third[::-1], 0.0, third][::-1].copy()
    filters = {"name": "ideal", "hc": h1, "h1": h1, "h2": h2, "third_order": third_order}
    if third_order:
        filters.update(hc2=h2, gin=h1, gout=h1, h3=h3)
    return filters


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
def package_filters(m, n, path=None, third_order=False):
    """Coefficients of the filter package as floats, with their integer taps and fraction widths. With third_order
    the coarse second-order set (hc2, gin, gout) and h3 of (M, N) are read too."""
    text = Path(path or PACKAGE).read_text()
    result = {"name": "package", "third_order": third_order}

    def coarse_set(name, prefix):
        frac = localparam(text, f"{prefix}_FRAC")
        table = case_tree(text, f"{name}_coef")
        taps = np.array([table[(k,)] for k in range(localparam(text, f"{prefix}_TAPS"))])
        result.update({f"{name}_int": taps, f"{name}_frac": frac, name: taps / 2.0**frac})

    def pair_set(name):
        count = case_tree(text, f"{name}_taps").get((m, n), 0)
        if not count:
            raise ValueError(f"the filter package holds no {name} for M={m} N={n}")
        frac = case_tree(text, f"{name}_frac")[(m, n)]
        table = case_tree(text, f"{name}_coef")
        taps = np.array([table[(m, n, k)] for k in range(count)])
        result.update({f"{name}_int": taps, f"{name}_frac": frac, name: taps / 2.0**frac})

    coarse_set("hc", "HC")
    pair_set("h1")
    pair_set("h2")
    if third_order:
        coarse_set("hc2", "HC2")
        coarse_set("gin", "GIN")
        coarse_set("gout", "GOUT")
        pair_set("h3")
    return result


def filters_for(m, n, kind="ideal", path=None, third_order=None):
    """Ideal or package filters of (M, N), with the third-order term as THIRD_ORDER sets it by default."""
    if third_order is None:
        third_order = third_order_default(n)
    if kind == "ideal":
        return ideal_filters(third_order=third_order)
    if kind == "package":
        return package_filters(m, n, str(path) if path else None, third_order)
    raise ValueError(f"unknown filter kind {kind}")


def filter_reach(filters):
    # samples either side that the coarse and fine stages read together, in taps
    fine = [len(filters["h1"]), len(filters["h2"])]
    coarse = [len(filters["hc"])]
    if filters.get("third_order"):
        fine.append(len(filters["h3"]))
        coarse += [len(filters["hc2"]), len(filters["gin"]) + len(filters["gout"])]
    return max(fine) + max(coarse)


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
    """Offset, gain and two-stage Taylor skew correction; returns (output, first derivative).

    With a third-order filter set the coarse stage is y - tau (hc * y) - tau^2/2 (hc2 * y) + tau (gout * (tau
    (gin * y))), each tau that of its own sample, and the fine stage gains -tau^3/6 (h3 * yc)."""
    filters = filters or ideal_filters()
    tags = np.asarray(tags)
    x = np.asarray(x, float)
    offset = np.zeros(np.max(tags) + 1) if offset is None else np.asarray(offset, float)
    gain = np.zeros(np.max(tags) + 1) if gain is None else np.asarray(gain, float)
    tau = np.asarray(skew, float)[tags]
    third_order = filters.get("third_order", False)

    y = (x - offset[tags]) * (1 + gain[tags])
    coarse = y - tau * centred(y, filters["hc"])
    if third_order:
        coarse += -tau**2 / 2 * centred(y, filters["hc2"]) + tau * centred(tau * centred(y, filters["gin"]),
                                                                            filters["gout"])
    first = centred(coarse, filters["h1"])
    second = centred(coarse, filters["h2"])
    output = y - tau * first - tau**2 / 2 * second
    if third_order:
        output -= tau**3 / 6 * centred(coarse, filters["h3"])
    return output, first


def genie_coefficients(array):
    """Correction coefficients from the array truth, skews referenced to their mean."""
    return array.skew - array.skew.mean(), array.offset, 1 / array.gain - 1


def store_coefficients(skew=None, offset=None, gain=None):
    """Bank integers (skew 2^-24 Ts, offset 2^-6 LSB, gain 2^-16) as floats."""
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


# ============================================================================
# Loop settings and skip schedule
# ============================================================================

@dataclass
class LoopSettings:
    """Register fields at their reset values, and switches for the loop rules.

    The defaults follow the specification: a rate whose miss count reaches hold_limit (HOLD_LIMIT) is left out of
    the agreement check, REF carries ref_fraction_bits (REF_FRAC) fraction bits and its update rounds toward the
    residue (ref_round_up), steady_rise 3 is the climb rule, where a window with R > REF + (REF >> climb_margin) and
    a positive direction product completes no good run while the rise run and its rollback stay as they were, and
    saturation_rollback orders a rollback after ROLL_RUN decisions whose skew update is held by saturation.
    snapshot_guard keeps a good window after a rollback until REF is within twice the residue recorded with the
    snapshot, for at most 8 << REF_SHIFT applied windows.

    Earlier rules, for comparison: hold_limit 0 holds a loop while any other entry is invalid; starved_entry_kept
    keeps a starved rate's valid entry in the check, and starved_needs_entry keeps a starved rate in the check while
    no other rate's entry is valid; ref_fraction_bits 0 keeps REF an integer and ref_round_up off floors its update;
    climb_margin 0 makes every window with R > REF a climb window; steady_rise 0 lets only rise windows break the
    good run, steady_rise 1 counts every climb window as a rise window, and steady_rise 2 does so only at gear 0.
    With store_extra_bits 0, shared_gear, doubling_gear, consistent_growth, rollback_drops_gear, phase_dither and
    rise_rollback off the offset and gain stores have no extra fraction bits, their shifts ignore the gear, the gear
    steps every GEAR_RUN counted windows, growth needs no two-sided residue agreement, every growth window clears the
    gear, no rise run orders a rollback, and the skip phase is PHASE in every window.

    Other studied rules, off at their defaults: rate_count 2 cycles the skip period through PERIOD and PERIOD/2 only;
    sign_gear raises the gear on windows whose direction product with the last applied window is not positive
    (every GEAR_RUN << gear of them) and lowers it after gear_down_run consecutive positive ones; own_gears gives the
    offset and gain loops gears of their own, driven the same way by the count of entries whose update keeps its
    sign from the last applied update of that loop, up to side_gear_max; jump_gear > 0 withholds the skew update of a
    jump that is not a growth window and raises the gear by that many steps.

    Candidate rules for the band edge and aligned tones, off at their defaults. skip_cut > 0 weights every pair,
    derivative product and offset and gain sample by a raised-cosine taper over the skip_cut frames (at most a
    quarter of the piece) at each end of every segment between skips and at both window edges, with TAPER_BITS-bit
    weights taken per frame, so every sub-ADC gets the same total weight. With split_guard or quality_step every
    segment is split into two pieces at its middle, which is tapered too, because a hard edge there leaks the
    band-edge tone into the half difference. split_guard > 0 holds all three loops in a window, and in the next
    SPLIT_HOLD_WINDOWS accepted ones, when any loop's estimate stands 2^SPLIT_FLOOR_SHIFT above its alternating sum
    (a noise floor in which a tone near k fs/M cancels from frame to frame) and its half difference exceeds
    2^-split_guard of it. quality_step adds to each loop's shift the log2 ratio of its alternating sum to its
    estimate plus QUALITY_BIAS, within 0 to QUALITY_MAX, so an estimate made of noise moves the coefficients less.

    Revised candidate rules, each off at its default, so the rules above stay as they were. taper_edges off measures a
    frame's taper distance from piece edges only, d = min(i, Q-1-i), because the window-edge terms leave the sub-ADCs
    with unequal weight per segment position and a tone at k fs/2M or k fs/M then no longer cancels. split_floor
    "quarter" takes the quarter split (+1 on the first and last quarter of every segment, -1 on its middle half) as
    the floor in place of the alternating sum, and a loop disagrees when its half difference exceeds 2^-split_guard
    of its estimate and quarter_factor times its quarter split; the quarter split cancels a phase ramp that is linear
    over the segment but carries the same noise and taper ripple as the half difference. quarter_factor 0 takes
    QUARTER_FACTOR, or QUARTER_FACTOR_TWO at M = 2, where each loop's vector has one degree of freedom and the ratio
    of two noise-only norms exceeds 2 in about 30% of windows and 8 in about 8%. own_holds gives every loop
    its own hold counter, so only the loops that disagree are held. dexp_unweighted compares k - TAPER_BITS with
    DEXP_MIN and DEXP_MAX under the taper, as the weights raise k by up to TAPER_BITS. With a taper, the shortest skip
    period of the cycle must be at least 2^TAPER_LOG2_PERIOD, so the taper is at least 8 frames long and its first
    weight is 0. window_aligned places a skip on the first frame of every window in place of PHASE and the dither, so
    the window edges fall on segment ends, where the taper is already zero, and every segment of the window is whole.

    Rules of the alternating aligned schedule, off at their defaults. alternate_periods takes PERIOD in even windows
    and PERIOD/2 in odd ones, so no tone stays lined up with the skips in every window. gap_skips "grid" keeps the
    aligned skip grid running through the gap, "dither" places d = D mod M consecutive skips from gap offset
    GAP_SKIP_FIRST instead, D being the dither state of the window, so the rotation at the next window start moves by
    a random amount, and "none" places no skip in the gap. split_floor "parity" takes the segment-parity split (+1 on
    even segments of the window, -1 on odd ones) as the floor, and a loop disagrees when its half difference exceeds
    2^-split_guard of its estimate (GUARD_SHIFT) and 2^floor_shift times its parity split (FLOOR_SHIFT); a tone lined
    up with the skips gives the same contribution in every segment, so it cancels in the parity split but not in the
    half difference. floor_shift None takes FLOOR_SHIFT_RESET, or FLOOR_SHIFT_TWO at M = 2. hold_windows
    (HOLD_WINDOWS) is loaded into the shared hold count by a disagreement, None taking SPLIT_HOLD_WINDOWS. Under the
    alternating periods LOG2_PERIOD itself must be at least TAPER_LOG2_PERIOD, as PERIOD/2 still gives a taper of
    4 frames. The derivative bounds of that schedule are moved by dexp_min (DEXP_MIN 12) rather than dexp_unweighted.
    """

    log2_l:              int  = 13
    log2_period:         int  = None
    phase:               int  = 0
    intervention:        bool = True
    skew_enable:         bool = True
    offset_enable:       bool = True
    gain_enable:         bool = True
    skew_shift:          int  = 1
    skew_shift_max:      int  = 12
    offset_shift:        int  = 2
    gain_shift:          int  = 2
    gear_run:            int  = 1
    agree_shift:         int  = 1
    ref_shift:           int  = 2
    snap_run:            int  = 4
    roll_run:            int  = 3
    growth_shift:        int  = 2
    clip_max:            int  = 64
    dexp_min:            int  = 8
    dexp_max:            int  = 63
    pwr_min_exp:         int  = None
    store_extra_bits:    int  = 16
    shared_gear:         bool = True
    doubling_gear:       bool = True
    consistent_growth:   bool = True
    rollback_drops_gear: bool = True
    phase_dither:        bool = True
    rise_rollback:       bool = True
    rate_count:          int  = 3
    sign_gear:           bool = False
    gear_down_run:       int  = 2
    hold_limit:          int  = 2
    ref_fraction_bits:   int  = 15
    ref_round_up:        bool = True
    steady_rise:         int  = 3
    climb_margin:        int  = 3
    saturation_rollback: bool = True
    snapshot_guard:      bool = True
    starved_entry_kept:  bool = False
    starved_needs_entry: bool = False
    own_gears:           bool = False
    jump_gear:           int  = 0
    side_gear_max:       int  = 10
    skip_cut:            int  = 0
    split_guard:         int  = 0
    quality_step:        bool = False
    taper_edges:         bool = True
    split_floor:         str  = "alternating"
    quarter_factor:      int  = 0
    own_holds:           bool = False
    dexp_unweighted:     bool = False
    window_aligned:      bool = False
    alternate_periods:   bool = False
    gap_skips:           str  = "grid"
    floor_shift:         int  = None
    hold_windows:        int  = None


def schedule_log2_period(m, settings):
    """LOG2_PERIOD of the settings, LOG2_L - clog2(M) when it is not given."""
    return settings.log2_l - clog2(m) if settings.log2_period is None else settings.log2_period


def schedule_fault(m, settings):
    """Why the schedule of these settings cannot be configured, or None when it can.

    LOG2_L and LOG2_PERIOD must lie in the specification's ranges. A taper (skip_cut) also needs a skip period of
    at least 2^TAPER_LOG2_PERIOD at PERIOD/2^(rate_count - 1), the shortest period of the cycle, and at PERIOD
    under the alternating periods, whose PERIOD/2 runs a taper of 4 frames.
    """
    log2_l, log2_period = settings.log2_l, schedule_log2_period(m, settings)
    if not LOG2_L_RANGE[0] <= log2_l <= LOG2_L_RANGE[1]:
        return f"LOG2_L {log2_l} is outside {LOG2_L_RANGE[0]} to {LOG2_L_RANGE[1]}"
    if not LOG2_PERIOD_LOW <= log2_period <= log2_l - clog2(m):
        return f"LOG2_PERIOD {log2_period} is outside {LOG2_PERIOD_LOW} to LOG2_L - clog2(M) = {log2_l - clog2(m)}"
    if not settings.skip_cut or not settings.intervention:
        return None
    steps = 0 if settings.alternate_periods else settings.rate_count - 1
    if log2_period - steps >= TAPER_LOG2_PERIOD:
        return None
    name = f"PERIOD/{1 << steps}" if steps else "PERIOD"
    return (f"{name} is 2^{log2_period - steps} at LOG2_PERIOD {log2_period}, below the taper's shortest skip "
            f"period 2^{TAPER_LOG2_PERIOD}")


class SkipSchedule:
    """Windows from frame 64, L + 256 frames apart; skip period PERIOD, PERIOD/2, PERIOD/4 by window."""

    def __init__(self, m, settings):
        fault = schedule_fault(m, settings)
        if fault:
            raise ValueError(fault)
        self.m = m
        self.length = 1 << settings.log2_l
        self.span = self.length + WINDOW_GAP
        self.log2_period = schedule_log2_period(m, settings)
        self.phase = settings.phase
        self.enabled = settings.intervention
        self.dither = settings.phase_dither
        self.rates = settings.rate_count
        self.states = [DITHER_SEED]
        self.taper_edges = settings.taper_edges
        self.aligned = settings.window_aligned
        self.alternate = settings.alternate_periods
        self.gap_skips = settings.gap_skips if self.aligned else "grid"
        self.counts = []

    def window_start(self, window):
        return FIRST_WINDOW_FRAME + window * self.span

    def period(self, window):
        window = np.asarray(window)
        return 1 << (self.log2_period - (window % 2 if self.alternate else window % self.rates))

    def dither_state(self, window):
        window = np.asarray(window, np.int64)
        while len(self.states) <= int(np.max(window, initial=0)):
            state = self.states[-1]
            self.states.append((state >> 1) ^ (DITHER_TAPS if state & 1 else 0))
        return np.asarray(self.states, np.int64)[window]

    def window_phase(self, window):
        """PHASE, plus the dither state of the window when dithering."""
        window = np.asarray(window, np.int64)
        if self.aligned:
            return self.window_start(window)
        if not self.dither:
            return np.full(window.shape, self.phase, np.int64)
        return self.phase + self.dither_state(window)

    def skip(self, frames):
        frames = np.asarray(frames, np.int64)
        if not self.enabled:
            return np.zeros(frames.shape, bool)
        window = np.maximum(frames - FIRST_WINDOW_FRAME, 0) // self.span
        started = frames >= FIRST_WINDOW_FRAME
        grid = (frames - self.window_phase(window)) % self.period(window) == 0
        if self.gap_skips == "grid":
            return started & grid

        # gap skips
        offset = frames - self.window_start(window)
        skips = started & grid & (offset < self.length)
        if self.gap_skips == "dither":
            gap = offset - self.length - GAP_SKIP_FIRST
            skips |= started & (gap >= 0) & (gap < self.dither_state(window) % self.m)
        return skips

    def frame_marks(self, window, cut, pieces=1):
        """Taper weight, segment quarter (0 to 3) and segment parity of each measured frame of a window.

        A frame's distance to the nearest segment end counts from the skip slots of the window's own schedule, from
        both window edges unless taper_edges is off and, with pieces 2, from the middle of every segment. Without
        intervention the window is one segment.
        """
        offset = np.arange(self.length)
        period, position, segment = self.length, offset, np.zeros(self.length, np.int64)
        if self.enabled:
            period = int(self.period(window))
            shifted = self.window_start(window) + offset - int(self.window_phase(window))
            position, segment = shifted % period, shifted // period
        piece = max(period // pieces, 1)
        inside = position % piece
        edge = np.minimum(inside, piece - 1 - inside)
        if self.taper_edges:
            edge = np.minimum(edge, np.minimum(offset, self.length - 1 - offset))
        cut = min(cut, piece >> 2)
        weight = taper_weights(cut)[np.minimum(edge, cut)] if cut else np.ones(self.length, np.int64)
        return weight, position * 4 // period, segment & 1

    def skips_before(self, frame):
        """Number of skip frames from frame 64 up to frame - 1."""
        if not self.enabled or frame <= FIRST_WINDOW_FRAME:
            return 0
        if self.gap_skips != "grid":
            return self.counted_skips_before(frame)
        windows = np.arange((frame - 1 - FIRST_WINDOW_FRAME) // self.span + 1)
        low = self.window_start(windows)
        high = np.minimum(self.window_start(windows + 1), frame)
        period = self.period(windows)
        first = self.window_phase(windows) % period
        return int(np.sum((high - 1 - first) // period - (low - 1 - first) // period))

    def counted_skips_before(self, frame):
        """skips_before by counting the skip frames of every earlier window, kept from call to call."""
        window = (frame - 1 - FIRST_WINDOW_FRAME) // self.span
        while len(self.counts) < window:
            start = self.window_start(len(self.counts))
            self.counts.append(int(np.sum(self.skip(np.arange(start, start + self.span)))))
        start = self.window_start(window)
        return sum(self.counts[:window]) + int(np.sum(self.skip(np.arange(start, frame))))


# ============================================================================
# Closed loop: estimation, agreement, supervisor and decision per window
# ============================================================================

@lru_cache(maxsize=None)
def taper_weights(cut):
    """Raised-cosine weights in units of 2^-TAPER_BITS for distances 0 to cut - 1, then the full weight."""
    distance = np.arange(cut)
    ramp = np.floor(2**TAPER_BITS * np.sin(np.pi * (distance + 0.5) / (2 * cut)) ** 2 + 0.5).astype(np.int64)
    return np.r_[ramp, 1 << TAPER_BITS]


def split_patterns(weight, quarter, floor="alternating", odd=None):
    """Frame weights alone, with the sign of the segment half, and with the floor's signs: alternating from frame to
    frame, +1 on the outer quarters of the segment and -1 on its middle half, or +1 on even segments and -1 on odd
    ones."""
    quarter = np.asarray(quarter)
    sign = 1 - 2 * (quarter >> 1)
    if floor == "quarter":
        other = np.where((quarter == 0) | (quarter == 3), 1, -1)
    elif floor == "parity":
        other = 1 - 2 * np.asarray(odd)
    else:
        other = 1 - 2 * (np.arange(len(weight)) & 1)
    return np.stack([weight, weight * sign, weight * other])


def pattern_norms(vectors):
    """L1 norm of each pattern's vector as integers."""
    return [int(value) for value in np.sum(np.abs(vectors), axis=-1)]


def shift_right(values, shift):
    """Arithmetic shift right of integers, a left shift for a negative amount."""
    values = np.asarray(values, np.int64)
    return values >> shift if shift >= 0 else values << -shift


def in_range(values, width):
    return bool(np.all((values >= -(1 << (width - 1))) & (values < (1 << (width - 1)))))


def saturate16(values):
    return np.clip(values, -(1 << 15), (1 << 15) - 1)


def clip_marks(code, early, n, unresolved):
    """Samples whose resolved bits all sit at one rail; an early-terminated word leaves its U low bits open."""
    shift = np.where(early, unresolved, 0)
    upper = np.asarray(code, np.int64) >> shift
    return (upper == -(1 << (n - 1)) >> shift) | (upper == ((1 << (n - 1)) - 1) >> shift)


def gain_truth(array):
    """Gains that equalize sub-ADC powers at zero sum, the fixed point of the gain loop."""
    inverse = 1 / array.gain
    return inverse / inverse.mean() - 1


class CalibrationLoop:
    """Window-level closed loop with integer estimator arithmetic and floating-point correction.

    Correlator sums, solver, offset and gain updates, agreement check and supervisor follow the integer rules of the
    specification. The correction path (offset, gain, coarse and fine stages) is computed in floating point from the
    integer store values, without the intermediate roundings of y, tau1, tau2 and the filter outputs.
    """

    def __init__(self, m, n, settings=None, array=None, seed=1, filters="ideal", products="mitchell",
                 package_path=None):
        self.m, self.n, self.lm = m, n, clog2(m)
        self.settings = settings or LoopSettings()
        self.array = array or SubAdcArray(m, n, seed)
        self.filters = filters_for(m, n, filters, package_path) if isinstance(filters, str) else filters
        self.products = products
        self.schedule = SkipSchedule(m, self.settings)
        self.rng = np.random.default_rng([seed, 101])
        reach = filter_reach(self.filters)
        self.pad = -(-reach // m) + 2
        self.u_table = u_integer(m).astype(np.int64)
        extra = self.settings.store_extra_bits
        self.widths = {"skew": SKEW_STORE_WIDTH, "offset": OFFSET_BANK_WIDTH + extra,
                       "gain": GAIN_BANK_WIDTH + extra}
        self.window = 0
        self.store = {name: np.zeros(m, np.int64) for name in LOOPS}
        self.snapshot = {name: values.copy() for name, values in self.store.items()}
        self.rates = self.settings.rate_count
        self.history = [None] * self.rates
        self.misses = [0] * self.rates
        self.split_hold = 0
        self.split_holds = dict.fromkeys(LOOPS, 0)
        self.records = []
        self.previous_residue = np.zeros(m, np.int64)
        self.restart_supervisor()

    def restart_supervisor(self, rollback=False):
        self.reference, self.reference_valid = 0, False
        self.good_run = self.growth_run = self.rise_run = self.gear_run = self.gear = 0
        self.saturation_run = 0
        self.guard, self.guard_count = rollback and self.settings.snapshot_guard, 0
        if not rollback:
            self.snapshot_residue = 0
        self.agree_run = 0
        self.side_gears = {name: {"gear": 0, "run": 0, "agree": 0, "signs": None} for name in ("offset", "gain")}

    # ------------------------------------------------------------------------
    # Measurement
    # ------------------------------------------------------------------------

    def convert(self, source):
        m = self.m
        start = self.schedule.window_start(self.window)
        frames = np.arange(start - self.pad, start + self.schedule.length + self.pad, dtype=np.int64)
        skip_here = self.schedule.skip(frames)
        skip_next = self.schedule.skip(frames + 1)
        rotation = (self.schedule.skips_before(int(frames[0])) + np.cumsum(skip_here)) % m
        code, early, tags = self.array.convert(source, frames, rotation, skip_next, self.rng)
        unresolved = self.array.u
        filled = np.where(early, (code >> unresolved << unresolved) | (1 << (unresolved - 1)), code)
        return frames, code.ravel(), early.ravel(), filled.ravel().astype(float), tags.ravel(), skip_here

    def measure(self, source):
        m, n = self.m, self.n
        frames, code, early, x, tags, skip_here = self.convert(source)
        skew, offset, gain = self.applied()
        y = (x - offset[tags]) * (1 + gain[tags])
        xf, derivative = correct(x, tags, skew, offset, gain, self.filters)
        r = output_round(xf, n).astype(np.int64)

        # pairs whose second sample opens a skip frame are broken
        first, last = self.pad * m, (self.pad + self.schedule.length) * m
        second = np.arange(first + 1, last + 1)
        unbroken = ~((second % m == 0) & skip_here[second // m])
        pair_tags = tags[first:last]
        if self.products == "mitchell":
            pairs = mitchell(r[first:last], r[first + 1:last + 1])
            slopes = leading_one_product(r[first + 1:last + 1], np.floor(derivative[first:last]).astype(np.int64))
        else:
            pairs = r[first:last] * r[first + 1:last + 1]
            slopes = r[first + 1:last + 1] * derivative[first:last]

        # frame weights, and the half and alternating patterns when a rule reads them
        s = self.settings
        split = bool(s.split_guard or s.quality_step)
        weight, quarter, odd = self.schedule.frame_marks(self.window, s.skip_cut, 2 if split else 1)
        patterns = split_patterns(weight, quarter, s.split_floor, odd)
        if not split:
            patterns = patterns[:1]
        sample_weights = np.repeat(patterns, m, axis=1).astype(float)
        rounded = np.floor(y[first:last] + 0.5)

        def sums(values, selected, chosen_tags):
            return np.stack([np.round(np.bincount(chosen_tags, weights=values * pattern[selected], minlength=m))
                             .astype(np.int64) for pattern in sample_weights])

        correlations = sums(pairs[unbroken], unbroken, pair_tags[unbroken])
        everything = np.ones(len(pair_tags), bool)
        first_sums = sums(rounded, everything, pair_tags)
        second_sums = sums(rounded**2, everything, pair_tags)
        slope_pairs = unbroken & (pair_tags == 0)
        slope = float(np.sum(slopes[slope_pairs] * sample_weights[0][slope_pairs]))
        clipped = int(np.sum(clip_marks(code[first:last], early[first:last], n, self.array.u)))
        return {"frames": frames, "output": r[first:last], "correlations": correlations[0], "slope": slope,
                "first_sums": first_sums[0], "second_sums": second_sums[0], "clipped": int(clipped),
                "patterns": {"skew": correlations, "offset": first_sums, "gain": second_sums}}

    # ------------------------------------------------------------------------
    # Solver and offset and gain updates
    # ------------------------------------------------------------------------

    def split_norms(self, measurement):
        """Norms of each loop's estimate over the whole window, of the half difference and of the alternating sum."""
        m, norms = self.m, {}
        patterns = measurement.get("patterns")
        if patterns is None or len(patterns["skew"]) < 3:
            return None
        norms["skew"] = pattern_norms(patterns["skew"] - np.roll(patterns["skew"], 1, axis=1))
        for name in ("offset", "gain"):
            norms[name] = pattern_norms(m * patterns[name] - patterns[name].sum(axis=1, keepdims=True))
        return norms

    def split_held(self, norms):
        """Loops whose half difference exceeds 2^-split_guard of the estimate, and whose estimate stands
        2^SPLIT_FLOOR_SHIFT above its alternating sum, or whose half difference exceeds quarter_factor times its
        quarter split, or 2^floor_shift times its parity split."""
        s = self.settings
        if not s.split_guard or not s.intervention or norms is None:
            return set()
        if s.split_floor == "parity":
            shift = s.floor_shift
            if shift is None:
                shift = FLOOR_SHIFT_TWO if self.m == 2 else FLOOR_SHIFT_RESET
            return {name for name, (whole, half, parity) in norms.items()
                    if half > whole >> s.split_guard and half > parity << shift}
        if s.split_floor == "quarter":
            factor = s.quarter_factor or (QUARTER_FACTOR_TWO if self.m == 2 else QUARTER_FACTOR)
            return {name for name, (whole, half, quarter) in norms.items()
                    if half > whole >> s.split_guard and half > factor * quarter}
        return {name for name, (whole, half, alternate) in norms.items()
                if whole > alternate << SPLIT_FLOOR_SHIFT and half > whole >> s.split_guard}

    def split_decisions(self, disagree):
        """Loops held by the split guard in this window; one hold counter for all loops, or one per loop."""
        if self.settings.own_holds:
            held = {name for name in LOOPS if name in disagree or self.split_holds[name]}
            for name in LOOPS:
                self.split_holds[name] = SPLIT_HOLD_WINDOWS if name in disagree else max(self.split_holds[name] - 1, 0)
            return held
        windows = SPLIT_HOLD_WINDOWS if self.settings.hold_windows is None else self.settings.hold_windows
        held = set(LOOPS) if disagree or self.split_hold else set()
        self.split_hold = windows if disagree else max(self.split_hold - 1, 0)
        return held

    def quality_shifts(self, norms):
        """Extra shift per loop from the bit lengths of its alternating sum and its estimate."""
        if not self.settings.quality_step or norms is None:
            return dict.fromkeys(LOOPS, 0)
        return {name: min(max(alternate.bit_length() - whole.bit_length() + QUALITY_BIAS, 0), QUALITY_MAX)
                for name, (whole, _, alternate) in norms.items()}

    def solve(self, measurement):
        s, m, lm = self.settings, self.m, self.lm
        norms = self.split_norms(measurement)
        quality = self.quality_shifts(norms)
        weight_bits = TAPER_BITS if s.skip_cut else 0
        differences = measurement["correlations"] - np.roll(measurement["correlations"], 1)
        slope = measurement["slope"]
        solution = {"k": None, "residue": None, "rho": None, "skew": None, "split_norms": norms,
                    "quality": quality}
        if slope > 0:
            exponent = clog2(int(slope))
            base_shift = exponent + lm + 4 - 24
            rho = shift_right(differences, base_shift)
            step = min(s.skew_shift + self.gear + quality["skew"], s.skew_shift_max)
            scaled = shift_right(differences, base_shift + step)
            solution.update(k=exponent, rho=rho, residue=min(int(np.sum(np.abs(rho))), RESIDUE_LIMIT),
                            skew=self.u_table @ scaled)

        # offset and gain updates
        log2_l, extra = s.log2_l, s.store_extra_bits
        gear = self.gear if s.shared_gear else 0
        offset_gear = self.side_gears["offset"]["gear"] if s.own_gears else gear
        gain_gear = self.side_gears["gain"]["gear"] if s.own_gears else gear
        first = shift_right(measurement["first_sums"],
                            log2_l + lm + s.offset_shift + offset_gear - 6 - extra + weight_bits + quality["offset"])
        power = clog2(int(np.sum(measurement["second_sums"]))) - log2_l - lm - weight_bits
        second = shift_right(measurement["second_sums"], log2_l + lm + s.gain_shift + gain_gear + power + 1 - 16
                             - extra + weight_bits + quality["gain"])
        solution.update(offset=m * first - first.sum(), gain=second.sum() - m * second, power=power)
        return solution

    def causes(self, measurement, solution):
        s = self.settings
        minimum_power = 2 * self.n - 14 if s.pwr_min_exp is None else s.pwr_min_exp
        causes = []
        if solution["power"] < minimum_power:
            causes.append("LOW_POWER")
        if measurement["clipped"] > s.clip_max:
            causes.append("CLIP")
        k = solution["k"]
        if k is not None and s.dexp_unweighted and s.skip_cut:
            k -= TAPER_BITS
        if k is None or not s.dexp_min <= k <= s.dexp_max:
            causes.append("DERIVATIVE")
        return causes

    # ------------------------------------------------------------------------
    # Agreement across skip rates
    # ------------------------------------------------------------------------

    def agreement(self, norms, rate):
        """Per loop, whether this window's norm is at most 2^AGREE_SHIFT times the last one at both other rates.

        A rate with at least HOLD_LIMIT misses is left out, and with both left out every loop agrees. The entry
        "consistent" tells whether the skew residue is also at least 2^-AGREE_SHIFT times every valid entry of the
        other rates, left out or not.
        """
        s = self.settings
        names = list(norms) + ["consistent"]
        if not s.intervention:
            return {name: True for name in names}
        limit = s.hold_limit
        others, valid = [], []
        for step in range(1, self.rates):
            other = (rate + step) % self.rates
            entry = self.history[other]
            starved = limit and self.misses[other] >= limit
            if entry is not None and not starved:
                valid.append(entry)
            if starved and (entry is None or not s.starved_entry_kept):
                continue
            if entry is None:
                return {name: False for name in names}
            others.append(entry)
        if not others and s.starved_needs_entry:
            return {name: False for name in names}
        shift = s.agree_shift
        result = {name: all(norms[name] <= other[name] << shift for other in others) for name in norms}
        result["consistent"] = result["skew"] and all(other["skew"] <= norms["skew"] << shift for other in valid)
        return result

    # ------------------------------------------------------------------------
    # Residue watch, gear and rollback
    # ------------------------------------------------------------------------

    def watch(self, residue, rho, consistent):
        """Supervisor steps for a window whose skew update is applied; returns (snapshot, rollback, growth)."""
        guarded = self.guard
        snapshot, rollback, growth, climb = self.residue_steps(residue, rho, consistent)
        if guarded and self.guard:
            self.guard_count += not climb
            if self.guard_count >= 8 << self.settings.ref_shift:
                self.guard, self.guard_count = False, 0
        return snapshot, rollback, growth

    def residue_steps(self, residue, rho, consistent):
        s = self.settings
        fraction = s.ref_fraction_bits
        previous, self.previous_residue = self.previous_residue, rho
        scaled = residue << fraction
        if not self.reference_valid:
            self.reference, self.reference_valid = scaled, True
            return False, False, False, False
        reference = self.reference
        jump = scaled > reference << s.growth_shift
        direction = int(np.sum(saturate16(rho) * saturate16(previous))) > 0
        growth = jump and direction and (consistent or not s.consistent_growth)
        if jump and not growth:
            self.reference, self.good_run, self.growth_run, self.rise_run = scaled, 0, 0, 0
            if s.jump_gear:
                self.gear = min(self.gear + s.jump_gear, s.skew_shift_max - s.skew_shift)
                self.gear_run = 0
                self.jump_hold = True
            return False, False, False, False

        margin = reference >> s.climb_margin if s.climb_margin else 0
        climb = scaled > reference + margin and direction
        if s.steady_rise in (1, 2):
            rise = climb
        else:
            rise = s.rise_rollback and scaled > reference + (reference >> 1) and direction
        snapshot = rollback = False
        blocked = climb if s.steady_rise == 3 else rise
        good = scaled <= 2 * reference and not blocked
        if self.guard:
            good = good and reference <= self.snapshot_residue << (fraction + 1)
        self.good_run = self.good_run + 1 if good else 0
        if self.good_run >= s.snap_run:
            snapshot, self.good_run = True, 0
            self.snapshot_residue = min((reference + (1 << fraction) - 1) >> fraction, 2**32 - 1)
            self.guard, self.guard_count = False, 0
        self.growth_run = self.growth_run + 1 if growth else 0
        self.rise_run = self.rise_run + 1 if rise else 0
        rise_limit = self.rise_run >= s.roll_run << 1 and (self.gear == 0 or s.steady_rise != 2)
        if self.growth_run >= s.roll_run or rise_limit:
            rollback, self.growth_run, self.rise_run = True, 0, 0
        if s.sign_gear == 2:
            self.rise_gear_step(direction, rise, growth, scaled >= reference)
        elif s.sign_gear:
            self.sign_gear_step(direction, growth)
        elif growth:
            if not s.rollback_drops_gear:
                self.gear = self.gear_run = 0
        elif scaled >= reference:
            self.gear_run += 1
            if self.gear_run >= s.gear_run << (self.gear if s.doubling_gear else 0):
                self.gear_run = 0
                if s.skew_shift + self.gear < s.skew_shift_max:
                    self.gear += 1
        rounding = (1 << s.ref_shift) - 1 if s.ref_round_up and scaled > reference else 0
        self.reference = reference + ((scaled - reference + rounding) >> s.ref_shift)
        return snapshot, rollback, growth, climb

    def side_gear_step(self, name, update):
        """Gear of the offset or gain loop from the signs of its applied update against the last one."""
        s, state = self.settings, self.side_gears[name]
        signs = np.sign(update).astype(np.int64)
        previous, state["signs"] = state["signs"], signs
        if previous is None:
            return
        if int(np.sum(signs * previous)) > 0:
            state["agree"] += 1
            if state["agree"] >= s.gear_down_run:
                state["agree"] = 0
                if state["gear"] > 0:
                    state["gear"] -= 1
                    state["run"] = 0
            return
        state["agree"] = 0
        state["run"] += 1
        if state["run"] >= s.gear_run << (state["gear"] if s.doubling_gear else 0):
            state["run"] = 0
            if state["gear"] < s.side_gear_max:
                state["gear"] += 1

    def gear_down_count(self):
        """One more window toward a lower gear; the gear falls after gear_down_run of them."""
        self.agree_run += 1
        if self.agree_run >= self.settings.gear_down_run:
            self.agree_run = 0
            if self.gear > 0:
                self.gear -= 1
                self.gear_run = 0

    def gear_up_count(self):
        """One more counted window toward a higher gear, as in the residue rule."""
        s = self.settings
        self.gear_run += 1
        if self.gear_run >= s.gear_run << (self.gear if s.doubling_gear else 0):
            self.gear_run = 0
            if s.skew_shift + self.gear < s.skew_shift_max:
                self.gear += 1

    def rise_gear_step(self, direction, rise, growth, not_falling):
        """Gear that rises on sign changes and on residues that stop falling, and falls through rise runs."""
        if growth:
            return
        if rise:
            self.gear_down_count()
            return
        self.agree_run = 0
        if direction and not not_falling:
            return
        self.gear_up_count()

    def sign_gear_step(self, direction, growth):
        """Gear from the direction product: consistent directions lower it, sign changes raise it."""
        if direction:
            self.gear_down_count()
            return
        self.agree_run = 0
        self.gear_up_count()

    # ------------------------------------------------------------------------
    # One window
    # ------------------------------------------------------------------------

    def step(self, source, metrics=True):
        s = self.settings
        rate = self.window % self.rates
        measurement = self.measure(source)
        solution = self.solve(measurement)
        causes = self.causes(measurement, solution) + list(self.forced_causes(rate))
        self.count_miss(rate, bool(causes))
        figures = {"window": self.window, "rate": rate, "accepted": not causes, "causes": causes, "gear": self.gear,
                   "offset_gear": self.side_gears["offset"]["gear"], "gain_gear": self.side_gears["gain"]["gear"],
                   "k": solution["k"], "residue": solution["residue"], "reference": self.reference, "held": [],
                   "saturated": [], "applied": [], "snapshot": False, "rollback": False, "growth": False}

        if not causes:
            norms = {name: min(int(np.sum(np.abs(solution[name]))) >> s.store_extra_bits, NORM_LIMIT)
                     for name in ("offset", "gain")}
            norms["skew"] = solution["residue"]
            agree = self.agreement(norms, rate)
            self.history[rate] = norms
            figures["norms"] = norms
            disagree = self.split_held(solution["split_norms"])
            split = self.split_decisions(disagree)
            figures["split_held"] = sorted(split)
            figures["split_disagree"] = sorted(disagree)
            figures["split_norms"] = solution["split_norms"]
            figures["quality"] = solution["quality"]
            enabled = {"skew": s.skew_enable, "offset": s.offset_enable, "gain": s.gain_enable}
            pending = {}
            for name in LOOPS:
                if not enabled[name]:
                    continue
                updated = self.store[name] + solution[name]
                if not agree[name] or name in split:
                    figures["held"].append(name)
                elif not in_range(updated, self.widths[name]):
                    figures["saturated"].append(name)
                else:
                    pending[name] = updated

            rollback = False
            if "skew" in figures["saturated"] and s.saturation_rollback:
                self.saturation_run += 1
                if self.saturation_run >= s.roll_run:
                    rollback, self.saturation_run = True, 0
            if "skew" in pending:
                self.saturation_run = 0
                self.jump_hold = False
                snapshot, rollback, figures["growth"] = self.watch(solution["residue"], solution["rho"],
                                                                   agree["consistent"])
                if self.jump_hold:
                    del pending["skew"]
                    figures["held"].append("skew")
                if snapshot:
                    self.snapshot = {name: values.copy() for name, values in self.store.items()}
                    figures["snapshot"] = True
            if rollback:
                self.store = {name: values.copy() for name, values in self.snapshot.items()}
                self.restart_supervisor(rollback=True)
                self.history = [None] * self.rates
                self.split_hold = 0
                self.split_holds = dict.fromkeys(LOOPS, 0)
                figures["rollback"] = True
            else:
                self.store.update(pending)
                figures["applied"] = sorted(pending)
                if s.own_gears:
                    for name in ("offset", "gain"):
                        if name in pending:
                            self.side_gear_step(name, solution[name])

        if metrics:
            figures.update(self.metrics(source, measurement["output"], measurement["frames"]))
        figures.update(self.truth_errors())
        self.records.append(figures)
        self.window += 1
        return figures

    def count_miss(self, rate, rejected):
        """Miss count of the rate, saturating; only reset clears it, so rollbacks and loads leave it alone."""
        self.misses[rate] = min(self.misses[rate] + 1, MISS_LIMIT) if rejected else 0

    def forced_causes(self, rate):
        """Reject causes injected by a study, a set of rates whose windows are rejected as DERIVATIVE."""
        return ["DERIVATIVE"] if rate in getattr(self, "starved_rates", ()) else []

    def run(self, signal, windows, measure_every=1):
        """Runs windows with signal, or signal(window) when it is a function; returns their figures."""
        figures = []
        for index in range(windows):
            source = signal(self.window) if callable(signal) and not isinstance(signal, Signal) else signal
            figures.append(self.step(source, index % measure_every == 0 or index == windows - 1))
        return figures

    # ------------------------------------------------------------------------
    # Figures against the array's truth
    # ------------------------------------------------------------------------

    def applied(self):
        """Coefficients in effect as floats, offset and gain rounded and saturated from their wider stores."""
        extra = self.settings.store_extra_bits
        offset, gain = (np.clip(shift_right(self.store[name] + (1 << extra >> 1), extra), -(1 << (width - 1)),
                                (1 << (width - 1)) - 1)
                        for name, width in (("offset", OFFSET_BANK_WIDTH), ("gain", GAIN_BANK_WIDTH)))
        return store_coefficients(self.store["skew"], offset, gain)

    def metrics(self, source, output, frames):
        freq = getattr(source, "freq", None)
        if freq is not None:
            size = len(output)
            spectrum = spectrum_metrics(output, self.m, float(freq) * size, coherent=False)
            bins = spectrum["skew_spur_bins"] + offset_spur_bins(size, self.m)
            levels = spectrum["skew_spurs_dbc"] + spectrum["offset_spurs_dbc"]
            clear = [level for spur, level in zip(bins, levels)
                     if min(abs(spur - spectrum["signal_bin"]), spur) > 2 * LEAKAGE_BINS]
            return {"sndr_db": spectrum["sndr_db"], "sfdr_db": spectrum["sfdr_db"], "worst_spur_dbc": max(clear)}
        start = int(frames[self.pad]) * self.m
        index = np.arange(start, start + len(output))
        exact = source.evaluate(index, np.full(len(index), self.array.skew.mean()), 0)
        return {"sndr_db": reference_sndr(output, exact)}

    def truth_errors(self):
        skew, offset, gain = self.applied()
        array = self.array
        skew_error = skew - (array.skew - array.skew.mean())
        offset_error = offset - (array.offset - array.offset.mean())
        gain_error = gain - gain_truth(array)
        return {"skew_rms": float(np.sqrt(np.mean(skew_error**2))),
                "offset_rms": float(np.sqrt(np.mean(offset_error**2))),
                "gain_rms": float(np.sqrt(np.mean(gain_error**2)))}


def run_loop(m, n, signal, windows, seed=1, array=None, filters="ideal", products="mitchell", measure_every=1,
             package_path=None, **fields):
    """Closed loop from reset over a number of windows; fields override LoopSettings."""
    loop = CalibrationLoop(m, n, LoopSettings(**fields), array, seed, filters, products, package_path)
    loop.run(signal, windows, measure_every)
    return loop


def settled_window(history, margin_db=1.0, tail=10, key="sndr_db"):
    """First window from which every later figure stays above the mean of the last tail figures less margin."""
    measured = [(entry["window"], entry[key]) for entry in history if key in entry]
    values = np.array([value for _, value in measured])
    final = float(np.mean(values[-tail:]))
    for index, (window, _) in enumerate(measured):
        if values[index:].min() >= final - margin_db:
            return window, final
    return measured[-1][0] + 1, final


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
