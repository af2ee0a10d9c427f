# ============================================================================
# og_reference.py : offset and gain loop stimulus and expected results
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from skw_model_arith import (clog2, gain_update, offset_gain, offset_update, power_exponent,  # noqa: E402
                             round_shift, saturate)

PRE_FRAMES = 8
GAP_FRAMES = 248
DECIDE_OFFSET = 205
SETTINGS_CHANGE = 12
RESET_CLOCKS = 3
LONG_LENGTH = 1 << 16
OFFSET_UPDATE_WIDTH = 34
GAIN_UPDATE_WIDTH = 34
STORE_EXTRA = 16
NORM_LIMIT = 2**32 - 1
GEAR_LIMIT = 14
COMPARED_SHARE = 0.75


class Writer:
    def __init__(self, path, m, n):
        self.file = open(path, "w")
        self.m = m
        self.n = n

    def window(self, settings, bank, coefficients):
        log2_length, offset_shift, gain_shift, gear = settings
        self.file.write(f"W {log2_length} {offset_shift} {gain_shift} {gear} {bank}\n")
        values = [int(v) for b in range(2) for v in (*coefficients[b][0], *coefficients[b][1])]
        self.file.write("C " + " ".join(map(str, values)) + "\n")

    def frames(self, repeat, measured, rotation, words, event=0):
        self.file.write(f"F {repeat} {int(measured)} {rotation} {event} " + " ".join(map(str, words)) + "\n")

    def expected(self, result, directions, compared):
        values = [result["power"], result["norm_offset"], result["norm_gain"], *result["offset"], *result["gain"],
                  *directions, int(compared)]
        self.file.write("X " + " ".join(map(str, values)) + "\n")

    def reset(self):
        self.file.write(f"R {RESET_CLOCKS}\n")

    def close(self):
        self.file.write("Q\n")
        self.file.close()


# ============================================================================
# Loop updates written out from the specification
# ============================================================================
# The transaction model's updates must agree with these, Section 9.5.

def offset_reference(first_sums, m, log2_length, offset_shift, gear):
    shift = log2_length + clog2(m) + offset_shift + gear - 22
    scaled = [int(s) >> shift if shift >= 0 else int(s) << -shift for s in first_sums]
    return [m * a - sum(scaled) for a in scaled]


def gain_reference(second_sums, m, log2_length, gain_shift, gear):
    total = sum(int(s) for s in second_sums)
    exponent = clog2(total) - log2_length - clog2(m)
    shift = log2_length + clog2(m) + gain_shift + gear + exponent + 1 - 32
    scaled = [int(s) >> shift if shift >= 0 else int(s) << -shift for s in second_sums]
    return [sum(scaled) - m * b for b in scaled]


# ============================================================================
# Expected results of one window
# ============================================================================

def window_result(words, rotations, coefficients, bank, m, settings):
    log2_length, offset_shift, gain_shift, gear = settings
    offsets, gains = (np.asarray(c, dtype=np.int64) for c in coefficients[bank])
    positions = np.arange(m)
    tags = (positions[None, :] + rotations[:, None]) % m
    y = offset_gain(words, offsets[tags], gains[tags])
    rounded = round_shift(y, 4)
    first_sums = np.zeros(m, dtype=np.int64)
    second_sums = np.zeros(m, dtype=np.int64)
    np.add.at(first_sums, tags, rounded)
    np.add.at(second_sums, tags, rounded * rounded)

    offset = offset_update(first_sums, m, log2_length, offset_shift, gear)
    gain = gain_update(second_sums, m, log2_length, gain_shift, gear)
    if offset != offset_reference(first_sums, m, log2_length, offset_shift, gear):
        raise AssertionError("model offset update differs from Section 9.5")
    if gain != gain_reference(second_sums, m, log2_length, gain_shift, gear):
        raise AssertionError("model gain update differs from Section 9.5")
    return {
        "power": power_exponent(second_sums, m, log2_length),
        "norm_offset": min(sum(abs(d) for d in offset) >> STORE_EXTRA, NORM_LIMIT),
        "norm_gain": min(sum(abs(d) for d in gain) >> STORE_EXTRA, NORM_LIMIT),
        "offset": [saturate(d, OFFSET_UPDATE_WIDTH) for d in offset],
        "gain": [saturate(d, GAIN_UPDATE_WIDTH) for d in gain],
        "clamped": any(abs(d) >= 1 << (OFFSET_UPDATE_WIDTH - 1) for d in offset)
                   or any(abs(d) >= 1 << (GAIN_UPDATE_WIDTH - 1) for d in gain),
        "log_power": clog2(int(second_sums.sum())),
    }


# ============================================================================
# Signs of the last compared window
# ============================================================================
# A window whose decision pulses the compared input stores the signs of its
# updates. The direction bits of a later window are the sums over m of its
# signs times the stored ones, compared with zero. After reset no signs are
# stored, and the bits are not checked until a window has stored them.

def signs(values):
    return [(v > 0) - (v < 0) for v in values]


class Signs:
    def __init__(self):
        self.offset = None
        self.gain = None
        self.checked = 0
        self.positive = [0, 0]

    def directions(self, result):
        if self.offset is None:
            return 0, 0, 0
        forward = [sum(a * b for a, b in zip(signs(result[key]), stored)) > 0
                   for key, stored in (("offset", self.offset), ("gain", self.gain))]
        self.checked += 1
        self.positive = [p + int(f) for p, f in zip(self.positive, forward)]
        return 1, int(forward[0]), int(forward[1])

    def store(self, result):
        self.offset, self.gain = signs(result["offset"]), signs(result["gain"])

    def clear(self):
        self.offset = self.gain = None


# ============================================================================
# Window kinds
# ============================================================================

def random_coefficients(rng, m, scale):
    offsets = rng.integers(-scale[0], scale[0], m, endpoint=True)
    gains = rng.integers(-scale[1], scale[1], m, endpoint=True)
    return offsets, gains


def stimulus(rng, kind, m, n, length):
    low, high = -(1 << (n - 1)), (1 << (n - 1)) - 1
    rotations = rng.integers(0, m, length)
    coefficients = [random_coefficients(rng, m, (32768 - 1, 32768 - 1)) for _ in range(2)]
    if kind == "uniform":
        words = rng.integers(low, high, (length, m), endpoint=True)
    elif kind == "small":
        words = rng.integers(-20, 20, (length, m), endpoint=True)
        coefficients = [random_coefficients(rng, m, (2000, 3000)) for _ in range(2)]
    elif kind == "tone":
        samples = np.arange(length * m)
        frequency = rng.uniform(0.01, 0.49)
        amplitude = rng.uniform(0.05, 0.95) * high
        tone = amplitude * np.sin(2 * np.pi * frequency * samples + rng.uniform(0, 2 * np.pi))
        words = np.clip(np.round(tone), low, high).astype(np.int64).reshape(length, m)
        coefficients = [random_coefficients(rng, m, (3000, 2000)) for _ in range(2)]
    elif kind == "silence":
        words = np.zeros((length, m), dtype=np.int64)
        coefficients = [(np.zeros(m, dtype=np.int64), np.zeros(m, dtype=np.int64)) for _ in range(2)]
    elif kind == "single":
        # one sub-ADC carries all the power, as an exact power of two
        words = np.zeros((length, m), dtype=np.int64)
        offsets = np.zeros(m, dtype=np.int64)
        offsets[rng.integers(0, m)] = -64
        coefficients = [(offsets, np.zeros(m, dtype=np.int64)) for _ in range(2)]
    else:
        raise ValueError(kind)
    return words, rotations, coefficients


def extreme_stimulus(m, n, rotation, polarity):
    # the largest |y|, one tag at one sign and the others at the other, so the
    # sums reach their widths and the offset update saturates
    low, high = -(1 << (n - 1)), (1 << (n - 1)) - 1
    tags = (np.arange(m) + rotation) % m
    lone = (tags == 0) if polarity > 0 else (tags != 0)
    words = np.where(lone, high, low)
    offsets = np.where(np.arange(m) == 0, -32768, 32767) if polarity > 0 else \
        np.where(np.arange(m) == 0, 32767, -32768)
    gains = np.full(m, 32767)
    return words, [(offsets, gains), (offsets, gains)]


def window_gear(rng, index):
    # gear 0 and the largest legal gear each in every third window
    if index % 3 == 0:
        return 0
    if index % 3 == 1:
        return GEAR_LIMIT
    return int(rng.integers(0, GEAR_LIMIT, endpoint=True))


# ============================================================================
# Run
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--m", type=int, required=True)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=30)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    m, n = arguments.m, arguments.n
    rng = np.random.default_rng([arguments.seed, m, n])
    writer = Writer(arguments.out, m, n)

    kinds = ["uniform", "small", "tone", "silence", "single"]
    plan = [kinds[i % len(kinds)] for i in range(arguments.windows)]
    resets = {7: "measured", 13: "gap"}
    stored = Signs()
    checked = clamped = 0
    low_power = high_power = 0
    geared = 0

    for index, kind in enumerate(plan):
        length = 1 if index == 2 else int(rng.integers(2, 300))
        log2_length = int(rng.integers(10, 16, endpoint=True))
        offset_shift = 1 if index % 4 == 0 else int(rng.integers(1, 15, endpoint=True))
        gain_shift = 1 if index % 4 == 1 else int(rng.integers(1, 15, endpoint=True))
        settings = (log2_length, offset_shift, gain_shift, window_gear(rng, index))
        bank = int(rng.integers(0, 2))
        words, rotations, coefficients = stimulus(rng, kind, m, n, length)
        write_window(writer, rng, m, n, words, rotations, coefficients, bank, settings, resets.get(index), stored)
        if index not in resets:
            result = window_result(words, rotations, coefficients, bank, m, settings)
            checked += 1
            clamped += result["clamped"]
            low_power += result["log_power"] == 0
            high_power += result["log_power"] > 31
            geared += settings[3] > 0

    # the longest window, then short ones, at the extremes of y, the last two
    # at the largest gear and the largest and smallest total shifts
    extremes = ((LONG_LENGTH, 1, (16, 1, 1, 0)), (1 << 10, -1, (10, 1, 1, 0)),
                (1 << 10, 1, (16, 15, 15, GEAR_LIMIT)), (1 << 10, -1, (10, 1, 1, GEAR_LIMIT)))
    for length, polarity, settings in extremes:
        rotation = int(rng.integers(0, m))
        words, coefficients = extreme_stimulus(m, n, rotation, polarity)
        words = np.tile(words, (length, 1))
        rotations = np.full(length, rotation)
        write_window(writer, rng, m, n, words, rotations, coefficients, 0, settings, None, stored, chunk=length)
        result = window_result(words, rotations, coefficients, 0, m, settings)
        checked += 1
        clamped += result["clamped"]
        high_power += result["log_power"] > 31
        geared += settings[3] > 0
    writer.close()
    print(f"reference: {checked} windows checked, {geared} with a gear above 0, {clamped} with a clamped update, "
          f"{low_power} with zero power, {high_power} with a power sum past 32 bits, {len(resets)} resets, "
          f"{stored.checked} with direction bits checked, {stored.positive[0]} and {stored.positive[1]} positive")
    if not (0 < stored.positive[0] < stored.checked and 0 < stored.positive[1] < stored.checked):
        print("FAIL reference: the direction bits are not checked at both values")
        sys.exit(1)


def write_window(writer, rng, m, n, words, rotations, coefficients, bank, settings, reset, stored, chunk=1):
    low, high = -(1 << (n - 1)), (1 << (n - 1)) - 1
    length = len(words)
    writer.window(settings, bank, coefficients)

    def idle(count):
        for _ in range(count):
            writer.frames(1, False, int(rng.integers(0, m)), rng.integers(low, high, m, endpoint=True))

    idle(PRE_FRAMES)
    for start in range(0, length, chunk):
        if reset == "measured" and start == length // 2:
            writer.reset()
            stored.clear()
            return
        writer.frames(min(chunk, length - start), True, int(rotations[start]), words[start])
    if reset == "gap":
        idle(int(rng.integers(0, 40)))
        writer.reset()
        stored.clear()
        return
    # other settings and another gear while the passes run, which the loops
    # must not see
    idle(SETTINGS_CHANGE)
    other_gear = (settings[3] + int(rng.integers(1, GEAR_LIMIT, endpoint=True))) % (GEAR_LIMIT + 1)
    writer.window((int(rng.integers(10, 16, endpoint=True)), int(rng.integers(1, 15, endpoint=True)),
                   int(rng.integers(1, 15, endpoint=True)), other_gear), bank, coefficients)
    idle(DECIDE_OFFSET - SETTINGS_CHANGE)
    result = window_result(words, rotations, coefficients, bank, m, settings)
    compared = rng.random() < COMPARED_SHARE
    writer.expected(result, stored.directions(result), compared)
    if compared:
        stored.store(result)
    writer.frames(1, False, int(rng.integers(0, m)), rng.integers(low, high, m, endpoint=True), event=1)
    idle(GAP_FRAMES - DECIDE_OFFSET - 1)


if __name__ == "__main__":
    main()
