#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-test of the transaction model arithmetic
# ============================================================================

import sys
import traceback
from pathlib import Path

import numpy as np

from skw_model import MainPath, Model, Readback, parse_scenario_text, reset_epochs
from skw_model_arith import (clipped, clog2, fill, gain_update, leading_one, mitchell, offset_gain,
                             offset_update, power_exponent, project_skews, pseudo_inverse_entry, round_shift,
                             saturate, solve_skew, tau_first, tau_second, unresolved_bits)
from skw_model_filters import DEFAULT_PACKAGE, FilterSet, load_filters
from skw_model_loop import Coefficients, Loop, Measurement, measure
from skw_model_regs import EventSet, Operation, Settings, Timeline, apply_writes, reset_values

RESULTS = {"passed": 0, "failed": 0}


def check(label, got, want):
    if got == want:
        RESULTS["passed"] += 1
    else:
        RESULTS["failed"] += 1
        print(f"FAILED {label}: got {got!r}, want {want!r}")


def synthetic_filters():
    # small hand-made taps with the package's orientation, used where the package is not needed
    first = np.array([3, -16, 64, -256, 1024, 0, -1024, 256, -64, 16, -3], dtype=np.int64)
    second = np.array([-11, 90, -433, 708, -433, 90, -11], dtype=np.int64)
    return FilterSet(np.array([-1, 2, -3, 7, 0, -7, 3, -2, 1], dtype=np.int64), 3, first, 10, second, 8)


# ============================================================================
# Notation and formats
# ============================================================================

def test_notation():
    check("round 5,1", round_shift(5, 1), 3)
    check("round -5,1 half up", round_shift(-5, 1), -2)
    check("round -6,2", round_shift(-6, 2), -1)
    check("round s=0", round_shift(7, 0), 7)
    for value, want in ((0, 0), (1, 0), (2, 1), (3, 2), (4, 2), (5, 3), (1024, 10), (1025, 11)):
        check(f"clog2 {value}", clog2(value), want)
    check("sat high", saturate(40000, 16), 32767)
    check("sat low", saturate(-40000, 16), -32768)
    table = {(2, 12): 6, (4, 12): 3, (8, 12): 2, (16, 12): 1, (16, 10): 1, (16, 14): 1}
    for (m, n), want in table.items():
        check(f"U M={m} N={n}", unresolved_bits(m, n), want)


def test_capture_fill():
    check("fill 0x5A7 U=3", int(fill(0x5A7, True, 3)), 0x5A4)
    check("fill -1 U=1", int(fill(-1, True, 1)), -1)
    check("fill -8 U=3", int(fill(-8, True, 3)), -4)
    check("fill -2 U=1", int(fill(-2, True, 1)), -1)
    check("no fill", int(fill(0x5A7, False, 3)), 0x5A7)
    check("fill U=6", int(fill(0x7C0, True, 6)), 0x7E0)
    check("clip low", bool(clipped(-2048, 12)), True)
    check("clip high", bool(clipped(2047, 12)), True)
    check("no clip", bool(clipped(2046, 12)), False)


def test_formats():
    check("y offset 1 LSB", int(offset_gain(100, 64, 0)), 99 * 16)
    check("y gain -0.5", int(offset_gain(100, 0, -32768)), 50 * 16)
    check("y negative rounding", int(offset_gain(-3, 0, 1)), -48)
    check("y zero coefficients", int(offset_gain(-2048, 0, 0)), -2048 * 16)
    check("tau1 max", int(tau_first(2**21 - 1)), 32768)
    check("tau1 min", int(tau_first(-(2**21))), -32768)
    check("tau1 95", int(tau_first(95)), 1)
    check("tau1 96", int(tau_first(96)), 2)
    check("tau1 -32", int(tau_first(-32)), 0)
    check("tau1 -33", int(tau_first(-33)), -1)
    check("tau2 max", int(tau_second(2**21 - 1)), 32768)
    check("tau2 min", int(tau_second(-(2**21))), 32768)
    check("tau2 0.01 Ts", int(tau_second(167772)), 210)


# ============================================================================
# Logarithmic products
# ============================================================================

def mitchell_reference(a, b):
    if a == 0 or b == 0:
        return 0
    ka, kb = abs(a).bit_length() - 1, abs(b).bit_length() - 1
    fa = (abs(a) - (1 << ka)) << (16 - ka)
    fb = (abs(b) - (1 << kb)) << (16 - kb)
    s = fa + fb
    magnitude = (((1 << 16) + s) << (ka + kb)) >> 16 if s < (1 << 16) else (s << (ka + kb + 1)) >> 16
    return magnitude if (a < 0) == (b < 0) else -magnitude


def test_products():
    check("mitchell 3*3", int(mitchell(3, 3)), 8)
    check("mitchell 5*6", int(mitchell(5, 6)), 28)
    check("mitchell -5*6", int(mitchell(-5, 6)), -28)
    check("mitchell 7*7", int(mitchell(7, 7)), 48)
    check("mitchell 1*1", int(mitchell(1, 1)), 1)
    check("mitchell 0", int(mitchell(0, 1234)), 0)
    check("mitchell 2047*-2048", int(mitchell(2047, -2048)), -4192256)
    check("lop 3*5", int(leading_one(3, 5)), 8)
    check("lop -3*5", int(leading_one(-3, 5)), -8)
    check("lop 0", int(leading_one(0, 5)), 0)
    check("lop -8191*-1", int(leading_one(-8191, -1)), 4096)

    rng = np.random.default_rng(5)
    a = rng.integers(-8192, 8192, 20000)
    b = rng.integers(-8192, 8192, 20000)
    a[:50] = 0
    b[50:100] = -8192
    vector = mitchell(a, b)
    check("mitchell vector against scalar", all(int(v) == mitchell_reference(int(x), int(y))
                                                 for v, x, y in zip(vector, a, b)), True)
    worst = max(abs(int(v) - int(x) * int(y)) / max(abs(int(x) * int(y)), 1) for v, x, y in zip(vector, a, b))
    check("mitchell error below 11.2 percent", worst <= 0.1112, True)


# ============================================================================
# Solver, offset and gain loops, host load
# ============================================================================

def test_solver():
    check("u M=4", [pseudo_inverse_entry(d, 4) for d in range(3)], [15, -3, -9])
    check("u M=16 d=0", pseudo_inverse_entry(0, 16), 255)
    check("u M=16 d=8", pseudo_inverse_entry(8, 16), -129)
    check("u M=2", [pseudo_inverse_entry(d, 2) for d in range(2)], [3, -3])
    for m in (2, 4, 8, 16):
        row = [pseudo_inverse_entry(min(d, m - d), m) for d in range(m)]
        check(f"u row sum M={m}", sum(row), 0)

    solution = solve_skew([100, 300, 200, 400], 2**20, 4, 1, 0)
    check("e", solution["e"], [-300, 200, -100, 200])
    check("k", solution["k"], 20)
    check("sh0", solution["sh0"], 2)
    check("E", solution["E"], [-38, 25, -13, 25])
    check("v", solution["v"], [-603, 303, -3, 303])
    check("RES", solution["res"], 200)
    check("k of 2^20+1", solve_skew([0] * 4, 2**20 + 1, 4, 1, 0)["k"], 21)
    small = solve_skew([0, 1, 0, 0], 1, 4, 1, 0)
    check("negative shift", (small["sh0"], small["E"]), (-18, [0, 1 << 17, -1 << 17, 0]))
    check("S <= 0 leaves the solver unused", solve_skew([1, 2, 3, 4], 0, 4, 1, 0)["v"], None)

    rng = np.random.default_rng(9)
    for m in (2, 4, 8, 16):
        correlations = [int(c) for c in rng.integers(-2**40, 2**40, m)]
        update = solve_skew(correlations, int(rng.integers(1, 2**40)), m, 3, 1)["v"]
        check(f"update sums to zero M={m}", sum(update), 0)


def test_offset_gain_loops():
    check("offset update", offset_update([2560, -256, 0, 300], 4, 10, 2), [30, -14, -10, -6])
    second = [1 << 30, 1 << 30, 1 << 30, 3 << 30]
    check("EP", power_exponent(second, 4, 10), 21)
    check("gain update", gain_update(second, 4, 10, 2), [2048, 2048, 2048, -6144])
    check("EP of silence", power_exponent([0] * 16, 16, 13), -17)


def test_projection():
    staged = [1677722, -1677722, -1677722, -1677722]
    projected, legal = project_skews(staged, 4)
    check("R7 load refused", legal, False)
    check("R7 projection", projected[0], 2516583)
    check("projection positive", project_skews([5, 0, 0, 0], 4), ([3, -1, -1, -1], True))
    check("projection negative", project_skews([-5, 0, 0, 0], 4), ([-4, 1, 1, 2], True))
    check("projection edge", project_skews([2**21 - 1, 2**21 - 1], 2), ([0, 0], True))


# ============================================================================
# Correlators and window sums
# ============================================================================

def test_measure():
    from types import SimpleNamespace
    path = SimpleNamespace(m=2, n=2, r=np.array([3, 5, -2, 7, 1, 0]), yd=np.array([4, 1, -3, 9, 0, 0]),
                           y=np.array([16, 32, -24, 40, 0, 0]))
    capture = SimpleNamespace(tag=np.array([0, 1, 0, 1, 1, 0]), skip=np.array([False, False, True, False]),
                              raw=np.array([[7, 1], [7, 2], [3, 3]]), valid=np.ones((3, 2), dtype=bool),
                              clip=np.array([1, 0, 0, 1, 0, 0], dtype=bool), bad=np.array([False, False, True]))
    result = measure(path, capture, 0, 2, False)
    check("correlators with a broken pair", result.correlations, [0, -10])
    check("derivative correlator", result.derivative, 8)
    check("first sums", result.first_sums, [0, 5])
    check("second sums", result.second_sums, [2, 13])
    check("clip count", result.clip_count, 2)
    check("stuck lane 0", result.stuck, True)
    check("bad frame after the window", result.bad, True)


# ============================================================================
# Supervisor and decision order
# ============================================================================

def settings(**changes):
    words = reset_values(4, 12)
    base = Settings.from_words(words)
    for key, value in changes.items():
        setattr(base, key, value)
    return base


def measurement(correlations, derivative=2**20, power=1 << 30, bad=False):
    return Measurement(correlations=correlations, derivative=derivative, first_sums=[0] * 4,
                       second_sums=[power] * 4, clip_count=0, stuck=False, bad=bad, rotation=False)


def test_supervisor():
    loop = Loop(4)
    active = settings(offset_enable=0, gain_enable=0, log2_length=10, power_min=0)
    first = loop.decide(0, 1296, active, measurement([100, 300, 200, 400]), False, [[0] * 4] * 3)
    check("first window sets REF", (loop.supervisor.valid, loop.supervisor.reference, loop.supervisor.good_run),
          (True, 200, 0))
    check("first window updates the store", (first.action, loop.store.skew), ("update", [-603, 303, -3, 303]))

    loop.decide(1, 2576, active, measurement([100, 300, 200, 400]), False, [[0] * 4] * 3)
    check("good run", loop.supervisor.good_run, 1)
    check("gear run", loop.supervisor.gear_run, 1)
    check("REF update", loop.supervisor.reference, 200)

    growth = measurement([0, 2000, 0, 2000])
    loop.decide(2, 3856, active, growth, False, [[0] * 4] * 3)
    loop.decide(3, 5136, active, growth, False, [[0] * 4] * 3)
    check("growth run", loop.supervisor.growth_run, 2)
    before = loop.store.copy()
    decision = loop.decide(4, 6416, active, growth, True, [[8, 0, 0, 0], [1, 2, 3, 4], [0] * 4])
    check("host load wins over rollback", decision.action, "load")
    check("load projection", loop.store.skew, [6, -2, -2, -2])
    check("load writes the snapshot", loop.snapshot, loop.store)
    check("load invalidates REF", loop.supervisor.valid, False)
    check("store changed", decision.changed, loop.store != before)

    frozen = settings(freeze=1, log2_length=10, power_min=0)
    held = loop.store.copy()
    decision = loop.decide(5, 7696, frozen, measurement([100, 300, 200, 400]), False, [[0] * 4] * 3)
    check("freeze holds", (decision.action, loop.store, decision.changed), ("frozen", held, False))
    refused = [[1677722, -1677722, -1677722, -1677722], [0] * 4, [0] * 4]
    decision = loop.decide(6, 8976, frozen, measurement([1, 2, 3, 4]), True, refused)
    check("refused load changes nothing", (decision.action, loop.store), ("refused", held))
    check("refused load event", "LOAD_REFUSED" in decision.events, True)

    rejected = loop.decide(7, 10256, active, measurement([1, 2, 3, 4], derivative=0), False, [[0] * 4] * 3)
    check("S <= 0 rejects", (rejected.accepted, rejected.causes & 0x20), (False, 0x20))
    low = loop.decide(8, 11536, settings(power_min=63, log2_length=10), measurement([1, 2, 3, 4]), False,
                      [[0] * 4] * 3)
    check("low power rejects", low.causes & 0x04, 0x04)

    saturating = Loop(4)
    saturating.store = Coefficients([2**21 - 10, 0, 0, 10 - 2**21], [0] * 4, [0] * 4)
    decision = saturating.decide(0, 1296, active, measurement([0, 0, 0, -40000]), False, [[0] * 4] * 3)
    check("saturation holds the whole store", (decision.events.count("SATURATE"), saturating.store.skew),
          (1, [2**21 - 10, 0, 0, 10 - 2**21]))


def test_rollback():
    loop = Loop(4)
    active = settings(offset_enable=0, gain_enable=0, log2_length=10, power_min=0, roll_run=2, snap_run=1)
    steady = measurement([100, 300, 200, 400])
    loop.decide(0, 0, active, steady, False, [[0] * 4] * 3)
    decision = loop.decide(1, 1, active, steady, False, [[0] * 4] * 3)
    check("snapshot of the store in effect", (decision.snapshot, loop.snapshot.skew), (True, [-603, 303, -3, 303]))
    growth = measurement([0, 4000, 0, 4000])
    loop.decide(2, 2, active, growth, False, [[0] * 4] * 3)
    decision = loop.decide(3, 3, active, growth, False, [[0] * 4] * 3)
    check("rollback restores the snapshot", (decision.action, loop.store.skew),
          ("rollback", [-603, 303, -3, 303]))
    check("rollback clears gear and REF", (loop.supervisor.gear, loop.supervisor.valid), (0, False))


# ============================================================================
# Register legality and event visibility
# ============================================================================

def apb_writes(m, writes):
    operations = []
    for number, (address, data, strobe) in enumerate(writes):
        operation = Operation(order=number, clock=10 + 2 * number, write=True, address=address, data=data,
                              strobe=strobe)
        operation.setup, operation.end, operation.epoch = 10 + 2 * number, 11 + 2 * number, 0
        operations.append(operation)
    apply_writes(operations, [(0, 1000)], m, 12)
    return [op.slverr for op in operations]


def test_register_legality():
    check("WINDOW below PERIOD", apb_writes(16, [(0x00C, 10, 0xF)]), [True])
    check("PERIOD then WINDOW", apb_writes(16, [(0x010, 6, 0xF), (0x00C, 10, 0xF)]), [False, False])
    check("PHASE limit", apb_writes(16, [(0x010, (512 << 16) | 9, 0xF), (0x010, (511 << 16) | 9, 0xF)]),
          [True, False])
    check("SKEW_SHIFT 0", apb_writes(16, [(0x014, 0x02020900, 0xF)]), [True])
    check("SKEW_SHIFT_MAX below", apb_writes(16, [(0x014, 0x02020305, 0xF)]), [True])
    check("DEXP_MAX below MIN", apb_writes(16, [(0x018, (5 << 16) | (8 << 8), 0xF)]), [True])
    check("GROWTH_SHIFT 0", apb_writes(16, [(0x020, 0x80030403, 0xF)]), [True])
    check("signed 22 bits", apb_writes(16, [(0x100, 0x001FFFFF, 0xF), (0x100, 0x00200000, 0xF),
                                            (0x100, 0xFFE00000, 0xF), (0x100, 0xFFDFFFFF, 0xF)]),
          [False, True, False, True])
    check("strobe merges", apb_writes(16, [(0x140, 0xFFFF8000, 0xF), (0x140, 0x00000001, 0x1)]), [False, False])
    check("strobe merge illegal", apb_writes(16, [(0x140, 0x00000080, 0x1), (0x140, 0xFFFF0000, 0xC)]),
          [False, True])
    check("read-only", apb_writes(16, [(0x000, 0, 0xF), (0x200, 0, 0xF)]), [True, True])
    check("index >= M", apb_writes(4, [(0x10C, 0, 0xF), (0x110, 0, 0xF)]), [False, True])
    check("unaligned and unmapped", apb_writes(16, [(0x006, 0, 0xF), (0x024, 0, 0xF), (0x3C0, 0, 0xF)]),
          [True, True, True])
    check("reserved bits ignored", apb_writes(16, [(0x004, 0xFFFFFFE0, 0xF)]), [False])


def test_visibility():
    events = EventSet()
    events.add(100)
    check("not before the event", events.count(100, -1), (0, 0))
    check("within 8 clocks", events.count(104, -1), (0, 1))
    check("after 8 clocks", events.count(108, -1), (1, 1))
    check("clear after the window", events.count(200, 108), (0, 0))
    check("clear inside the window", events.count(200, 104), (0, 1))
    check("event in the clear clock survives", events.count(200, 100), (1, 1))

    timeline = Timeline(0)
    timeline.add(50, 50, 1)
    timeline.add(100, 107, 0)
    timeline.add(103, 103, 1)
    check("set exact", timeline.at(51), (1, True))
    check("clear pending", timeline.at(102)[1], False)
    check("later set wins", timeline.at(104), (1, True))

    active, epochs, _ = reset_epochs(np.array([0, 0, 0, 1, 1, 1, 1, 0, 1, 1, 1, 1], dtype=bool))
    check("first active clock r+2", epochs, [(5, 6), (10, 11)])


# ============================================================================
# Main path against a per-sample implementation
# ============================================================================

def reference_path(x, tag, frame_table, tables, filters, m, n):
    total = len(x)

    def padded(values, index):
        return values[index] if 0 <= index < total else 0

    y, yc, r, over, yd = [], [], [], [], []
    for index in range(total):
        table, sub_adc = tables[frame_table[index // m]], tag[index]
        difference = (x[index] << 6) - table.offset[sub_adc]
        y.append(round_shift(difference * (65536 + table.gain[sub_adc]), 18))
    for index in range(total):
        table, sub_adc = tables[frame_table[index // m]], tag[index]
        tau1 = round_shift(table.skew[sub_adc], 6)
        coarse = sum(int(filters.coarse[k]) * padded(y, index + 4 - k) for k in range(9))
        yc.append(y[index] - round_shift(coarse * tau1, filters.coarse_frac + 18))
    h1, h2 = filters.first_half, filters.second_half
    for index in range(total):
        table, sub_adc = tables[frame_table[index // m]], tag[index]
        tau = table.skew[sub_adc]
        tau1, tau2 = round_shift(tau, 6), round_shift(tau * tau, 27)
        first = sum(int(filters.first[k]) * padded(yc, index + h1 - k) for k in range(len(filters.first)))
        second = sum(int(filters.second[k]) * padded(yc, index + h2 - k) for k in range(len(filters.second)))
        corrected = (y[index] - round_shift(first * tau1, filters.first_frac + 18)
                     - round_shift(second * tau2, filters.second_frac + 22))
        rounded = round_shift(corrected, 4)
        limited = max(min(rounded, (1 << (n - 1)) - 1), -(1 << (n - 1)))
        r.append(limited)
        over.append(limited != rounded)
        yd.append(first >> (filters.first_frac + 4))
    return y, yc, r, over, yd


def test_main_path():
    cases = [(16, 12, synthetic_filters())]
    if DEFAULT_PACKAGE.exists():
        cases += [(m, n, load_filters(m, n)) for m, n in ((16, 12), (2, 12), (16, 14), (4, 12))]
    rng = np.random.default_rng(21)
    for m, n, filters in cases:
        frames = 96
        rotation = np.cumsum(rng.random(frames) < 0.2) % m
        tag = ((np.arange(m)[None, :] + rotation[:, None]) % m).reshape(-1)
        x = rng.integers(-(1 << (n - 1)), 1 << (n - 1), frames * m)
        x[:m] = (1 << (n - 1)) - 1
        tables = [Coefficients.zero(m)]
        for _ in range(2):
            tables.append(Coefficients([int(v) for v in rng.integers(-(1 << 21), 1 << 21, m)],
                                       [int(v) for v in rng.integers(-(1 << 15), 1 << 15, m)],
                                       [int(v) for v in rng.integers(-(1 << 15), 1 << 15, m)]))
        frame_table = np.zeros(frames, dtype=np.int64)
        path = MainPath(m, n, filters, x.astype(np.int64), tag, frames)
        for boundary, table in ((30, 1), (70, 2)):
            path.advance(boundary)
            path.add_table(tables[table])
            path.frame_table[boundary:] = table
            frame_table[boundary:] = table
        path.advance(frames)
        y, yc, r, over, yd = reference_path([int(v) for v in x], [int(v) for v in tag], frame_table, tables,
                                            filters, m, n)
        label = f"main path M={m} N={n}"
        check(f"{label} y", path.y.tolist(), y)
        check(f"{label} yc", path.yc.tolist(), yc)
        check(f"{label} r", path.r[:frames * m].tolist(), r)
        check(f"{label} overrange", path.over.tolist(), over)
        check(f"{label} yd", path.yd.tolist(), yd)
        check(f"{label} overrange seen", any(over), True)


# ============================================================================
# Whole-model scenario at M = 4
# ============================================================================

def scenario_text(m=4, n=12, clocks=1700, lock=7, faults=None, ready_low=(), writes=()):
    # sub-ADC s converts frame f at lane s in clock t_f + d_s; skips every 4th frame from 64 on
    faults = faults or {}
    unresolved = unresolved_bits(m, n)
    frames = clocks - lock + 2
    skip = np.array([f >= 64 and f % 4 == 0 for f in range(frames + 2)])
    rotation = np.cumsum(skip) % m
    valid = np.zeros((clocks, m), dtype=bool)
    early = np.zeros((clocks, m), dtype=bool)
    words = np.zeros((clocks, m), dtype=np.int64)
    for frame in range(frames):
        for lane in range(m):
            clock = lock + frame + (1 if lane >= m // 2 else 0)
            if clock >= clocks:
                continue
            flag = bool(skip[frame + 1]) and lane != rotation[frame]
            word = lane * 256 + frame % 256
            valid[clock, lane] = True
            early[clock, lane] = flag
            words[clock, lane] = (word >> unresolved) << unresolved if flag else word
    for (clock, lane), kind in faults.items():
        if kind == "missing":
            valid[clock, lane] = False
        elif kind == "flag":
            early[clock, lane] = not early[clock, lane]
    lines = [f"cfg {m} {n}"]
    for clock in range(clocks):
        reset = 0 if clock < 3 else 1
        ready = 0 if clock in ready_low else 1
        valid_mask = sum(1 << s for s in range(m) if valid[clock, s])
        early_mask = sum(1 << s for s in range(m) if early[clock, s])
        lanes = " ".join(f"{int(w) & ((1 << n) - 1):x}" for w in words[clock])
        lines.append(f"c {reset} {ready} {valid_mask:x} {early_mask:x} {lanes}")
    lines += [f"a {clock} {text}" for clock, text in writes]
    return "\n".join(lines) + "\n", skip, rotation


def test_scenario():
    m, lock, latency = 4, 7, 20
    writes = [(0, "w 004 8 f"), (0, "w 010 2 f"), (0, "w 00c a f"), (0, "w 044 fff f")]
    writes += [(0, f"w {0x140 + 4 * s:x} 140 f") for s in range(m)]
    writes += [(0, "w 100 5 f"), (0, "r 048"), (40, "w 008 1 f"), (41, "r 048")]
    decision_clock, swap_clock = lock + 1296, lock + 1328
    writes += [(decision_clock - 3, "r 200"), (swap_clock - 2, "r 200"), (swap_clock + 1, "r 200"),
               (swap_clock + 3, "r 204"), (swap_clock + 5, "r 040"), (swap_clock + 7, "r 048"),
               (swap_clock + 9, "r 050"), (swap_clock + 11, "r 054"), (swap_clock + 13, "r 04c"),
               (swap_clock + 15, "r 05c"), (swap_clock + 17, "r 240"), (swap_clock + 19, "r 300"),
               (swap_clock + 21, "w 040 fff f"), (swap_clock + 23, "r 040")]
    missing_clock, flag_clock = lock + 200, lock + 301
    faults = {(missing_clock, 2): "missing", (flag_clock, 3): "flag"}
    ready_low = (lock + 1500 + latency - 1,)
    text, skip, rotation = scenario_text(m=m, lock=lock, faults=faults, ready_low=ready_low, writes=writes)
    model = Model(parse_scenario_text(text), filters=synthetic_filters())
    model.set_latency(latency)
    epoch = model.epochs[0]
    check("lock clock", epoch.lock, lock)
    check("skip requests", model.skip_requests()[:3], [lock + 60, lock + 64, lock + 68])
    check("rotation", epoch.capture.rot[:200].tolist(), rotation[:200].tolist())
    check("missing word event", epoch.events["MISSING"].low, [missing_clock])
    check("ET error frame", epoch.capture.et_error.nonzero()[0].tolist(), [flag_clock - 1 - lock])
    check("no rotation error", int(epoch.capture.rot_error.sum()), 0)

    # capture values with tags and fill
    frame = 101
    expected = []
    for p in range(m):
        sub_adc = (p + int(rotation[frame])) % m
        word = sub_adc * 256 + frame % 256
        flagged = bool(skip[frame + 1]) and sub_adc != rotation[frame]
        expected.append(((word >> 3) << 3) | 4 if flagged else word)
    check("capture values", epoch.capture.x[frame * m:(frame + 1) * m].tolist(), expected)
    missing_frame = missing_clock - 1 - lock
    check("missing word substituted", int(epoch.capture.x[missing_frame * m + (2 - rotation[missing_frame]) % m]),
          0)

    # outputs before and after the host load
    before, lanes_before = 600, epoch.frame_beat(600)[0]
    want = [int(v) << 4 & 0xFFFF for v in epoch.capture.x[before * m:(before + 1) * m]]
    check("output equals capture with zero coefficients", lanes_before, want)
    after = 1400
    want = [(int(v) - 5) << 4 & 0xFFFF for v in epoch.capture.x[after * m:(after + 1) * m]]
    check("output after offset load", epoch.frame_beat(after)[0], want)
    discard = 1500
    check("held beat while TREADY low", model.expected_beat(lock + discard + latency)[1], discard - 1)
    check("next beat after discard", model.expected_beat(lock + discard + latency + 1)[1], discard + 1)

    readback = Readback(model)
    results = {}
    for op in model.operations:
        if not op.write:
            results.setdefault(op.address, []).append(readback.expected(op))
    state = results[0x048]
    check("LOAD_PENDING clear before load", state[0].value & 2, 0)
    check("LOAD_PENDING set", (state[1].value & 2, state[1].mask & 2), (2, 2))
    act = results[0x200]
    check("ACT_SKEW before swap", [a.value for a in act], [0, 0, 3])
    check("ACT_SKEW[1]", results[0x204][0].value, 0xFFFFFFFF)
    status = results[0x040]
    want_status = (1 << 1) | (1 << 2) | (1 << 4) | (1 << 5) | (1 << 6) | (1 << 8)
    check("STATUS after load", (status[0].value, status[0].mask & 0xFFF), (want_status & ~(1 << 4), 0xFFF))
    check("STATUS cleared", status[1].value, 0)
    check("STATE after load", (state[2].value & 0xF, state[2].mask & 0x7), (0x5, 0x7))
    check("MISSING_CNT", results[0x050][0].value, 1)
    check("ET_ERR_CNT", results[0x054][0].value, 1)
    check("WINDOW_CNT", results[0x04C][0].value, 1)
    check("OVERFLOW_CNT before discard", results[0x05C][0].value, 0)
    check("ACT_SKEW2", results[0x240][0].value, 0)
    check("SNAP_SKEW", results[0x300][0].value, 3)


# ============================================================================
# Filter package
# ============================================================================

def test_package():
    if not DEFAULT_PACKAGE.exists():
        check(f"{DEFAULT_PACKAGE.name} present", False, True)
        return
    for m, n in ((16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14)):
        filters = load_filters(m, n)
        check(f"hc antisymmetric M={m} N={n}", filters.coarse.tolist(), (-filters.coarse[::-1]).tolist())
        check(f"h1 antisymmetric M={m} N={n}", filters.first.tolist(), (-filters.first[::-1]).tolist())
        check(f"h2 symmetric M={m} N={n}", filters.second.tolist(), filters.second[::-1].tolist())
        # orientation of the antisymmetric filter: tap k multiplies y[n + H - k], so the response is j*w
        w = np.pi / 4
        first = np.sum(filters.first * np.sin(w * (filters.first_half - np.arange(len(filters.first)))))
        check(f"h1 response M={m} N={n}", abs(first / 2**filters.first_frac / w - 1.0) < 0.05, True)


def main():
    tests = [test_notation, test_capture_fill, test_formats, test_products, test_solver, test_offset_gain_loops,
             test_projection, test_measure, test_supervisor, test_rollback, test_register_legality, test_visibility,
             test_main_path, test_scenario, test_package]
    for test in tests:
        try:
            test()
        except Exception:
            RESULTS["failed"] += 1
            print(f"FAILED {test.__name__} raised")
            traceback.print_exc()
    print(f"model: {RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
