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
BUILT_CONFIGURATIONS = ((16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14))

# Pairs whose package holds h3, where the build turns the third-order term on
THIRD_CONFIGURATIONS = ((2, 14), (4, 14), (8, 14), (16, 14))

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

# Shares of the filters of the third-order term in the same budget. One coarse set serves every pair with the term
# on, so its shares hold at the pair that needs the best filter, as the coarse share does. h3 has its share at
# every pair.
HC2_SHARE = 0.05
GIN_SHARE = 0.05
GOUT_SHARE = 0.20
THIRD_SHARE = 0.05

# Datapath formats that round: y and both fine products to Y_FRAC fraction bits, tau1 to TAU1_FRAC
Y_FRAC = 4
TAU1_FRAC = 18
ROUNDINGS = 3

# The third-order term adds the d3 product and p and the two new coarse products, all at Y_FRAC, and tau3 at
# TAU3_FRAC. The coarse roundings reach the output only through tau h1, but are counted in full.
TAU3_FRAC = 27
THIRD_ROUNDINGS = 4

# Parts and tones of the coarse bounds
PART_SEED = 20262
BOUND_PARTS = 8000
CROSS_PARTS = 2000
BUDGET_DFT_SIZE = 1024
CHUNKS = 32

# Parts and tones of the combined figure. Every part is first taken on every SCREEN_STRIDE-th tone, and the
# SCREEN_SHARE of parts that come out worst on that grid are then taken on the whole grid.
PARTS = 20000
EXACT_STEPS = 224
SCREEN_STRIDE = 4
SCREEN_SHARE = 0.10
SCREEN_MARGIN = 0.90


# ============================================================================
# Bounds of the skew paper, equations (31) and (33)
# ============================================================================

# The skew paper is "A High-Precision Time Skew Estimation and Correction Technique for
# Time-Interleaved ADCs".

def first_bound(m, n):
    return np.sqrt(m / (3.0 * (1.0 - 1.0 / m) * gammaincinv(m / 2.0, ETA))) / (2.0**n * SIGMA_TAU)


@lru_cache(maxsize=None)
def kappa(m, power=4):
    # Monte Carlo quantile of sum(tau_dot^power) / sigma_tau_dot^power. Seed and block size are fixed so that
    # the generator and the test draw the same samples.
    generator = np.random.default_rng(KAPPA_SEED)
    sums = []
    for _ in range(KAPPA_DRAWS // KAPPA_BLOCK):
        tau = generator.standard_normal((KAPPA_BLOCK, m))
        tau_dot = tau - tau.mean(axis=1, keepdims=True)
        sums.append((tau_dot**power).sum(axis=1) / (1.0 - 1.0 / m) ** (power // 2))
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
    grid = check_grid(BUDGET_DFT_SIZE)
    tau_dot = parts(m, BOUND_PARTS)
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
# Bounds of the third-order filters
# ============================================================================

def third_full_bound(m, n):
    """h3 error that alone reaches the quantization noise of the 98th-percentile part.

    Derived as equations (29) to (33) of the skew paper. A magnitude error nu_3 leaves a tone of amplitude
    2^(N-1) nu_3 |tau_dot|^3 / 6 at each sub-ADC, of mean power (2^(N-1) nu_3)^2 sum(tau_dot^6) / (72 M). With
    sum(tau_dot^6) <= kappa_6 sigma_tau_dot^6 for a share eta of the parts, this stays under 1/12 LSB^2 where
    nu_3 <= sqrt(24 M / kappa_6) / (2^N sigma_tau_dot^3)."""
    sigma = SIGMA_TAU * np.sqrt(1.0 - 1.0 / m)
    return np.sqrt(24.0 * m / kappa(m, 6)) / (2.0**n * sigma**3)


def third_design_bound(m, n):
    return np.sqrt(THIRD_SHARE) * third_full_bound(m, n)


@lru_cache(maxsize=None)
def cross_unit_bounds(m):
    """Errors of hc2, g_in and g_out at each frequency of the budget grid that alone reach the quantization noise of
    the 98th-percentile part at N = 0.

    Derived from the requirement of equation (29) of the skew paper, taken at every frequency as its bound (33) is.
    One filter has a unit magnitude error and every other filter is ideal, and the fine stage takes what the error
    leaves in yc through h1 and tau to the output. An hc2 or g_in error at the tone w leaves (tau^2 / 2) x or
    tau g_out * (tau x) in yc, and the 98th percentile over the parts of the output power at w gives the bound at w.
    The g_out error acts on the spurs of p = tau x' instead, at w' = w + 2 pi k / M for k = 1 to M - 1. An error at
    one spur leaves tau e(w') p_k in yc, the M - 1 spurs of a tone share the power equally, and the bound at w' is
    set by the tone and spur that need the smallest error there."""
    grid = check_grid(BUDGET_DFT_SIZE)
    tau_dot = parts(m, CROSS_PARTS)
    spectrum = np.fft.fft(tau_dot, axis=1)
    shift = (np.arange(m)[None, :] - np.arange(m)[:, None]) % m
    powers = {"hc2": [], "gin": []}
    spur_power = np.zeros(BUDGET_DFT_SIZE // 2 + 1)
    for chunk in np.array_split(np.arange(len(grid)), CHUNKS):
        spurs = grid[chunk, None] + 2.0 * np.pi * np.arange(m)[None, :] / m
        derivative = 1j * wrapped(spurs)
        leftovers = {"hc2": np.broadcast_to(tau_dot**2 / 2.0, (len(chunk),) + tau_dot.shape),
                     "gin": tau_dot[None] * modulated(1j * tau_dot, derivative)}
        for name, leftover in leftovers.items():
            output = tau_dot[None] * modulated_envelope(leftover, derivative)
            powers[name].append(np.quantile(noise_ratio(0, output), ETA, axis=1))

        # one spur k of p at a time: tau h1 * (tau e_k), scaled by the spur's own amplitude w T_k / M
        for w, tone_spurs, tone_derivative in zip(grid[chunk], spurs, derivative):
            through = tau_dot[:, None, :] * np.fft.ifft(spectrum[:, shift] * tone_derivative, axis=2)
            power = (w * np.abs(spectrum) / m) ** 2 * noise_ratio(0, through)
            worst = (m - 1) * np.quantile(power[:, 1:], ETA, axis=0)
            bins = np.abs(wrapped(tone_spurs[1:])) * BUDGET_DFT_SIZE / (2.0 * np.pi)
            for position in (np.floor(bins), np.ceil(bins)):
                np.maximum.at(spur_power, position.astype(int), worst)
    bounds = {name: 1.0 / np.sqrt(np.concatenate(values)) for name, values in powers.items()}
    with np.errstate(divide="ignore"):
        bounds["gout"] = 1.0 / np.sqrt(spur_power[np.minimum(np.round(grid * BUDGET_DFT_SIZE / (2.0 * np.pi)),
                                                             BUDGET_DFT_SIZE // 2).astype(int)])
    return bounds


def on_budget_grid(values, w):
    # A bound between two points of the budget grid is the smaller of the two
    grid = check_grid(BUDGET_DFT_SIZE)
    right = np.clip(np.searchsorted(grid, w), 0, len(grid) - 1)
    left = np.clip(right - 1, 0, len(grid) - 1)
    exact = np.isclose(grid[right], w, rtol=0.0, atol=1e-12)
    return np.where(exact, values[right], np.minimum(values[left], values[right]))


def cross_design_bounds(w):
    # One set serves every pair with the term on
    shares = {"hc2": HC2_SHARE, "gin": GIN_SHARE, "gout": GOUT_SHARE}
    return {name: np.sqrt(share) * on_budget_grid(
        np.min([cross_unit_bounds(m)[name] / 2.0**n for m, n in THIRD_CONFIGURATIONS], axis=0), w)
        for name, share in shares.items()}


# ============================================================================
# Combined figure
# ============================================================================

def check_grid(size=CHECK_DFT_SIZE):
    steps = int(np.floor(BETA * size / 2))
    return np.append(2.0 * np.pi * np.arange(steps + 1) / size, BETA * np.pi)


def wrapped(w):
    return np.angle(np.exp(1j * w))


def parts(m, count, seed=PART_SEED):
    tau = np.random.default_rng([seed, m]).normal(0.0, SIGMA_TAU, (count, m))
    return tau - tau.mean(axis=1, keepdims=True)


def response(taps, frac, w):
    # Zero-phase response of integer taps, tap k on x[n + (L - 1) / 2 - k]
    offsets = (len(taps) - 1) / 2 - np.arange(len(taps))
    return np.exp(1j * np.outer(np.atleast_1d(w), offsets)) @ (np.asarray(taps, dtype=float) * 2.0**-frac)


def modulated(tau_dot, eigenvalues):
    # A filter applied to tau_dot[n] e^(jwn), divided by e^(jwn) again, for each tone of a chunk. The skews repeat
    # every M samples, so the filter acts on their DFT through its response at w + 2 pi k / M.
    return np.fft.ifft(np.fft.fft(tau_dot, axis=1)[None] * eigenvalues[:, None, :], axis=2)


def modulated_envelope(envelope, eigenvalues):
    # As modulated, for an envelope of its own at each tone of a chunk
    return np.fft.ifft(np.fft.fft(envelope, axis=2) * eigenvalues[:, None, :], axis=2)


def noise_ratio(n, envelope):
    # Power of a full-scale tone's error with complex envelope e[n] over the sub-ADCs, against 1/12 LSB^2
    return full_scale_ratio(n, np.mean(np.abs(envelope) ** 2, axis=-1))


def full_scale_ratio(n, power):
    # An error power of a unit tone, scaled to a full-scale N-bit tone, against 1/12 LSB^2
    return 12.0 * 2.0 ** (2 * n - 3) * power


def rounding_share(n, w, third=False):
    share = ROUNDINGS * 2.0 ** (-2 * Y_FRAC) + (2.0 ** (n - 1) * w) ** 2 / 2.0 * 2.0 ** (-2 * TAU1_FRAC)
    if third:
        share = (share + THIRD_ROUNDINGS * 2.0 ** (-2 * Y_FRAC)
                 + (2.0 ** (n - 1) * w**3) ** 2 / 2.0 * 2.0 ** (-2 * TAU3_FRAC))
    return share


def circulant(taps, frac, grid, m):
    # Matrix G per tone with e @ G the filter applied to e[n] e^(jwn), divided by e^(jwn) again, for an envelope e
    # that repeats every M samples
    spurs = grid[:, None] + 2.0 * np.pi * np.arange(m)[None, :] / m
    gains = response(taps, frac, spurs.ravel()).reshape(spurs.shape)
    forward = np.fft.fft(np.eye(m), axis=0)
    inverse = np.fft.ifft(np.eye(m), axis=0)
    return np.einsum("ij,tj,jk->tki", inverse, gains, forward)


def exact_grid():
    return BETA * np.pi * np.arange(EXACT_STEPS + 1) / EXACT_STEPS


def coincident_grid(m):
    return np.pi * np.arange(1, int(BETA * m) + 1) / m


class Correction:
    """Coarse and fine correction of Sections 6.4 and 6.5 applied to a tone sampled at (n + tau[n]) Ts.

    With third = (hc2, g_in, g_out, h3) the coarse stage is of second order and the fine stage has the third
    term."""

    def __init__(self, m, coarse, first, second, third=None):
        self.m, self.coarse, self.first, self.second, self.third = m, coarse, first, second, third

    def envelope(self, tau, grid):
        # Output error of the unit tone e^(jwn), divided by e^(jwn), one row of M sub-ADCs per part and tone
        if self.third is not None:
            return self.third_order_envelope(tau, grid)
        m = self.m
        coarse = circulant(*self.coarse, grid, m)
        fine = np.concatenate([circulant(*self.first, grid, m), circulant(*self.second, grid, m)], axis=2)
        errors = np.empty((len(grid),) + tau.shape, dtype=complex)
        for index, w in enumerate(grid):
            sample = np.exp(1j * w * tau)
            corrected = sample - tau * (sample @ coarse[index])
            derivatives = corrected @ fine[index]
            errors[index] = sample - 1.0 - tau * derivatives[:, :m] - tau**2 / 2.0 * derivatives[:, m:]
        return errors

    def third_order_envelope(self, tau, grid):
        m = self.m
        second_coarse, gin, gout, third = self.third
        coarse = np.concatenate([circulant(*self.coarse, grid, m), circulant(*second_coarse, grid, m),
                                 circulant(*gin, grid, m)], axis=2)
        cross = circulant(*gout, grid, m)
        fine = np.concatenate([circulant(*self.first, grid, m), circulant(*self.second, grid, m),
                               circulant(*third, grid, m)], axis=2)
        half, sixth = tau**2 / 2.0, tau**3 / 6.0
        errors = np.empty((len(grid),) + tau.shape, dtype=complex)
        for index, w in enumerate(grid):
            sample = np.exp(1j * w * tau)
            filtered = sample @ coarse[index]
            product = tau * filtered[:, 2 * m:]
            corrected = (sample - tau * filtered[:, :m] - half * filtered[:, m:2 * m]
                         + tau * (product @ cross[index]))
            derivatives = corrected @ fine[index]
            errors[index] = (sample - 1.0 - tau * derivatives[:, :m] - half * derivatives[:, m:2 * m]
                             - sixth * derivatives[:, 2 * m:])
        return errors

    def generic(self, n, tau, grid):
        # Full-scale tone away from pi k / M, whose spurs of +w and -w fall on different bins
        errors = self.envelope(tau, grid)
        return noise_ratio(n, errors) + rounding_share(n, grid, self.third is not None)[:, None]

    def coincident(self, n, tau, grid):
        # At w = pi k / M the spurs of +w and -w share bins, so the tone is taken at its worst phase. The part of the
        # error at the signal bin only changes the gain and phase of the tone and is removed.
        errors = self.envelope(tau, grid)
        carrier = np.exp(1j * grid[:, None] * np.arange(2 * self.m)[None, :])
        wave = np.concatenate([errors, errors], axis=2) * carrier[:, None, :]
        own = errors.mean(axis=2, keepdims=True)
        mirror = np.mean(wave * carrier[:, None, :], axis=2, keepdims=True)
        rest = wave - own * carrier[:, None, :] - mirror * np.conj(carrier)[:, None, :]
        power = np.mean(np.abs(rest) ** 2, axis=2) + np.abs(np.mean(rest**2, axis=2))
        return full_scale_ratio(n, power) + rounding_share(n, grid, self.third is not None)[:, None]


def combined_figure(m, n, coarse, first, second, third=None, count=PARTS, seed=PART_SEED):
    """Share of the quantization noise taken by the exact correction error and the datapath rounding.

    Each filter is (taps, fraction bits), and third holds hc2, g_in, g_out and h3 where the term is on. Returns each
    part's worst share over the tones up to 0.88 pi and its tone, the 98th percentile of those worst shares over the
    count parts drawn from seed, and that percentile over the tones pi k / M alone."""
    correction = Correction(m, coarse, first, second, third)
    tau = parts(m, count, seed)
    grid, coincident = exact_grid(), coincident_grid(m)
    tones = np.concatenate([grid, coincident])

    # screen every part on a coarse grid and the coincident tones
    shares = np.full((len(tones), len(tau)), -np.inf)
    screen = np.arange(0, len(grid), SCREEN_STRIDE)
    shares[screen] = correction.generic(n, tau, grid[screen])
    shares[len(grid):] = correction.coincident(n, tau, coincident)
    first_pass = shares.max(axis=0)

    # whole grid for the worst parts
    ranked = np.argsort(first_pass)
    chosen = ranked[-int(np.ceil(SCREEN_SHARE * len(tau))):]
    rest = np.setdiff1d(np.arange(len(grid)), screen)
    shares[np.ix_(rest, chosen)] = correction.generic(n, tau[chosen], grid[rest])

    # A part left out of the second pass can peak between the screened tones, so the screen must keep a margin
    worst = shares.max(axis=0)
    figure = float(np.quantile(worst, ETA))
    left_out = first_pass[ranked[:-len(chosen)]].max()
    if not left_out <= SCREEN_MARGIN * figure:
        raise ValueError(f"screen too narrow: a part left out reaches {left_out:.3f} against {figure:.3f}")
    return {"worst": worst, "tone": tones[shares.argmax(axis=0)], "figure": figure,
            "coincident": float(np.quantile(shares[len(grid):].max(axis=0), ETA))}
