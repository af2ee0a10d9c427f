#!/usr/bin/env python3
# ============================================================================
# skw_corr_vectors.py : correlator stimulus and expected window sums
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from skw_model_arith import leading_one, mitchell  # noqa: E402

LONG_FRAMES = 1 << 16


# ============================================================================
# Random values with their corner cases
# ============================================================================

def corner_values(width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    values = {0, 1, -1, 2, -2, 3, -3, low, high, low + 1, high - 1}
    for k in range(1, width - 1):
        values |= {1 << k, -(1 << k), (1 << k) - 1, (1 << k) + 1, -(1 << k) + 1, -(1 << k) - 1}
    return np.array(sorted(v for v in values if low <= v <= high), dtype=np.int64)


def random_values(rng, width, shape):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    values = rng.integers(low, high + 1, size=shape, dtype=np.int64)
    small = rng.integers(-64, 65, size=shape, dtype=np.int64)
    corners = rng.choice(corner_values(width), size=shape)
    kind = rng.random(shape)
    values = np.where(kind < 0.25, small, values)
    values = np.where((kind >= 0.25) & (kind < 0.40), corners, values)
    return values


# ============================================================================
# Frame stream
# ============================================================================

class Stream:
    """Frames of one run between resets, as records of repeated frames."""

    def __init__(self, m, n, rng, idle):
        self.m, self.n, self.rng, self.idle = m, n, rng, idle
        self.yd_width = n + 8
        self.records = []
        self.rot = int(rng.integers(0, m))

    def add(self, measured, skip, samples=None, derivatives=None, count=1):
        if skip:
            self.rot = (self.rot + 1) % self.m
        if samples is None:
            samples = random_values(self.rng, self.n, self.m)
        if derivatives is None:
            derivatives = random_values(self.rng, self.yd_width, self.m)
        self.records.append({"count": count, "measured": int(measured), "skip": int(skip), "rot": self.rot,
                             "r": np.asarray(samples, dtype=np.int64),
                             "yd": np.asarray(derivatives, dtype=np.int64)})

    def frames(self):
        counts = [rec["count"] for rec in self.records]
        index = np.repeat(np.arange(len(self.records)), counts)
        measured = np.array([self.records[i]["measured"] for i in index], dtype=bool)
        skip = np.array([self.records[i]["skip"] for i in index], dtype=bool)
        rot = np.array([self.records[i]["rot"] for i in index], dtype=np.int64)
        r = np.stack([rec["r"] for rec in self.records])[index]
        yd = np.stack([rec["yd"] for rec in self.records])[index]
        return measured, skip, rot, r, yd


def add_window(stream, length, skip_chance, first_skip=False, skip_after=False, gap=0):
    for j in range(length):
        skip = first_skip if j == 0 else stream.rng.random() < skip_chance
        stream.add(True, skip)
    for j in range(gap):
        skip = skip_after if j == 0 else stream.rng.random() < skip_chance
        stream.add(False, skip)


# ============================================================================
# Expected sums from Section 9.2
# ============================================================================

def window_sums(stream):
    m = stream.m
    measured, skip, rot, r, yd = stream.frames()
    frames = len(measured)
    sums = []
    f = 0
    while f < frames:
        if not measured[f]:
            f += 1
            continue
        start = f
        while f < frames and measured[f]:
            f += 1
        stop = f
        if stop >= frames:
            break

        # pair (n, n+1) of every measured frame, the last one reaching into the next frame
        first = r[start:stop]
        second = np.concatenate([r[start:stop, 1:], r[start + 1:stop + 1, :1]], axis=1)
        unbroken = np.ones_like(first, dtype=bool)
        unbroken[:, m - 1] = ~skip[start + 1:stop + 1]
        tags = (np.arange(m)[None, :] + rot[start:stop, None]) % m

        products = np.where(unbroken, mitchell(first, second), 0)
        correlations = np.zeros(m, dtype=np.int64)
        np.add.at(correlations, tags, products)
        derivative_pairs = unbroken & (tags == 0)
        derivative = int(np.where(derivative_pairs, leading_one(second, yd[start:stop]), 0).sum())
        sums.append(([int(c) for c in correlations], derivative))
    return sums


# ============================================================================
# Cases
# ============================================================================
# A run ends either inside a window's measured frames, which then gives no
# sums, or after a gap long enough for the last sums to be latched. The reset
# before the next run follows at once.

def build_runs(m, n, rng):
    runs = []

    # random windows, skips everywhere, the pair into a skip frame broken
    stream = Stream(m, n, rng, idle=int(rng.integers(1, 12)))
    for _ in range(24):
        length = int(rng.choice([1, 2, 3, rng.integers(4, 40)]))
        gap = int(rng.choice([1, 2, rng.integers(3, 30)]))
        add_window(stream, length, skip_chance=rng.choice([0.0, 0.2, 0.6, 1.0]),
                   first_skip=bool(rng.random() < 0.3), skip_after=bool(rng.random() < 0.5), gap=gap)
    add_window(stream, 16, skip_chance=0.3, skip_after=True, gap=40)
    runs.append(stream)

    # reset in the measured frames of a window, which gives no sums
    stream = Stream(m, n, rng, idle=int(rng.integers(1, 12)))
    add_window(stream, 20, skip_chance=0.2, gap=20)
    add_window(stream, 30, skip_chance=0.2)
    runs.append(stream)

    # a window from the first clock after the reset
    stream = Stream(m, n, rng, idle=0)
    add_window(stream, 8, skip_chance=0.5, skip_after=True, gap=3)
    add_window(stream, 64, skip_chance=0.1, gap=40)
    runs.append(stream)

    # Full-length windows of the largest products of either sign, which the
    # sums must hold without wrapping
    low, high = -(1 << (n - 1)), (1 << (n - 1)) - 1
    yd_low, yd_high = -(1 << (n + 7)), (1 << (n + 7)) - 1
    stream = Stream(m, n, rng, idle=int(rng.integers(1, 12)))
    stream.add(False, False)
    stream.add(True, False, np.full(m, low), np.full(m, yd_low), count=LONG_FRAMES)
    for _ in range(20):
        stream.add(False, False)
    alternating = np.where(np.arange(m) % 2 == 0, high, low)
    stream.add(True, False, alternating, np.full(m, yd_high), count=LONG_FRAMES)
    for _ in range(40):
        stream.add(False, False)
    runs.append(stream)
    return runs


# ============================================================================
# Files
# ============================================================================

def hex_word(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def write_stimulus(path, runs, n):
    with open(path, "w") as out:
        for stream in runs:
            out.write(f"R {stream.idle}\n")
            for rec in stream.records:
                samples = " ".join(hex_word(v, n) for v in rec["r"])
                derivatives = " ".join(hex_word(v, n + 8) for v in rec["yd"])
                out.write(f"F {rec['count']} {rec['measured']} {rec['skip']} {rec['rot']} {samples} {derivatives}\n")
        out.write("E\n")


def write_expected(path, runs, n):
    count = 0
    with open(path, "w") as out:
        for stream in runs:
            for correlations, derivative in window_sums(stream):
                words = " ".join(hex_word(c, 2 * n + 18) for c in correlations)
                out.write(f"W {words} {hex_word(derivative, 2 * n + 26)}\n")
                count += 1
        out.write("E\n")
    return count


def write_products(path, rng, width_a, width_b, fraction):
    corners_a, corners_b = corner_values(width_a), corner_values(width_b)
    grid_a, grid_b = np.meshgrid(corners_a, corners_b, indexing="ij")
    a = np.concatenate([grid_a.ravel(), random_values(rng, width_a, 20000)])
    b = np.concatenate([grid_b.ravel(), random_values(rng, width_b, 20000)])
    products = mitchell(a, b) if fraction else leading_one(a, b)
    with open(path, "w") as out:
        for x, y, z in zip(a, b, products):
            out.write(f"P {hex_word(x, width_a)} {hex_word(y, width_b)} {int(z)}\n")
        out.write("E\n")
    return len(a)


def main():
    parser = argparse.ArgumentParser(description="correlator unit test vectors")
    parser.add_argument("--m", type=int, required=True)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    runs = build_runs(args.m, args.n, rng)
    write_stimulus(args.out / "stimulus.txt", runs, args.n)
    windows = write_expected(args.out / "expected.txt", runs, args.n)
    pairs = write_products(args.out / "mitchell.txt", rng, args.n, args.n, True)
    derivatives = write_products(args.out / "leading_one.txt", rng, args.n, args.n + 8, False)
    print(f"vectors: {windows} windows, {pairs} Mitchell and {derivatives} leading-one products")


if __name__ == "__main__":
    main()
