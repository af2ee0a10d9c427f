# ============================================================================
# filter_bounds.py : error bounds and noise budget of the correction filters
# ============================================================================

from functools import lru_cache

import numpy as np
from scipy.special import gammaincinv
from scipy.stats import chi2

SIGMA_TAU = 0.01
ETA = 0.98
BETA = 0.88
SUB_ADC_COUNTS = (2, 4, 8, 16)
RESOLUTIONS = (10, 12, 14)
CONFIGURATIONS = tuple((m, n) for m in SUB_ADC_COUNTS for n in RESOLUTIONS)

KAPPA_SEED = 20260
KAPPA_DRAWS = 2_000_000
KAPPA_BLOCK = 250_000
CHECK_DFT_SIZE = 16384

# ============================================================================
# Noise budget
# ============================================================================

# Shares of the quantization noise of the 98th-percentile part. The coarse share holds at the configuration that
# needs the best coarse filter and is smaller elsewhere. The remainder covers the datapath rounding and the
# correlation of the terms, whose percentiles do not simply add.
COARSE_SHARE = 0.15
FIRST_SHARE = 0.30
SECOND_SHARE = 0.10

# Datapath formats that round: y and both fine products to Y_FRAC fraction bits, tau1 to TAU1_FRAC
Y_FRAC = 4
TAU1_FRAC = 18
ROUNDINGS = 3

# Parts drawn for the percentile of the combined figure, and its tones
PART_SEED = 20262
PARTS = 8000
BUDGET_DFT_SIZE = 1024
CHUNKS = 32


# ============================================================================
# Bounds of the skew paper, equations (31) and (33)
# ============================================================================

# The skew paper is "A High-Precision Time Skew Estimation and Correction Technique for
# Time-Interleaved ADCs".

def first_bound(m, n):
    return np.sqrt(m / (3.0 * (1.0 - 1.0 / m) * gammaincinv(m / 2.0, ETA))) / (2.0**n * SIGMA_TAU)


def kappa(m):
    # Monte Carlo quantile of sum(tau_dot^4) / sigma_tau_dot^4. Seed and block size are fixed so that
    # the generator and the test draw the same samples.
    generator = np.random.default_rng(KAPPA_SEED)
    sums = []
    for _ in range(KAPPA_DRAWS // KAPPA_BLOCK):
        tau = generator.standard_normal((KAPPA_BLOCK, m))
        tau_dot = tau - tau.mean(axis=1, keepdims=True)
        sums.append((tau_dot**4).sum(axis=1) / (1.0 - 1.0 / m) ** 2)
    return float(np.quantile(np.concatenate(sums), ETA))


def second_bound(m, n, first_error, kappa_m):
    xi_1 = first_bound(m, n)
    headroom = np.maximum(xi_1**2 - np.asarray(first_error) ** 2, 0.0)
    scale = 2.0**n * SIGMA_TAU**2 * (1.0 - 1.0 / m) * xi_1 * np.sqrt(3.0 * kappa_m)
    return np.sqrt(8.0 * m * headroom) / scale


# ============================================================================
# Design bounds from the shares
# ============================================================================

def first_full_bound(m, n):
    # h1 error that alone reaches the quantization noise of the 98th-percentile part. Equation (30) takes
    # sum(tau_dot^2) as (1 - 1/M) sigma^2 times a chi-squared variable of M degrees of freedom, but skews
    # referenced to their mean give sigma^2 times one of M - 1, which is 15% tighter at M = 2.
    return np.sqrt(2.0 * m / (3.0 * chi2.ppf(ETA, m - 1))) / (2.0**n * SIGMA_TAU)


def first_design_bound(m, n):
    return min(first_bound(m, n), np.sqrt(FIRST_SHARE) * first_full_bound(m, n))


def second_design_bound(m, n, first_error, kappa_m):
    # second_bound at zero h1 error is the h2 error that alone reaches the quantization noise
    share = np.sqrt(SECOND_SHARE) * second_bound(m, n, 0.0, kappa_m)
    return np.minimum(second_bound(m, n, first_error, kappa_m), share)


def coarse_full_bound(m, n):
    # Coarse error that alone reaches the quantization noise of the 98th-percentile part, with an ideal h1
    return coarse_unit_bound(m) / 2.0**n


@lru_cache(maxsize=None)
def coarse_unit_bound(m):
    grid = budget_grid()
    tau_dot = parts(m)
    worst = 0.0
    for chunk in np.array_split(np.arange(len(grid)), CHUNKS):
        spurs = grid[chunk, None] + 2.0 * np.pi * np.arange(m)[None, :] / m
        coarse = tau_dot[None] * modulated(tau_dot, 1j * wrapped(spurs))
        worst = max(worst, np.quantile(noise_ratio(0, coarse), ETA, axis=1).max())
    return 1.0 / np.sqrt(worst)


def coarse_design_bound():
    # One coarse filter serves every configuration
    return np.sqrt(COARSE_SHARE) * min(coarse_full_bound(m, n) for m, n in CONFIGURATIONS)


# ============================================================================
# Combined figure
# ============================================================================

def check_grid():
    steps = int(np.floor(BETA * CHECK_DFT_SIZE / 2))
    return np.append(2.0 * np.pi * np.arange(steps + 1) / CHECK_DFT_SIZE, BETA * np.pi)


def budget_grid():
    steps = int(np.floor(BETA * BUDGET_DFT_SIZE / 2))
    return np.append(2.0 * np.pi * np.arange(steps + 1) / BUDGET_DFT_SIZE, BETA * np.pi)


def wrapped(w):
    return np.angle(np.exp(1j * w))


def parts(m):
    tau = np.random.default_rng([PART_SEED, m]).normal(0.0, SIGMA_TAU, (PARTS, m))
    return tau - tau.mean(axis=1, keepdims=True)


def response(taps, frac, w):
    # Zero-phase response of integer taps, tap k on x[n + (L - 1) / 2 - k]
    offsets = (len(taps) - 1) / 2 - np.arange(len(taps))
    return np.exp(1j * np.outer(np.atleast_1d(w), offsets)) @ (np.asarray(taps, dtype=float) * 2.0**-frac)


def modulated(tau_dot, eigenvalues):
    # A filter applied to tau_dot[n] e^(jwn), divided by e^(jwn) again, for each tone of a chunk. The skews repeat
    # every M samples, so the filter acts on their DFT through its response at w + 2 pi k / M.
    return np.fft.ifft(np.fft.fft(tau_dot, axis=1)[None] * eigenvalues[:, None, :], axis=2)


def noise_ratio(n, envelope):
    # Power of a full-scale tone's error with complex envelope e[n] over the sub-ADCs, against 1/12 LSB^2
    return 12.0 * 2.0 ** (2 * n - 3) * np.mean(np.abs(envelope) ** 2, axis=-1)


def rounding_share(n, w):
    return ROUNDINGS * 2.0 ** (-2 * Y_FRAC) + (2.0 ** (n - 1) * w) ** 2 / 2.0 * 2.0 ** (-2 * TAU1_FRAC)


def combined_figure(m, n, coarse, first, second, grid=None):
    """98th-percentile shares of the quantization noise per tone: the terms alone and their sum.

    Each filter is (taps, fraction bits). To second order in the skew, a tone z[n] = e^(jwn) leaves the error
    tau_dot[n] (jw - H1(w)) z + tau_dot[n]^2 / 2 (-w^2 - H2(w)) z - tau_dot[n] h1 * (tau_dot (jw - Hc(w)) z) in the
    output, the last term being the skew paper's equation (50)."""
    grid = budget_grid() if grid is None else grid
    tau_dot = parts(m)
    first_error = 1j * grid - response(*first, grid)
    second_error = -grid**2 - response(*second, grid)
    coarse_error = 1j * grid - response(*coarse, grid)
    spurs = grid[:, None] + 2.0 * np.pi * np.arange(m)[None, :] / m
    first_spurs = response(*first, spurs.ravel()).reshape(spurs.shape)

    names = ("coarse", "first", "second", "total")
    figure = {name: np.zeros(len(grid)) for name in names}
    for chunk in np.array_split(np.arange(len(grid)), CHUNKS):
        terms = {
            "coarse": -coarse_error[chunk, None, None] * tau_dot[None] * modulated(tau_dot, first_spurs[chunk]),
            "first": first_error[chunk, None, None] * tau_dot[None],
            "second": second_error[chunk, None, None] / 2.0 * tau_dot[None] ** 2,
        }
        terms["total"] = terms["coarse"] + terms["first"] + terms["second"]
        for name in names:
            figure[name][chunk] = np.quantile(noise_ratio(n, terms[name]), ETA, axis=1)
    figure["rounding"] = rounding_share(n, grid)
    figure["total"] = figure["total"] + figure["rounding"]
    return figure
