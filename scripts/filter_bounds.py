# ============================================================================
# filter_bounds.py : magnitude error bounds of the fine differentiators
# ============================================================================

import numpy as np
from scipy.special import gammaincinv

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
# Bounds of the skew paper, equations (31) and (33), and of the coarse filter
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


def coarse_bound(m, n):
    # The coarse stage leaves nu_c(w) tau_dot[n] theta[n] in the output, equation (50), where theta has at most
    # pi^2 2^(2n-2) / 2 times the mean of tau_dot^2 as its power. Holding that below the quantization noise for a
    # fraction eta of parts, with the quantile of equation (30), gives sqrt(3/2) 2^n xi_1^2 / pi.
    return np.sqrt(1.5) * 2.0**n * first_bound(m, n) ** 2 / np.pi


def coarse_design_bound():
    # One coarse filter serves every configuration
    return min(coarse_bound(m, n) for m, n in CONFIGURATIONS)


# ============================================================================
# Check grid over 0 .. beta pi, end point included
# ============================================================================

def check_grid():
    steps = int(np.floor(BETA * CHECK_DFT_SIZE / 2))
    return np.append(2.0 * np.pi * np.arange(steps + 1) / CHECK_DFT_SIZE, BETA * np.pi)
