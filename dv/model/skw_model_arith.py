# ============================================================================
# skw_model_arith.py : exact integer arithmetic of the calibration block
# ============================================================================

import numpy as np

MITCHELL_Q      = 16
SKEW_WIDTH      = 22
OFFSET_WIDTH    = 16
GAIN_WIDTH      = 16
STORE_WIDTH     = 32
STORE_EXTRA     = 16
E_WIDTH         = 24
RHO_WIDTH       = 32
DIRECTION_WIDTH = 16
NORM_LIMIT      = 2**32 - 1
LOAD_LIMIT      = 2**14
DITHER_SEED     = 0xACE1
DITHER_TAPS     = 0xB400
TAU3_MUL        = 43691
TAU3_SHIFT      = 30


# ============================================================================
# Notation helpers
# ============================================================================

def clog2(value):
    if value < 0:
        raise ValueError(f"clog2 of negative value {value}")
    return 0 if value <= 1 else (value - 1).bit_length()


def round_shift(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def signed_shift(value, shift):
    return value >> shift if shift >= 0 else value << -shift


def saturate(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, low, high)
    return min(max(value, low), high)


def in_range(values, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return all(low <= int(v) <= high for v in values)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unresolved_bits(m, n):
    return -(-n // m)


# ============================================================================
# Capture fill and clipping
# ============================================================================

def fill(raw, flagged, unresolved):
    raw = np.asarray(raw, dtype=np.int64)
    filled = ((raw >> unresolved) << unresolved) | (1 << (unresolved - 1))
    return np.where(flagged, filled, raw)


def clipped(raw, n, flagged=False, unresolved=0):
    # an early-terminated word is judged on its upper N-U bits, the only ones its conversion resolved
    raw = np.asarray(raw, dtype=np.int64)
    shift = np.where(flagged, unresolved, 0).astype(np.int64)
    upper = raw >> shift
    return (upper == (np.int64(-(1 << (n - 1))) >> shift)) | (upper == (np.int64((1 << (n - 1)) - 1) >> shift))


# ============================================================================
# Coefficient formats
# ============================================================================

def tau_first(tau):
    return round_shift(np.asarray(tau, dtype=np.int64), 6)


def tau_second(tau):
    tau = np.asarray(tau, dtype=np.int64)
    return round_shift(tau * tau, 27)


def tau_third(tau):
    # tau^3/6 at 27 fraction bits from tau1 and tau2 as a bank holds them, 1/3 taken as TAU3_MUL / 2^17
    tau1 = tau_first(tau)
    return round_shift(tau1 * tau_second(tau) * TAU3_MUL, TAU3_SHIFT)


def bank_value(store, width):
    # offset and gain stores carry STORE_EXTRA fraction bits more than a bank
    return saturate(round_shift(int(store), STORE_EXTRA), width)


def store_value(staged):
    return int(staged) << STORE_EXTRA


def offset_gain(x, offset, gain):
    difference = (np.asarray(x, dtype=np.int64) << 6) - offset
    return round_shift(difference * (65536 + np.asarray(gain, dtype=np.int64)), 18)


# ============================================================================
# Logarithmic products
# ============================================================================

def floor_log2(magnitude):
    magnitude = np.asarray(magnitude, dtype=np.int64)
    safe = np.maximum(magnitude, 1)
    _, exponent = np.frexp(safe.astype(np.float64))
    exponent = exponent.astype(np.int64) - 1

    # float rounding near a power of two can be one off
    exponent = np.where((np.int64(1) << exponent) > safe, exponent - 1, exponent)
    exponent = np.where((np.int64(1) << (exponent + 1)) <= safe, exponent + 1, exponent)
    return exponent


def mitchell(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    magnitude_a, magnitude_b = np.abs(a), np.abs(b)
    zero = (magnitude_a == 0) | (magnitude_b == 0)
    exponent_a = floor_log2(magnitude_a)
    exponent_b = floor_log2(magnitude_b)
    if np.any(exponent_a[~zero] > MITCHELL_Q) or np.any(exponent_b[~zero] > MITCHELL_Q):
        raise OverflowError("Mitchell operand wider than Q bits")
    exponent_a = np.where(zero, 0, exponent_a)
    exponent_b = np.where(zero, 0, exponent_b)

    fraction_a = (magnitude_a - (np.int64(1) << exponent_a)) << (MITCHELL_Q - exponent_a)
    fraction_b = (magnitude_b - (np.int64(1) << exponent_b)) << (MITCHELL_Q - exponent_b)
    fraction = fraction_a + fraction_b
    exponent = exponent_a + exponent_b
    below = (((np.int64(1) << MITCHELL_Q) + fraction) << exponent) >> MITCHELL_Q
    above = (fraction << (exponent + 1)) >> MITCHELL_Q
    magnitude = np.where(fraction < (1 << MITCHELL_Q), below, above)

    negative = (a < 0) != (b < 0)
    return np.where(zero, 0, np.where(negative, -magnitude, magnitude))


def leading_one(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    zero = (a == 0) | (b == 0)
    exponent = np.where(zero, 0, floor_log2(np.abs(a)) + floor_log2(np.abs(b)))
    magnitude = np.int64(1) << exponent
    negative = (a < 0) != (b < 0)
    return np.where(zero, 0, np.where(negative, -magnitude, magnitude))


# ============================================================================
# Skew solver
# ============================================================================

def pseudo_inverse_entry(distance, m):
    return (m * m - 1) - 6 * distance * (m - distance)


def pseudo_inverse_matrix(m):
    index = np.arange(m)
    distance = np.abs(index[:, None] - index[None, :])
    distance = np.minimum(distance, m - distance)
    return pseudo_inverse_entry(distance, m).astype(object)


def skew_residue(correlations, exponent, m):
    """Differences, base shift, residue vector and residue norm of a window at derivative exponent k."""
    correlations = [int(c) for c in correlations]
    differences = [correlations[i] - correlations[i - 1] for i in range(m)]
    base_shift = exponent + clog2(m) + 4 - 24
    vector = [saturate(signed_shift(e, base_shift), RHO_WIDTH) for e in differences]
    return differences, base_shift, vector, min(sum(abs(r) for r in vector), NORM_LIMIT)


def solve_skew(correlations, derivative, m, skew_shift, gear, skew_shift_max=15):
    exponent = clog2(derivative) if derivative > 0 else None
    if exponent is None:
        differences = skew_residue(correlations, 0, m)[0]
        return {"e": differences, "k": None, "sh0": None, "sh": None, "E": None, "v": None, "rho": None,
                "res": None}

    differences, base_shift, vector, residue = skew_residue(correlations, exponent, m)
    shift = base_shift + min(skew_shift + gear, skew_shift_max)
    scaled = [saturate(signed_shift(e, shift), E_WIDTH) for e in differences]
    matrix = pseudo_inverse_matrix(m)
    update = [int(sum(matrix[i][j] * scaled[j] for j in range(m))) for i in range(m)]
    return {"e": differences, "k": exponent, "sh0": base_shift, "sh": shift, "E": scaled, "v": update,
            "rho": vector, "res": residue}


def direction(vector, previous):
    return sum(saturate(a, DIRECTION_WIDTH) * saturate(b, DIRECTION_WIDTH) for a, b in zip(vector, previous))


def distance(vector, previous):
    """L1 distance of two residue vectors and L1 norm of the first, both over entries saturated to 16 bits."""
    current = [saturate(a, DIRECTION_WIDTH) for a in vector]
    gap = sum(abs(a - saturate(b, DIRECTION_WIDTH)) for a, b in zip(current, previous))
    return gap, sum(abs(a) for a in current)


def norm(values):
    return min(sum(abs(int(v)) for v in values), NORM_LIMIT)


def store_norm(values):
    return min(sum(abs(int(v)) for v in values) >> STORE_EXTRA, NORM_LIMIT)


# ============================================================================
# Offset and gain loops
# ============================================================================

def offset_update(first_sums, m, log2_length, offset_shift, gear=0):
    shift = log2_length + clog2(m) + offset_shift + gear - 22
    scaled = [signed_shift(int(s), shift) for s in first_sums]
    total = sum(scaled)
    return [m * a - total for a in scaled]


def power_exponent(second_sums, m, log2_length):
    return clog2(int(sum(int(s) for s in second_sums))) - log2_length - clog2(m)


def gain_update(second_sums, m, log2_length, gain_shift, gear=0):
    exponent = power_exponent(second_sums, m, log2_length)
    shift = log2_length + clog2(m) + gain_shift + gear + exponent + 1 - 32
    scaled = [signed_shift(int(s), shift) for s in second_sums]
    total = sum(scaled)
    return [total - m * b for b in scaled]


# ============================================================================
# Skip dither
# ============================================================================

def dither_step(state):
    return (state >> 1) ^ (DITHER_TAPS if state & 1 else 0)


def dither_states(count):
    # Galois shift register state D_w of windows 0 to count - 1
    states, state = [], DITHER_SEED
    for _ in range(count):
        states.append(state)
        state = dither_step(state)
    return states


# ============================================================================
# Host load projection
# ============================================================================

def project_skews(staged, m):
    total = sum(int(s) for s in staged)
    quotient = total >> clog2(m)
    remainder = total - quotient * m
    projected = [int(s) - quotient - (1 if i < remainder else 0) for i, s in enumerate(staged)]
    return projected, in_range(projected, SKEW_WIDTH)


def inner_half(staged, m):
    # the sum of M entries inside the inner half of the range of M entries
    return -m * LOAD_LIMIT <= sum(int(s) for s in staged) < m * LOAD_LIMIT


def judge_load(staged, m):
    # projected skews inside the store, sums of the staged offsets and gains inside the inner half
    projected, inside = project_skews(staged[0], m)
    return projected, inside and inner_half(staged[1], m) and inner_half(staged[2], m)
