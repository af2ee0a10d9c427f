#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-test of the transaction model arithmetic
# ============================================================================

import sys
import traceback

import numpy as np

from skw_model import MainPath, Model, Readback, capture_frames, parse_scenario_text, reset_epochs
from skw_model_arith import (bank_value, clipped, clog2, direction, distance, dither_states, fill, gain_update,
                             judge_load, leading_one, mitchell, norm, offset_gain, offset_update, power_exponent,
                             project_skews, pseudo_inverse_entry, round_shift, saturate, solve_skew, store_norm,
                             store_value, tau_first, tau_second, tau_third, unresolved_bits)
from skw_model_filters import DEFAULT_PACKAGE, FilterSet, load_filters
from skw_model_loop import REF_FRAC, Coefficients, Loop, Measurement, diag_words, measure
from skw_model_regs import (FIELD_MASKS, EventSet, Operation, Settings, Timeline, apply_writes, reset_values,
                            schedule_operations)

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

    # an early-terminated word is clipped on its upper N-U bits alone
    check("clip flagged high U=1", bool(clipped(2046, 12, True, 1)), True)
    check("clip flagged high U=1 low bit set", bool(clipped(2047, 12, True, 1)), True)
    check("no clip flagged U=1", bool(clipped(2044, 12, True, 1)), False)
    check("clip flagged low U=1", bool(clipped(-2047, 12, True, 1)), True)
    check("no clip unflagged -2047", bool(clipped(-2047, 12)), False)
    check("clip flagged high U=6", bool(clipped(0x7C0, 12, True, 6)), True)
    check("no clip flagged U=6", bool(clipped(0x7BF, 12, True, 6)), False)
    check("clip flagged low U=6", bool(clipped(-2048 + 63, 12, True, 6)), True)
    check("no clip flagged low U=6", bool(clipped(-2048 + 64, 12, True, 6)), False)
    check("clip flagged N=14 U=1", bool(clipped(8190, 14, True, 1)), True)
    words = np.array([2046, 2046, 2047, -2047, -2048, 0])
    flags = np.array([False, True, False, True, False, True])
    check("clip vector", clipped(words, 12, flags, 1).tolist(), [False, True, True, True, True, False])


def test_capture_clip():
    # frame 1 is a skip frame, so lanes 1 to 3 of frame 0 are early-terminated (U = 3)
    from types import SimpleNamespace
    m, n, frames, lock = 4, 12, 3, 2
    clocks = lock + frames + 2
    words = np.zeros((clocks, m), dtype=np.int64)
    early = np.zeros((clocks, m), dtype=bool)
    arrival = [lock + lane // 2 for lane in range(m)]
    for lane, word in enumerate((2040, 2040, 2047, 2039)):
        words[arrival[lane], lane] = word
        early[arrival[lane], lane] = lane != 0
    for lane, word in enumerate((-2048, -2041, -2048 + 7, 2047)):
        words[arrival[lane] + 1, lane] = word
    scenario = SimpleNamespace(m=m, n=n, words=words, early=early, valid=np.ones((clocks, m), dtype=bool))
    skip = np.array([False, True, False, False])
    rot = np.array([0, 1, 1, 1])
    capture = capture_frames(scenario, lock, clocks - 1, frames, skip, rot, 3)
    check("capture flags", capture.early[:m].tolist(), [False, True, True, True])
    check("capture clip of flagged words", capture.clip[:m].tolist(), [False, True, True, False])
    check("capture clip of full words", capture.clip[m:2 * m].tolist(), [False, False, True, True])
    check("capture fill of a flagged rail word", int(capture.x[2]), 2044)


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
    check("tau3 0.01 Ts", int(tau_third(167772)), 22)
    check("tau3 -0.01 Ts", int(tau_third(-167772)), -22)
    check("tau3 max", int(tau_third(2**21 - 1)), 43691)
    check("tau3 min", int(tau_third(-(2**21))), -43691)
    check("tau3 zero", int(tau_third(0)), 0)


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
    check("rho", solution["rho"], [-75, 50, -25, 50])
    check("RES", solution["res"], 200)
    check("k of 2^20+1", solve_skew([0] * 4, 2**20 + 1, 4, 1, 0)["k"], 21)
    capped = solve_skew([100, 300, 200, 400], 2**20, 4, 2, 6, 5)
    check("shift capped at SKEW_SHIFT_MAX", (capped["sh"], capped["E"]), (7, [-3, 1, -1, 1]))
    check("residue independent of the step", capped["res"], 200)
    small = solve_skew([0, 1, 0, 0], 1, 4, 1, 0)
    check("negative shift", (small["sh0"], small["E"]), (-18, [0, 1 << 17, -1 << 17, 0]))
    check("S <= 0 leaves the solver unused", solve_skew([1, 2, 3, 4], 0, 4, 1, 0)["v"], None)

    # E at 24 bits and rho at 32 bits saturate, the update still sums to zero
    large = solve_skew([0, 1 << 30, 0, 0], 1, 4, 1, 0)
    check("E saturates", large["E"], [0, (1 << 23) - 1, -(1 << 23), 0])
    check("rho saturates", large["rho"], [0, (1 << 31) - 1, -(1 << 31), 0])
    check("RES saturates", large["res"], 2**32 - 1)
    check("saturated E sums v to zero", sum(large["v"]), 0)
    huge = solve_skew([0, 1 << 40, 0, -(1 << 40)], 1, 4, 1, 0)
    check("RES limited to 32 bits", huge["res"], 2**32 - 1)

    check("direction product", direction([40000, -5, 0, 3], [40000, 3, 7, -2]), 32767 * 32767 - 15 - 6)
    check("direction saturates low", direction([-40000], [40000]), -32768 * 32767)
    check("distance and size", distance([40000, -5, 0, 3], [40000, 3, 7, -2]), (0 + 8 + 7 + 5, 32767 + 5 + 0 + 3))
    check("distance saturates both vectors", distance([-40000, 70000], [40000, 32767]), (32767 + 32768, 32768 + 32767))
    check("saturated entries leave no distance", distance([-200000, 200000], [-40000, 40000]), (0, 65535))
    check("size is of the first vector", distance([1, -2], [100, 300]), (99 + 302, 3))
    check("norm", norm([-3, 4, 0]), 7)
    check("norm limit", norm([2**31, 2**31, 5]), 2**32 - 1)

    rng = np.random.default_rng(9)
    for m in (2, 4, 8, 16):
        correlations = [int(c) for c in rng.integers(-2**40, 2**40, m)]
        update = solve_skew(correlations, int(rng.integers(1, 2**40)), m, 3, 1)["v"]
        check(f"update sums to zero M={m}", sum(update), 0)


def test_offset_gain_loops():
    # ko = 10 + 2 + 2 - 22 = -8 shifts left, ko = 16 + 1 + 15 - 22 = 10 shifts right
    check("offset update ko < 0", offset_update([10, -1, 0, 3], 4, 10, 2),
          [4 * 2560 - 3072, -4 * 256 - 3072, -3072, 4 * 768 - 3072])
    check("offset update ko > 0", offset_update([5 << 10, -(3 << 10) - 1], 2, 16, 15), [2 * 5 - 1, 2 * -4 - 1])
    second = [1 << 30, 1 << 30, 1 << 30, 3 << 30]
    check("EP", power_exponent(second, 4, 10), 21)
    check("gain update kg = 4", gain_update(second, 4, 10, 2), [2 << 26, 2 << 26, 2 << 26, -6 << 26])
    check("gain update kg < 0", gain_update([1 << 20, 3 << 20], 2, 10, 1), [1 << 29, -1 << 29])
    check("EP of silence", power_exponent([0] * 16, 16, 13), -17)

    # stores carry 16 fraction bits more than the banks
    check("bank rounds half up", [bank_value(v, 16) for v in (98304, 98303, -98304, -98305)], [2, 1, -1, -2])
    check("bank saturates", [bank_value(v, 16) for v in (2**31 - 1, 2**31 - 2**15, -2**31)], [32767, 32767, -32768])
    check("load enters the store", [store_value(v) for v in (5, -32768, 32767)], [5 << 16, -2**31, 32767 << 16])
    check("store norm", store_norm([3 << 16, -(1 << 16) + 1, 0]), 3)
    check("store norm limit", store_norm([2**47, 2**47]), 2**32 - 1)

    # the gear adds to ko and kg
    check("offset update gear 3, ko = -5", offset_update([10, -1, 0, 3], 4, 10, 2, 3), [896, -512, -384, 0])
    check("offset update gear 1, ko = 11", offset_update([5 << 10, -(3 << 10) - 1], 2, 16, 15, 1), [4, -4])
    check("gain update gear 2, kg = 6", gain_update(second, 4, 10, 2, 2), [2 << 24, 2 << 24, 2 << 24, -6 << 24])
    check("gain update gear 1, kg = -7", gain_update([1 << 20, 3 << 20], 2, 10, 1, 1), [1 << 28, -1 << 28])


def test_projection():
    staged = [1677722, -1677722, -1677722, -1677722]
    projected, legal = project_skews(staged, 4)
    check("R7 load refused", legal, False)
    check("R7 projection", projected[0], 2516583)
    check("projection positive", project_skews([5, 0, 0, 0], 4), ([3, -1, -1, -1], True))
    check("projection negative", project_skews([-5, 0, 0, 0], 4), ([-4, 1, 1, 2], True))
    check("projection edge", project_skews([2**21 - 1, 2**21 - 1], 2), ([0, 0], True))

    # the sums of the staged offsets and gains must lie in the inner half of the range of M entries
    skews = [0, 0, 0, 0]
    edge = [2**14 - 1, -(2**14), 0, 1]
    check("load at the inner-half limit", judge_load([skews, edge, edge], 4), (skews, True))
    top = [2**15 - 1, -(2**15), 2**14 - 1, 2**14]
    check("entries past the inner half with the sum inside", judge_load([skews, top, top], 4), (skews, True))
    check("sums at the limits", (judge_load([skews, [2**14 - 1] * 4, [-(2**14)] * 4], 4)[1],
                                 judge_load([skews, [-(2**14)] * 4, [2**14 - 1] * 4], 4)[1]), (True, True))
    for name, values in (("offset", [2**14] * 4), ("offset", [-(2**14)] * 3 + [-(2**14) - 1]),
                         ("gain", [2**15 - 1] * 2 + [2**14, 1]), ("gain", [-(2**15)] * 4)):
        staged = [skews, values, [0] * 4] if name == "offset" else [skews, [0] * 4, values]
        check(f"load refused for the {name} sum {sum(values)}", judge_load(staged, 4)[1], False)
    check("load refused for the skew projection", judge_load([[1677722, -1677722, -1677722, -1677722], edge, edge],
                                                             4)[1], False)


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
    base.log2_length, base.power_min = 10, 0
    for key, value in changes.items():
        setattr(base, key, value)
    return base


def measurement(correlations, derivative=2**20, power=1 << 30, bad=False, first_sums=None):
    return Measurement(correlations=correlations, derivative=derivative, first_sums=first_sums or [0] * 4,
                       second_sums=[power] * 4, clip_count=0, stuck=False, bad=bad, rotation=False)


NO_LOAD = [[0] * 4] * 3


def test_supervisor():
    loop = Loop(4)
    skew_only = settings(offset_enable=0, gain_enable=0, intervention=0, gear_run=4)
    first = loop.decide(0, 0, skew_only, measurement([100, 300, 200, 400]), False, NO_LOAD)
    check("first window sets REF", (loop.supervisor.valid, loop.supervisor.reference, loop.supervisor.good_run),
          (True, 200 << REF_FRAC, 0))
    check("first window updates the store", (first.action, first.applied, loop.store.skew),
          ("update", True, [-603, 303, -3, 303]))
    check("residue vector kept", (loop.supervisor.last_vector, loop.supervisor.last_valid), ([-75, 50, -25, 50], True))

    loop.decide(1, 1, skew_only, measurement([100, 300, 200, 400]), False, NO_LOAD)
    check("good run", loop.supervisor.good_run, 1)
    check("gear run", loop.supervisor.gear_run, 1)
    check("REF update", loop.supervisor.reference, 200 << REF_FRAC)

    # a jump whose direction disagrees is a deficit hold, which restarts REF and leaves the gear run alone
    turned = measurement([-1000, -3000, -2000, -4000])
    decision = loop.decide(2, 2, skew_only, turned, False, NO_LOAD)
    check("jump without direction", (loop.supervisor.reference, loop.supervisor.good_run,
                                     loop.supervisor.growth_run, loop.supervisor.gear_run), (2000 << REF_FRAC, 0, 0, 1))
    check("jump window held", (decision.applied, decision.holds), (False, 0x1C0))

    # a jump in the same direction that lies far from the last vector is directed, not confirmed: it is held at
    # the raised gear and grows
    loop.supervisor.gear = 2
    grown = measurement([-10000, -30000, -20000, -40000])
    decision = loop.decide(3, 3, skew_only, grown, False, NO_LOAD)
    check("directed jump after a deficit hold", (decision.applied, decision.holds, loop.supervisor.saved_valid,
                                                 loop.supervisor.growth_run, loop.supervisor.gear,
                                                 loop.supervisor.gear_run, loop.supervisor.good_run,
                                                 loop.supervisor.reference),
          (False, 0x1C0, True, 1, 2, 1, 0, 6500 << REF_FRAC))

    # the same vector again confirms the change, restores the saved gear and restarts REF
    decision = loop.decide(4, 4, skew_only, grown, False, NO_LOAD)
    check("confirmed window after a deficit hold", (decision.applied, loop.supervisor.saved_valid,
                                                    loop.supervisor.growth_run, loop.supervisor.gear,
                                                    loop.supervisor.gear_run, loop.supervisor.good_run,
                                                    loop.supervisor.reference),
          (True, False, 0, 0, 0, 0, 20000 << REF_FRAC))

    # gear run counts windows at or above REF whether consecutive or not
    counting = Loop(4)
    counting.decide(0, 0, skew_only, measurement([100, 300, 200, 400]), False, NO_LOAD)
    runs = []
    for number, correlations in enumerate(([100, 300, 200, 400], [10, 30, 20, 40], [100, 300, 200, 400])):
        counting.decide(1 + number, 0, skew_only, measurement(correlations), False, NO_LOAD)
        runs.append(counting.supervisor.gear_run)
    check("gear run not cleared by a lower window", runs, [1, 1, 2])
    geared = Loop(4)
    fast = settings(offset_enable=0, gain_enable=0, intervention=0, gear_run=2, skew_shift_max=2)
    gears = []
    for number in range(6):
        geared.decide(number, 0, fast, measurement([100, 300, 200, 400]), False, NO_LOAD)
        gears.append(geared.supervisor.gear)
    check("gear grows to SKEW_SHIFT_MAX", gears, [0, 0, 1, 1, 1, 1])
    doubling = Loop(4)
    steps = settings(offset_enable=0, gain_enable=0, intervention=0, gear_run=1, skew_shift_max=4)
    gears, runs = [], []
    for number in range(17):
        doubling.decide(number, 0, steps, measurement([100, 300, 200, 400]), False, NO_LOAD)
        gears.append(doubling.supervisor.gear)
        runs.append(doubling.supervisor.gear_run)
    check("gear run limit GEAR_RUN << gear", gears, [0, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3])
    check("gear run restarts at the limit past SKEW_SHIFT_MAX", runs[7:], [0, 1, 2, 3, 4, 5, 6, 7, 0, 1])
    decision = geared.decide(6, 0, fast, measurement([100, 300, 200, 400]), False, NO_LOAD, step_change=True)
    check("STEP change returns the gear to zero before the solver", (decision.solution["sh"], geared.supervisor.gear),
          (3, 0))

    before = loop.store.copy()
    decision = loop.decide(4, 4, skew_only, grown, True, [[8, 0, 0, 0], [1, 2, 3, 4], [0] * 4])
    check("host load wins over the window", (decision.action, decision.applied), ("load", False))
    check("load projection", loop.store.skew, [6, -2, -2, -2])
    check("load offsets enter the store shifted", (loop.store.offset, decision.bank.offset),
          ([1 << 16, 2 << 16, 3 << 16, 4 << 16], [1, 2, 3, 4]))
    check("snapshot reads as a bank takes it", decision.snapshot_values.offset, [1, 2, 3, 4])
    check("load writes the snapshot", loop.snapshot, loop.store)
    check("load invalidates REF, zeroes the gear and the runs",
          (loop.supervisor.valid, loop.supervisor.gear, loop.supervisor.good_run, loop.supervisor.growth_run,
           loop.supervisor.gear_run), (False, 0, 0, 0, 0))
    check("store changed", decision.changed, loop.store != before)

    frozen = settings(freeze=1, intervention=0)
    held = loop.store.copy()
    supervisor = (loop.supervisor.valid, loop.supervisor.reference, loop.supervisor.good_run)
    decision = loop.decide(5, 5, frozen, measurement([100, 300, 200, 400]), False, NO_LOAD)
    check("freeze holds", (decision.action, loop.store, decision.changed), ("frozen", held, False))
    check("freeze holds the supervisor", (loop.supervisor.valid, loop.supervisor.reference,
                                          loop.supervisor.good_run), supervisor)
    refused = [[1677722, -1677722, -1677722, -1677722], [0] * 4, [0] * 4]
    decision = loop.decide(6, 6, frozen, measurement([1, 2, 3, 4]), True, refused)
    check("refused load changes nothing", (decision.action, loop.store), ("refused", held))
    check("refused load event", "LOAD_REFUSED" in decision.events, True)
    bounded = Loop(4)
    bounded.decide(0, 0, frozen, measurement([1, 2, 3, 4]), True, [[8, 0, 0, 0], [1, 2, 3, 4], [5, 6, 7, 8]])
    kept = bounded.store.copy()
    for name, staged in (("offset", [[0] * 4, [2**14] * 4, [0] * 4]),
                         ("gain", [[0] * 4, [0] * 4, [-(2**14)] * 3 + [-(2**14) - 1]])):
        snapshot = bounded.snapshot.copy()
        decision = bounded.decide(7, 7, frozen, measurement([1, 2, 3, 4]), True, staged)
        check(f"load with a {name} sum outside the inner half refused",
              (decision.action, "LOAD_REFUSED" in decision.events, decision.changed, bounded.store, bounded.snapshot),
              ("refused", True, False, kept, snapshot))
    limit = [[0] * 4, [2**14 - 1, -(2**14), 2**14 - 1, -(2**14)], [-(2**14), 2**14 - 1, 0, 0]]
    decision = bounded.decide(8, 8, frozen, measurement([1, 2, 3, 4]), True, limit)
    check("load at the inner-half limit carried out", (decision.action, decision.bank.offset, decision.bank.gain),
          ("load", limit[1], limit[2]))
    disabled = loop.decide(7, 7, settings(skew_enable=0, offset_enable=0, gain_enable=0, intervention=0),
                           measurement([100, 300, 200, 400]), False, NO_LOAD)
    check("all loops disabled", (disabled.action, disabled.changed), ("frozen", False))

    rejected = loop.decide(8, 8, skew_only, measurement([1, 2, 3, 4], derivative=0), False, NO_LOAD)
    check("S <= 0 rejects", (rejected.accepted, rejected.causes, rejected.holds), (False, 0x20, 0))
    low = loop.decide(9, 9, settings(power_min=63), measurement([1, 2, 3, 4]), False, NO_LOAD)
    check("low power rejects", low.causes & 0x04, 0x04)
    quiet = loop.decide(9, 9, settings(power_min=0), measurement([1, 2, 3, 4], power=0), False, NO_LOAD)
    check("EP is signed", (quiet.power, quiet.causes & 0x04), (-12, 0x04))
    check("DIAG_POWER in two's complement", diag_words(quiet)["DIAG_POWER"], (64 - 12, 0xFFFFFFFF))
    check("DIAG_CAUSE with reserved bits", diag_words(quiet)["DIAG_CAUSE"], (quiet.causes, 0xFFFFFFFF))
    check("rejected window changes nothing", (loop.store, loop.supervisor.valid), (held, False))

    # the offset store spans 32 bits, so an update that would pass 2^31 is held whole
    saturating = Loop(4)
    saturating.store = Coefficients([2**21 - 10, 0, 0, 10 - 2**21], [2**31 - 10, 0, 0, 10 - 2**31], [0] * 4)
    offsets = measurement([0, 0, 0, -40000], first_sums=[1 << 20, 0, 0, 0])
    decision = saturating.decide(0, 0, settings(gain_enable=0, intervention=0), offsets, False, NO_LOAD)
    check("saturation holds each store whole, one event a decision",
          (decision.events.count("SATURATE"), saturating.store.skew, saturating.store.offset, decision.changed),
          (1, [2**21 - 10, 0, 0, 10 - 2**21], [2**31 - 10, 0, 0, 10 - 2**31], False))
    check("saturated skew update is not applied", (decision.applied, saturating.supervisor.valid), (False, False))
    fitting = Loop(4)
    fitting.store = Coefficients([0] * 4, [2**31 - 1 - (3 << 28), 0, 0, 0], [0] * 4)
    decision = fitting.decide(0, 0, settings(skew_enable=0, gain_enable=0, intervention=0), offsets, False,
                              NO_LOAD)
    check("offset update up to the store limit", (fitting.store.offset[0], decision.bank.offset[0], decision.changed),
          (2**31 - 1, 32767, True))


def test_gear_steps():
    # offset and gain steps shrink with the gear that the solver of the same window uses
    sums = Measurement(correlations=[100, 300, 200, 400], derivative=2**20, first_sums=[10 << 12, -1 << 12, 0, 3 << 12],
                       second_sums=[1 << 30, 1 << 30, 1 << 30, 3 << 30], clip_count=0, stuck=False, bad=False,
                       rotation=False)
    offsets_gear_0 = [7168 << 12, -4096 << 12, -3072 << 12, 0]
    offsets_gear_1 = [3584 << 12, -2048 << 12, -1536 << 12, 0]
    offsets_gear_2 = [1792 << 12, -1024 << 12, -768 << 12, 0]
    gains_gear_0 = [2 << 26, 2 << 26, 2 << 26, -6 << 26]
    gains_gear_2 = [2 << 24, 2 << 24, 2 << 24, -6 << 24]
    no_skew = settings(skew_enable=0, intervention=0, skew_shift=1, offset_shift=2, gain_shift=2)

    loop = Loop(4)
    loop.supervisor.gear = 2
    decision = loop.decide(0, 0, no_skew, sums, False, NO_LOAD)
    check("gear 2 shifts dO and dG", (decision.updates["offset"], decision.updates["gain"]),
          (offsets_gear_2, gains_gear_2))
    check("gear 2 store update", (loop.store.offset, loop.store.gain), (offsets_gear_2, gains_gear_2))
    check("NO and NG of the shifted updates", decision.norms[1:], ((3584 << 12) >> 16, (12 << 24) >> 16))
    decision = loop.decide(1, 1, no_skew, sums, False, NO_LOAD, step_change=True)
    check("STEP change returns the gear to zero before the offset and gain loops",
          (decision.updates["offset"], decision.updates["gain"], decision.gear), (offsets_gear_0, gains_gear_0, 0))

    loop.supervisor.gear = 2
    loop.decide(2, 2, no_skew, sums, True, [[0] * 4, [0] * 4, [0] * 4])
    decision = loop.decide(3, 3, no_skew, sums, False, NO_LOAD)
    check("gear zero after a host load", decision.updates["offset"], offsets_gear_0)

    # a gear step of window w applies to the offset and gain loops from window w + 1
    stepping = Loop(4)
    fast = settings(gain_enable=0, intervention=0, gear_run=2, skew_shift=1, skew_shift_max=2, offset_shift=2)
    firsts, gears = [], []
    for number in range(5):
        decision = stepping.decide(number, 0, fast, sums, False, NO_LOAD)
        firsts.append(decision.updates["offset"][0])
        gears.append(decision.gear)
    check("gear left by each decision", gears, [0, 0, 1, 1, 1])
    check("offset step follows the previous decision's gear", firsts,
          [offsets_gear_0[0]] * 3 + [offsets_gear_1[0]] * 2)
    check("offset and skew stores both updated", (stepping.store.offset[0], stepping.supervisor.valid),
          (3 * offsets_gear_0[0] + 2 * offsets_gear_1[0], True))


def test_agreement():
    loop = Loop(4)
    steady = measurement([100, 300, 200, 400], first_sums=[1 << 16, 0, 0, 0])
    active = settings()
    first = loop.decide(0, 0, active, steady, False, NO_LOAD)
    check("no history holds every loop", (first.holds, "HOLD" in first.events, first.changed), (0x1C0, True, False))
    check("held window leaves the supervisor", loop.supervisor.valid, False)
    loop.decide(1, 0, active, steady, False, NO_LOAD)
    third = loop.decide(2, 0, active, steady, False, NO_LOAD)
    check("three rates seen, all agree", (third.holds, third.applied, third.changed), (0, True, True))
    check("norms of the window", third.norms, (200, loop.history[2][1], loop.history[2][2]))

    # twice the norm agrees at AGREE_SHIFT 1, more does not
    doubled = loop.decide(3, 0, active, measurement([200, 600, 400, 800]), False, NO_LOAD)
    check("norm at the limit agrees", doubled.holds & 0x40, 0)
    tripled = loop.decide(4, 0, active, measurement([300, 900, 600, 1200]), False, NO_LOAD)
    check("norm past the limit holds", tripled.holds & 0x40, 0x40)
    check("history written whatever the outcome", loop.history[1][0], 600)
    wide = loop.decide(5, 0, settings(agree_shift=2), measurement([300, 900, 600, 1200]), False, NO_LOAD)
    check("AGREE_SHIFT widens the check", wide.holds & 0x40, 0)

    kept = list(loop.history)
    rejected = loop.decide(6, 0, active, measurement([1, 2, 3, 4], bad=True), False, NO_LOAD)
    check("rejected window leaves the history", (loop.history, rejected.holds), (kept, 0))
    frozen = loop.decide(7, 0, settings(freeze=1), measurement([50, 150, 100, 200]), False, NO_LOAD)
    check("frozen window writes the history", loop.history[7 % 3][0], 101)
    check("frozen window may hold", frozen.holds & 0x40, 0)

    restarted = loop.decide(8, 0, active, steady, False, NO_LOAD, restart=True)
    check("settings change restarts the history", (restarted.holds, loop.history.count(None)), (0x1C0, 2))
    off = loop.decide(9, 0, settings(intervention=0), steady, False, NO_LOAD)
    check("no intervention, no hold", (off.holds, off.changed), (0, True))
    loop.decide(10, 0, active, steady, True, [[0] * 4, [0] * 4, [0] * 4])
    check("carried-out load clears the history", loop.history, [None] * 3)
    loop.decide(11, 0, active, steady, False, NO_LOAD)
    loop.decide(12, 0, active, steady, False, NO_LOAD)
    refused = [[1677722, -1677722, -1677722, -1677722], [0] * 4, [0] * 4]
    loop.decide(13, 0, active, steady, True, refused)
    check("refused load keeps the history", loop.history.count(None), 0)


def test_growth_consistency():
    # growth needs a directed jump, whatever the other rates' norms, and a window with a weaker S directs nothing.
    # The directed jump lies far from the last vector, and its deficit of 2 lets it through while SAVED is invalid.
    runs = {}
    for label, derivative in (("directed", 2**20), ("weaker S", 2**16)):
        loop = Loop(4)
        active = settings(offset_enable=0, gain_enable=0, intervention=0)
        for window in range(3):
            loop.decide(window, 0, active, measurement([100, 300, 200, 400]), False, NO_LOAD)
        jump = loop.decide(3, 0, active, measurement([2000, 6000, 4000, 8000], derivative=derivative), False, NO_LOAD)
        runs[label] = (jump.applied, loop.supervisor.growth_run)
    check("directed jump is growth", runs["directed"], (True, 1))
    check("jump with a weaker S is held, no growth", runs["weaker S"], (False, 0))


def test_precision_watch():
    skew_only = settings(offset_enable=0, gain_enable=0, intervention=0, gear_run=15)
    steady, turned = measurement([100, 300, 200, 400]), measurement([-1600, -4800, -3200, -6400])
    loop = Loop(4)
    state = loop.supervisor
    loop.decide(0, 0, skew_only, steady, False, NO_LOAD)
    check("first ready window sets PREC and KREF", (state.precision_valid, state.precision, state.kref),
          (True, 200 << REF_FRAC, 20))
    loop.decide(1, 0, skew_only, steady, False, NO_LOAD)

    # RES 3200 against PREC 200 is a deficit of 2, and a window turned against the last vector is held even there
    before = loop.store.copy()
    first = loop.decide(2, 0, skew_only, turned, False, NO_LOAD)
    check("deficit hold writes nothing", (first.applied, first.holds, "HOLD" in first.events, loop.store),
          (False, 0x1C0, True, before))
    check("first deficit saves the gear without raising it", (state.saved_valid, state.saved_gear, state.gear),
          (True, 0, 0))
    check("held window restarts REF through the residue watch", state.reference, 3200 << REF_FRAC)
    check("PREC rises by a sixteenth", state.precision, (200 << REF_FRAC) + ((200 << REF_FRAC) >> 4))

    # the same vector again confirms a real change, which restores the saved gear and restarts PREC and KREF
    confirmed = loop.decide(3, 0, skew_only, turned, False, NO_LOAD)
    check("confirmed window applied and restores the gear", (confirmed.applied, state.saved_valid, state.gear),
          (True, False, 0))
    check("restoring window restarts PREC and KREF", (state.precision, state.kref, state.kref_count),
          (3200 << REF_FRAC, 20, 0))
    check("restoring window restarts REF", (state.reference, state.growth_run), (3200 << REF_FRAC, 0))

    # a second unconfirmed deficit raises the gear to 2 * (deficit + 2)
    raising = Loop(4)
    for window in range(2):
        raising.decide(window, 0, skew_only, steady, False, NO_LOAD)
    raising.decide(2, 0, skew_only, turned, False, NO_LOAD)
    flipped = measurement([1600, 4800, 3200, 6400])
    raising.decide(3, 0, skew_only, flipped, False, NO_LOAD)
    check("second deficit raises the gear", (raising.supervisor.gear, raising.supervisor.saved_gear), (8, 0))

    # KREF is forgotten by one after 16 ready windows below it and leaves the saved gear alone. S at 2^17 puts RES
    # eight times higher and k three below KREF, a deficit of 3. PREC rises once to 212.5 in the window that saves
    # the gear and keeps that value while SAVED is valid, so P stays 213 and every later hold raises the gear to 10.
    weak = Loop(4)
    weak.decide(0, 0, skew_only, steady, False, NO_LOAD)
    weak.decide(1, 0, skew_only, measurement([100, 300, 200, 400], derivative=2**17), False, NO_LOAD)
    check("weaker S is a deficit", (weak.supervisor.saved_valid, weak.supervisor.kref), (True, 20))
    for window in range(2, 17):
        weak.decide(window, 0, skew_only, measurement([100, 300, 200, 400], derivative=2**17), False, NO_LOAD)
    check("KREF forgotten, saved gear kept", (weak.supervisor.kref, weak.supervisor.kref_count,
                                              weak.supervisor.saved_valid, weak.supervisor.saved_gear,
                                              weak.supervisor.gear), (19, 0, True, 0, 10))
    check("PREC kept above by held windows while SAVED is valid", weak.supervisor.precision,
          (200 << REF_FRAC) + ((200 << REF_FRAC) >> 4))

    # S at 2^18 gives RES 800 at k = 18 = KREF - 1 with G = 800 to the last vector, within P << 2 = 852, so the
    # window is confirmed with d = 0 and R above PREC, and restores the gear saved before the fall of KREF
    restoring = weak.decide(17, 0, skew_only, measurement([100, 300, 200, 400], derivative=2**18), False, NO_LOAD)
    check("restore after a KREF fall", (restoring.applied, weak.supervisor.gear, weak.supervisor.gear_run,
                                        weak.supervisor.saved_valid),
          (True, 0, 0, False))
    check("restore after a KREF fall restarts PREC and KREF", (weak.supervisor.precision, weak.supervisor.kref,
                                                               weak.supervisor.kref_count), (800 << REF_FRAC, 18, 0))

    # a STEP change drops the saved gear, a load clears the whole watch
    loop.decide(4, 0, skew_only, steady, False, NO_LOAD)
    loop.decide(5, 0, skew_only, turned, False, NO_LOAD)
    loop.decide(6, 0, skew_only, steady, False, NO_LOAD, step_change=True)
    check("STEP change drops the saved gear", state.saved_valid, False)
    loop.decide(7, 0, skew_only, steady, True, [[0] * 4] * 3)
    check("load clears the precision watch", (state.precision_valid, state.saved_valid, state.last_valid),
          (False, False, False))


def primed_watch(precision, kref=20, count=0, gear=0, gear_run=0, saved=None, last=None, reference=None):
    # precision watch past its first window, REF given at its full scale
    loop = Loop(4)
    state = loop.supervisor
    state.precision, state.precision_valid = precision << REF_FRAC, True
    state.kref, state.kref_count = kref, count
    state.gear, state.gear_run = gear, gear_run
    if saved is not None:
        state.saved_gear, state.saved_valid = saved, True
    if last is not None:
        state.last_vector, state.last_valid = list(last), True
    if reference is not None:
        state.reference, state.valid = reference, True
    return loop


def precision_outcome(loop, vector, k=20):
    # hold, directed, restart, gear, gear run and SAVED after the precision watch of one ready window
    hold, directed, restart, _ = loop.precision_steps(settings(), sum(abs(v) for v in vector), vector, k)
    state = loop.supervisor
    return hold, directed, restart, state.gear, state.gear_run, state.saved_valid


def test_precision_rules():
    # distance at P << 2: PREC 1000, so 4000, while a quarter of the size stays at 3000; RES 12000 is a deficit of 2
    last = [2000, -2000, 2000, -2000]
    loop = primed_watch(1000, kref=21, count=7, gear=5, gear_run=3, saved=1, last=last, reference=1000 << REF_FRAC)
    check("G at P << 2 confirms and restores", precision_outcome(loop, [3000, -3000, 3000, -3000]),
          (False, True, True, 1, 0, False))
    check("restore restarts PREC and KREF", (loop.supervisor.precision, loop.supervisor.kref,
                                             loop.supervisor.kref_count), (12000 << REF_FRAC, 20, 0))
    loop = primed_watch(1000, kref=21, count=7, gear=5, gear_run=3, saved=1, last=last, reference=1000 << REF_FRAC)
    check("G one past P << 2 is directed and held without raising the gear",
          precision_outcome(loop, [3001, -3000, 3000, -3000]), (True, True, False, 5, 3, True))
    check("held directed window keeps SAVED and PREC, KREF steps on",
          (loop.supervisor.saved_gear, loop.supervisor.precision, loop.supervisor.kref, loop.supervisor.kref_count),
          (1, 1000 << REF_FRAC, 21, 8))

    # the same window turned, orthogonal or at k = KREF - 2 is not directed, so the hold raises the gear
    loop = primed_watch(1000, kref=21, count=7, gear=5, gear_run=3, saved=1, last=last, reference=1000 << REF_FRAC)
    check("turned window held and raises the gear to 2 * (d + 2)",
          precision_outcome(loop, [-3000, 3000, -3000, 3000]), (True, False, False, 8, 0, True))
    loop = primed_watch(1000, kref=21, count=7, gear=5, gear_run=3, saved=1, last=last, reference=1000 << REF_FRAC)
    check("zero direction product is not directed", precision_outcome(loop, [3000, 3000, -3000, -3000]),
          (True, False, False, 8, 0, True))
    loop = primed_watch(1000, kref=21, count=7, gear=5, gear_run=3, saved=1, last=last, reference=1000 << REF_FRAC)
    check("k = KREF - 2 is not directed, deficit 3", precision_outcome(loop, [3000, -3000, 3000, -3000], k=19),
          (True, False, False, 10, 0, True))

    # distance at a quarter of the size: PREC 16, so P << 2 is 64, and Z 21333 gives Z >> 2 = 5333
    last = [4000, -4000, 4000, -4000]
    loop = primed_watch(16, gear=3, gear_run=2, saved=0, last=last)
    check("G at Z >> 2 confirms and restores", precision_outcome(loop, [9333, -4000, 4000, -4000]),
          (False, True, True, 0, 0, False))
    loop = primed_watch(16, gear=3, gear_run=2, saved=0, last=last)
    check("G one past Z >> 2 is directed and held", precision_outcome(loop, [9334, -4000, 4000, -4000]),
          (True, True, False, 3, 2, True))

    # a directed window with SAVED invalid goes through up to d = 2: RES 4096 against PREC 200, then RES 4097
    last = [-75, 50, -25, 50]
    loop = primed_watch(200, gear=2, gear_run=1, last=last)
    check("directed window with SAVED invalid applied at d = 2", precision_outcome(loop, [-1024, 1024, -1024, 1024]),
          (False, True, False, 2, 1, False))
    loop = primed_watch(200, gear=2, gear_run=1, last=last)
    check("directed window with SAVED invalid held at d = 3", precision_outcome(loop, [-1025, 1024, -1024, 1024]),
          (True, True, False, 2, 1, True))
    check("held window saves the gear", loop.supervisor.saved_gear, 2)

    # a confirmed window without a deficit restores at R >= PREC, whatever REF holds; R is 200 here
    for label, reference in (("REF above R", 300 << REF_FRAC), ("REF invalid", None)):
        loop = primed_watch(200, kref=21, count=7, gear=4, gear_run=3, saved=0, last=last, reference=reference)
        check(f"restore without a deficit at R = PREC, {label}", precision_outcome(loop, last),
              (False, True, True, 0, 0, False))
        check(f"restore without a deficit restarts PREC and KREF, {label}",
              (loop.supervisor.precision, loop.supervisor.kref, loop.supervisor.kref_count), (200 << REF_FRAC, 20, 0))
    loop = primed_watch(200, kref=21, count=7, gear=4, gear_run=3, saved=0, last=last, reference=100 << REF_FRAC)
    loop.supervisor.precision += 1
    check("no restore below PREC without a deficit, REF below R", precision_outcome(loop, last),
          (False, True, False, 4, 3, True))
    check("PREC and KREF step on without a restore",
          (loop.supervisor.precision, loop.supervisor.kref, loop.supervisor.kref_count),
          ((200 << REF_FRAC) + 1, 21, 8))

    # PREC 1000 with no previous vector: RES 2000 and 1020 are no deficit, RES 600 lies below PREC
    for label, vector, saved, precision in (
            ("PREC rises by a sixteenth while SAVED is invalid", [500, -500, 500, -500], None, 34816000),
            ("PREC rises to R while SAVED is invalid", [255, -255, 255, -255], None, 1020 << REF_FRAC),
            ("PREC kept while SAVED is valid and R above it", [500, -500, 500, -500], 1, 1000 << REF_FRAC),
            ("PREC falls by half its distance while SAVED is valid", [150, -150, 150, -150], 1, 800 << REF_FRAC)):
        loop = primed_watch(1000, gear=5, gear_run=3, saved=saved)
        outcome = precision_outcome(loop, vector)
        check(label, (outcome, loop.supervisor.precision),
              ((False, False, False, 5, 3, saved is not None), precision))

    # a STEP change drops SAVED before the window, so PREC rises in it; RES is 1600 against PREC 1000, no deficit
    skew_only = settings(offset_enable=0, gain_enable=0, intervention=0, gear_run=15)
    for label, step_change, precision in (("PREC kept by a window with SAVED valid", False, 1000 << REF_FRAC),
                                          ("PREC rises in a window whose STEP change drops SAVED", True, 34816000)):
        loop = primed_watch(1000, gear=5, saved=1)
        decision = loop.decide(0, 0, skew_only, measurement([800, 2400, 1600, 3200]), False, NO_LOAD,
                               step_change=step_change)
        check(label, (decision.solution["res"], decision.applied, loop.supervisor.saved_valid,
                      loop.supervisor.precision), (1600, True, not step_change, precision))

    # the window that lowers KREF from 21 to 20 keeps SAVED at 1, whether it is held or not. RES 1000 equals PREC.
    loop = primed_watch(1000, kref=21, count=15, gear=5, gear_run=3, saved=1)
    check("KREF fall without a deficit keeps SAVED", precision_outcome(loop, [250, -250, 250, -250]),
          (False, False, False, 5, 3, True))
    check("KREF falls by one", (loop.supervisor.kref, loop.supervisor.kref_count, loop.supervisor.saved_gear),
          (20, 0, 1))
    loop = primed_watch(1000, kref=21, count=15, gear=5, gear_run=3, saved=1)
    check("held KREF fall at k = 19 raises the gear and keeps SAVED",
          precision_outcome(loop, [250, -250, 250, -250], k=19), (True, False, False, 6, 0, True))
    check("held KREF fall keeps the saved gear", (loop.supervisor.kref, loop.supervisor.kref_count,
                                                  loop.supervisor.saved_gear, loop.supervisor.precision),
          (20, 0, 1, 1000 << REF_FRAC))

    # RES 1200 at k = 19 = KREF - 1 with G = 200 then confirms with d = 0 and R above PREC, restoring gear 1
    check("restore after the KREF fall", precision_outcome(loop, [300, -300, 300, -300], k=19),
          (False, True, True, 1, 0, False))
    check("restore after the KREF fall restarts PREC and KREF",
          (loop.supervisor.precision, loop.supervisor.kref, loop.supervisor.kref_count), (1200 << REF_FRAC, 19, 0))

    # a confirmed jump restores the gear and counts as growth, so REF moves on instead of restarting.
    # The entries of rho saturate to the last vector's at 16 bits, so G is 0 while RES jumps to 800000.
    loop = primed_watch(100000, gear=4, saved=1, last=[-40000, 40000, -40000, 40000], reference=100000 << REF_FRAC)
    state = loop.supervisor
    decision = loop.decide(0, 0, skew_only, measurement([0, 800000, 0, 800000]), False, NO_LOAD)
    check("growth window solved at the raised gear", (decision.solution["res"], decision.solution["sh"]), (800000, 7))
    check("restoring growth window applied", (decision.applied, loop.store.skew),
          (True, [-75000, 75000, -75000, 75000]))
    check("restoring growth window restores the gear", (state.gear, state.gear_run, state.saved_valid,
                                                        state.precision, state.kref), (1, 0, False,
                                                                                       800000 << REF_FRAC, 20))
    check("restoring growth window counts as growth", (state.growth_run, state.rise_run, state.good_run,
                                                       state.reference), (1, 1, 0, 275000 << REF_FRAC))


def test_loop_precision():
    # the offset loop holds a window whose norm is far above its level unless both other rates agree both ways
    offsets = settings(skew_enable=0, gain_enable=0, hold_limit=0)
    loop = Loop(4)
    small, large = [64 << 10, 0, 0, 0], [4096 << 10, 0, 0, 0]
    held = []
    for window, sums in enumerate((small, small, small, large)):
        decision = loop.decide(window, 0, offsets, measurement([100, 300, 200, 400], first_sums=sums), False,
                               NO_LOAD)
        held.append(bool(decision.holds & 0x80))
    check("offset norm far above its level held", held, [True, True, False, True])
    check("offset level follows the norm down at once", loop.supervisor.loop_precision[0] is not None, True)


def test_rollback():
    loop = Loop(4)
    active = settings(offset_enable=0, gain_enable=0, intervention=0, roll_run=2, snap_run=1, ref_shift=3)
    steady = measurement([100, 300, 200, 400])
    loop.decide(0, 0, active, steady, False, NO_LOAD)
    decision = loop.decide(1, 1, active, steady, False, NO_LOAD)
    check("snapshot of the store in effect", (decision.snapshot, loop.snapshot.skew), (True, [-603, 303, -3, 303]))
    check("snapshot event", "SNAPSHOT" in decision.events, True)
    growth = measurement([0, 4000, 0, 4000])
    first = loop.decide(2, 2, active, growth, False, NO_LOAD)
    check("first growth window applies", (first.action, loop.supervisor.growth_run), ("update", 1))
    decision = loop.decide(3, 3, active, growth, False, NO_LOAD)
    check("rollback restores the snapshot", (decision.action, loop.store.skew, decision.changed),
          ("rollback", [-603, 303, -3, 303], True))
    check("rollback clears gear, runs and REF", (loop.supervisor.gear, loop.supervisor.valid, loop.history,
                                                 loop.supervisor.good_run, loop.supervisor.growth_run),
          (0, False, [None] * 3, 0, 0))

    frozen = Loop(4)
    frozen.decide(0, 0, active, steady, False, NO_LOAD)
    frozen.decide(1, 1, active, steady, False, NO_LOAD)
    frozen.decide(2, 2, active, growth, False, NO_LOAD)
    held = frozen.store.copy()
    decision = frozen.decide(3, 3, settings(freeze=1, intervention=0, roll_run=2), growth, False, NO_LOAD)
    check("no rollback under freeze", (decision.action, frozen.store, frozen.supervisor.growth_run),
          ("frozen", held, 1))


def starved_decide(loop, window, active, rejected=False, load=False):
    # rate of the window is window mod 3; a bad frame rejects it
    decision = loop.decide(window, 0, active, measurement([100, 300, 200, 400], bad=rejected,
                                                          first_sums=[1 << 16, 0, 0, 0]), load, NO_LOAD)
    return decision.holds, decision.applied


def test_hold_limit():
    active = settings(hold_limit=2)
    check("HOLD_LIMIT decoded from AGREE", (Settings.from_words(reset_values(4, 12)).hold_limit,
                                            Settings.from_words(reset_values(4, 12)).agree_shift), (2, 1))

    # rate 1 rejected in every window, so it is left out from its second miss on
    loop = Loop(4)
    outcome = [starved_decide(loop, w, active, rejected=w % 3 == 1) for w in range(9)]
    check("starved rate left out after HOLD_LIMIT misses", outcome,
          [(0x1C0, False), (0, False), (0x1C0, False), (0x1C0, False), (0, False), (0, True), (0, True),
           (0, False), (0, True)])
    check("miss counts", loop.misses, [0, 3, 0])
    for w in range(9, 9 + 3 * 14):
        starved_decide(loop, w, active, rejected=w % 3 == 1)
    check("miss count saturates at 15", loop.misses[1], 15)

    # a carried-out load and a settings change clear the history but not the counts
    loop.decide(51, 0, active, measurement([100, 300, 200, 400]), True, NO_LOAD)
    check("load keeps the miss counts", (loop.misses, loop.history), ([0, 15, 0], [None] * 3))
    check("after a load only the rate that measures holds",
          [starved_decide(loop, w, active, rejected=w % 3 == 1) for w in (54, 55, 56)],
          [(0x1C0, False), (0, False), (0, True)])
    loop.decide(57, 0, active, measurement([100, 300, 200, 400]), False, NO_LOAD, restart=True)
    check("settings change keeps the miss counts", (loop.misses[1], loop.history[1]), (15, None))

    # the starved rate comes back: an accepted window clears its count and its entry is checked again
    starved_decide(loop, 58, active)
    check("accepted window clears the count", loop.misses[1], 0)
    kept = loop.history[1]
    starved_decide(loop, 59, active)
    check("returned rate's entry valid", loop.history[1], kept)

    # a starved rate is left out even with a valid entry from before
    valid = Loop(4)
    for w in range(3):
        starved_decide(valid, w, settings(hold_limit=1))
    valid.history[1] = (10, 10, 10)
    valid.misses[1] = 15
    holds, _ = starved_decide(valid, 3, settings(hold_limit=1))
    check("valid entry of a starved rate left out", holds & 0x40, 0)
    valid.misses[1] = 0
    holds, _ = starved_decide(valid, 6, settings(hold_limit=1))
    check("valid entry of a measuring rate checked", holds & 0x40, 0x40)

    # both other rates left out: the check has no entry and every loop agrees
    both = Loop(4)
    both.misses = [0, 2, 2]
    check("both other rates left out agree", starved_decide(both, 0, active), (0, True))
    zero = Loop(4)
    zero.misses = [0, 15, 15]
    check("HOLD_LIMIT 0 holds at any miss count", starved_decide(zero, 0, settings(hold_limit=0)),
          (0x1C0, False))
    top = Loop(4)
    top.misses = [0, 14, 15]
    check("HOLD_LIMIT 15 at 14 misses holds", starved_decide(top, 0, settings(hold_limit=15)), (0x1C0, False))
    top.misses = [0, 15, 15]
    check("HOLD_LIMIT 15 at 15 misses leaves out", starved_decide(top, 3, settings(hold_limit=15)), (0, True))

    # growth judges only the valid entries of the other rates
    grown = Loop(4)
    grown.misses = [0, 0, 2]
    skew_only = settings(offset_enable=0, gain_enable=0, agree_shift=4)
    for w in (0, 1, 3, 4):
        grown.decide(w, 0, skew_only, measurement([100, 300, 200, 400]), False, NO_LOAD)
    grown.decide(6, 0, skew_only, measurement([1000, 3000, 2000, 4000]), False, NO_LOAD)
    check("growth with a rate left out", grown.supervisor.growth_run, 1)


def test_saturation_run():
    edge = [2**21 - 10, 0, 0, 10 - 2**21]
    outward = measurement([0, 0, 0, -40000])
    skew_only = settings(offset_enable=0, gain_enable=0, intervention=0, roll_run=3)
    loop = Loop(4)
    loop.store = Coefficients(list(edge), [0] * 4, [0] * 4)
    actions = []
    for w in range(3):
        decision = loop.decide(w, 0, skew_only, outward, False, NO_LOAD)
        actions.append((decision.action, "SATURATE" in decision.events, "ROLLBACK" in decision.events,
                        decision.changed))
    check("ROLL_RUN saturated decisions roll back",
          actions, [("update", True, False, False), ("update", True, False, False), ("rollback", False, True, True)])
    check("saturation rollback restores the snapshot and restarts",
          (loop.store.skew, loop.supervisor.saturation_run, loop.supervisor.valid), ([0] * 4, 0, False))

    # an applied update clears the run; frozen, rejected, held and refused-load decisions leave it
    loop.store = Coefficients(list(edge), [0] * 4, [0] * 4)
    runs = []
    loop.decide(3, 0, skew_only, outward, False, NO_LOAD)
    runs.append(loop.supervisor.saturation_run)
    loop.decide(4, 0, settings(freeze=1, intervention=0), outward, False, NO_LOAD)
    loop.decide(5, 0, skew_only, measurement([0, 0, 0, -40000], bad=True), False, NO_LOAD)
    refused = [[1677722, -1677722, -1677722, -1677722], [0] * 4, [0] * 4]
    loop.decide(6, 0, skew_only, outward, True, refused)
    loop.decide(7, 0, settings(offset_enable=0, gain_enable=0, intervention=1, roll_run=3), outward, False,
                NO_LOAD)
    runs.append(loop.supervisor.saturation_run)
    loop.decide(8, 0, skew_only, measurement([0, 0, 0, 4000]), False, NO_LOAD)
    runs.append(loop.supervisor.saturation_run)
    loop.decide(9, 0, skew_only, outward, False, NO_LOAD)
    loop.decide(10, 0, skew_only, outward, False, NO_LOAD)
    runs.append(loop.supervisor.saturation_run)
    loop.decide(11, 0, skew_only, outward, True, NO_LOAD)
    runs.append(loop.supervisor.saturation_run)
    check("saturation run counts only held skew updates", runs, [1, 1, 0, 2, 0])
    loop.store = Coefficients(list(edge), [0] * 4, [0] * 4)
    lowered = loop.decide(12, 0, settings(offset_enable=0, gain_enable=0, intervention=0, roll_run=1), outward,
                          False, NO_LOAD)
    check("ROLL_RUN 1 rolls back at the first held update", (lowered.action, loop.store.skew),
          ("rollback", [0] * 4))


def small_residue(loop, window, active, residue):
    # S = 2^19 gives sh0 = 1 at M = 4, so C = [0, r, 0, 0] makes RES = r and keeps one direction
    decision = loop.decide(window, 0, active, measurement([0, residue, 0, 0], derivative=1 << 19), False,
                           NO_LOAD)
    state = loop.supervisor
    return decision.solution["res"], state.reference, state.good_run, state.rise_run, decision.action


def test_ref_fraction():
    active = settings(offset_enable=0, gain_enable=0, intervention=0, skew_shift_max=1)
    loop = Loop(4)
    first = small_residue(loop, 0, active, 1)
    check("REF holds RES << REF_FRAC", first[:2], (1, 1 << REF_FRAC))
    rows = [small_residue(loop, w, active, 3) for w in range(1, 12)]
    references = [row[1] for row in rows[:3]]
    check("REF follows a small residue", references, [49152, 61440, 70656])
    check("RES 3 over REF 1 rises three times and then climbs", [row[3] for row in rows],
          [1, 2, 3, 0, 0, 0, 0, 0, 0, 0, 0])
    check("good run once REF is within an eighth", ({row[4] for row in rows}, [row[2] for row in rows]),
          ({"update"}, [0, 0, 0, 0, 0, 0, 0, 1, 2, 3, 0]))
    check("REF rounded toward a steady residue", [small_residue(loop, w, active, 3)[1] for w in range(12, 40)][-1],
          3 << REF_FRAC)

    # REF_SHIFT 15: one residue unit moves REF by one
    deep = Loop(4)
    steep = settings(offset_enable=0, gain_enable=0, intervention=0, ref_shift=15)
    small_residue(deep, 0, steep, 6)
    rows = [small_residue(deep, w, steep, 2) for w in range(1, 5)]
    check("REF_SHIFT 15 moves REF by a unit per residue unit", [row[1] for row in rows],
          [(6 << 15) - 4, (6 << 15) - 8, (6 << 15) - 12, (6 << 15) - 16])
    check("RES below REF is good", [row[2] for row in rows], [1, 2, 3, 0])
    rows = [small_residue(deep, w, steep, 5) for w in range(5, 9)]
    check("RES 5 against REF near 6 is no climb", ([row[2] for row in rows], [row[3] for row in rows]),
          ([1, 2, 3, 0], [0, 0, 0, 0]))


def test_climb():
    active = settings(offset_enable=0, gain_enable=0, intervention=0, snap_run=15, gear_run=15)
    loop = Loop(4)
    state = loop.supervisor
    for w in range(4):
        loop.decide(w, 0, active, measurement([100, 300, 200, 400]), False, NO_LOAD)
    check("equal residue counts as good", (state.good_run, state.reference), (3, 200 << REF_FRAC))
    decision = loop.decide(4, 0, active, measurement([100, 301, 200, 401]), False, NO_LOAD)
    check("within an eighth of REF no climb", (decision.solution["res"], state.good_run), (202, 4))
    decision = loop.decide(5, 0, active, measurement([120, 360, 240, 480]), False, NO_LOAD)
    check("climb window clears the good run", (decision.solution["res"], state.good_run, state.rise_run,
                                                 decision.action), (240, 0, 0, "update"))
    check("climb window counts in the gear run", state.gear_run, 5)
    loop.decide(6, 0, active, measurement([-120, -360, -240, -480]), False, NO_LOAD)
    check("above REF without direction is good", state.good_run, 1)
    decision = loop.decide(7, 0, active, measurement([-100, -400, -200, -500]), False, NO_LOAD)
    check("climb window after a turn", (decision.solution["res"], state.good_run, state.rise_run), (300, 0, 0))


def test_snapshot_guard():
    active = settings(offset_enable=0, gain_enable=0, intervention=0, snap_run=2, gear_run=15)
    loop = Loop(4)
    state = loop.supervisor

    def window(number, scale, active=active):
        # alternate signs keep the direction product negative, so no window climbs
        sign = 1 if number % 2 else -1
        return loop.decide(number, 0, active, measurement([sign * scale * c for c in (100, 300, 200, 400)]), False,
                           NO_LOAD)

    for number in range(3):
        decision = window(number, 5)
    check("snapshot records its residue", (decision.snapshot, state.snapshot_residue, state.guard), (True, 1000, False))

    # after a rollback REF must come within twice the held residue
    loop.restart_supervisor(rollback=True)
    check("rollback turns the guard on", (state.guard, state.guard_count, state.snapshot_residue), (True, 0, 1000))
    snapshots = [window(number, 200).snapshot for number in range(3, 7)]
    check("REF far above the held residue takes no snapshot", (snapshots, state.good_run, state.guard_count),
          ([False] * 4, 0, 4))
    taken = []
    for number in range(7, 30):
        before = state.reference
        decision = window(number, 5)
        if decision.snapshot:
            taken.append((number, before <= 2000 << REF_FRAC, state.snapshot_residue))
    check("snapshot once REF is within twice the held residue", ([entry[:2] for entry in taken[:1]], state.guard),
          ([(21, True)], False))

    # REF before the snapshot window, rounded up, from step 7 over the falling windows 7 to 20
    reference = 40000 << REF_FRAC
    for _ in range(7, 21):
        reference += ((1000 << REF_FRAC) - reference) >> 2
    check("snapshot records REF rounded up", taken[0][2], (reference + (1 << REF_FRAC) - 1) >> REF_FRAC)

    # a residue that settles at four times the held one waits for 8 << REF_SHIFT applied windows
    loop.restart_supervisor(rollback=True)
    held = [window(number, 20).snapshot for number in range(30, 62)]
    check("guard runs out after 32 applied windows", (any(held), state.guard, state.guard_count), (False, False, 0))
    check("first good run after the guard", (window(62, 20).snapshot, window(63, 20).snapshot), (False, True))

    # climb windows leave the count alone
    loop.restart_supervisor(rollback=True)
    for number in (100, 101):
        loop.decide(number, 0, active, measurement([0, 4000, 0, 4000]), False, NO_LOAD)
    for number in range(102, 110):
        residue = ((13 * state.reference >> REF_FRAC) // 10 + 4) & ~3
        loop.decide(number, 0, active, measurement([0, residue, 0, residue]), False, NO_LOAD)
    check("climb windows do not count", (state.guard, state.guard_count, state.rise_run), (True, 2, 0))

    # frozen and rejected windows leave the count alone
    loop.restart_supervisor(rollback=True)
    window(64, 20)
    count = state.guard_count
    window(65, 20, settings(offset_enable=0, gain_enable=0, intervention=0, freeze=1))
    loop.decide(66, 0, active, measurement([100, 300, 200, 400], bad=True), False, NO_LOAD)
    check("frozen and rejected windows do not count", state.guard_count, count)

    # a carried-out load ends the guard and clears the held residue
    projected = ([0] * 4, [0] * 4, [0] * 4)
    loop.decide(67, 0, active, measurement([100, 300, 200, 400]), True, projected)
    check("load clears the guard and the held residue", (state.guard, state.guard_count, state.snapshot_residue),
          (False, 0, 0))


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
    check("unaligned and unmapped", apb_writes(16, [(0x006, 0, 0xF), (0x028, 0, 0xF), (0x3C0, 0, 0xF)]),
          [True, True, True])
    check("reserved bits ignored", apb_writes(16, [(0x004, 0xFFFFFFE0, 0xF)]), [False])
    check("AGREE every shift", apb_writes(16, [(0x024, 0, 0xF), (0x024, 15, 0xF), (0x024, 0xFFFFFFF0, 0xF)]),
          [False, False, False])
    check("HOLD_LIMIT 0 to 15", apb_writes(16, [(0x024, 0x01, 0xF), (0x024, 0xF1, 0xF), (0x024, 0xFF, 0x1)]),
          [False, False, False])
    check("AGREE reset and mask", (reset_values(16, 12)["AGREE"], FIELD_MASKS["AGREE"]), (0x21, 0xFF))
    check("LOG2_PERIOD from 2", apb_writes(16, [(0x010, 1, 0xF), (0x010, 2, 0xF), (0x010, 0, 0xF)]),
          [True, False, True])
    check("LOG2_PERIOD up to LOG2_L - LM", apb_writes(2, [(0x010, 12, 0xF), (0x010, 13, 0xF)]), [False, True])


def test_apb_timing():
    # clocks 2 to 4 and 8 on are out of reset; a response is sampled in an active clock followed by another
    active = np.array([0, 0, 1, 1, 1, 0, 0, 0, 1, 1, 1, 1, 1, 1], dtype=bool)
    epoch_of = np.where(np.arange(14) >= 8, 1, 0)

    def timing(clocks):
        operations = [Operation(order=i, clock=c, write=False, address=0) for i, c in enumerate(clocks)]
        return [(op.setup, op.end, op.sample, op.epoch) for op in schedule_operations(operations, active, epoch_of)]

    check("setup in reset completes in the second clock out of reset", timing([0]), [(0, 3, 2, 0)])
    check("access in flight when reset asserts", timing([4]), [(4, 9, 8, 1)])
    check("setup in the first clock out of reset", timing([8]), [(8, 9, 8, 1)])
    check("back to back after reset", timing([5, 5]), [(5, 9, 8, 1), (10, 11, 10, 1)])
    check("no completion past the run", timing([13]), [])

    # a write held through reset is judged on the registers after reset
    active = np.array([0, 0, 1, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1, 1, 1, 1], dtype=bool)
    epoch_of = np.where(np.arange(16) >= 10, 1, 0)
    operations = [Operation(order=0, clock=0, write=True, address=0x010, data=6, strobe=0xF),
                  Operation(order=1, clock=1, write=True, address=0x00C, data=10, strobe=0xF),
                  Operation(order=2, clock=6, write=True, address=0x00C, data=10, strobe=0xF)]
    scheduled = schedule_operations(operations, active, epoch_of)
    files = apply_writes(scheduled, [(2, 6), (10, 15)], 16, 12)
    check("writes around reset", [(op.end, op.epoch, op.slverr) for op in scheduled],
          [(3, 0, False), (5, 0, False), (11, 1, True)])
    check("write before reset stays in its epoch", (files[0].value("WINDOW", 6), files[1].value("WINDOW", 14)),
          (10, 13))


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
    # Sections 6.3 to 6.6 one sample at a time, with the third-order terms where the filter set has them
    total = len(x)
    third = filters.third is not None

    def padded(values, index):
        return values[index] if 0 <= index < total else 0

    def fir(taps, values, index):
        half = (len(taps) - 1) // 2
        return sum(int(taps[k]) * padded(values, index + half - k) for k in range(len(taps)))

    def formats(index):
        table, sub_adc = tables[frame_table[index // m]], tag[index]
        tau = table.skew[sub_adc]
        tau1, tau2 = round_shift(tau, 6), round_shift(tau * tau, 27)
        return table, sub_adc, tau1, tau2, round_shift(tau1 * tau2 * 43691, 30)

    y, p, yc, r, over, yd = [], [], [], [], [], []
    for index in range(total):
        table, sub_adc, _, _, _ = formats(index)
        difference = (x[index] << 6) - table.offset[sub_adc]
        y.append(round_shift(difference * (65536 + table.gain[sub_adc]), 18))
    for index in range(total):
        tau1 = formats(index)[2]
        p.append(round_shift(fir(filters.cross_in, y, index) * tau1, filters.cross_in_frac + 18) if third else 0)
    for index in range(total):
        _, _, tau1, tau2, _ = formats(index)
        value = y[index] - round_shift(fir(filters.coarse, y, index) * tau1, filters.coarse_frac + 18)
        if third:
            value -= round_shift(fir(filters.coarse2, y, index) * tau2, filters.coarse2_frac + 22)
            value += round_shift(fir(filters.cross_out, p, index) * tau1, filters.cross_out_frac + 18)
        yc.append(value)
    for index in range(total):
        _, _, tau1, tau2, tau3 = formats(index)
        first = fir(filters.first, yc, index)
        corrected = (y[index] - round_shift(first * tau1, filters.first_frac + 18)
                     - round_shift(fir(filters.second, yc, index) * tau2, filters.second_frac + 22))
        if third:
            corrected -= round_shift(fir(filters.third, yc, index) * tau3, filters.third_frac + 27)
        rounded = round_shift(corrected, 4)
        limited = max(min(rounded, (1 << (n - 1)) - 1), -(1 << (n - 1)))
        r.append(limited)
        over.append(limited != rounded)
        yd.append(first >> (filters.first_frac + 4))
    return y, yc, r, over, yd


def synthetic_third_order(filters):
    # cross-term reach equal to that of the coarse filter, the longest the package may use
    filters.coarse2, filters.coarse2_frac = np.array([-3, 40, -74, 40, -3], dtype=np.int64), 5
    filters.cross_in, filters.cross_in_frac = np.array([5, -27, 0, 27, -5], dtype=np.int64), 5
    filters.cross_out, filters.cross_out_frac = np.array([-1, 8, 0, -8, 1], dtype=np.int64), 3
    filters.third, filters.third_frac = np.array([-5, 40, -65, 0, 65, -40, 5], dtype=np.int64), 4
    return filters


def test_main_path():
    cases = [(16, 12, synthetic_filters()), (4, 14, synthetic_third_order(synthetic_filters()))]
    if DEFAULT_PACKAGE.exists():
        cases += [(m, n, load_filters(m, n)) for m, n in ((16, 12), (2, 12), (16, 14), (4, 12), (2, 14))]
        cases.append((16, 14, load_filters(16, 14, third_order=False)))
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
        label = f"main path M={m} N={n}" + (" third order" if filters.third_order else "")
        check(f"{label} y", path.y.tolist(), y)
        check(f"{label} yc", path.yc.tolist(), yc)
        check(f"{label} r", path.r[:frames * m].tolist(), r)
        check(f"{label} overrange", path.over.tolist(), over)
        check(f"{label} yd", path.yd.tolist(), yd)
        check(f"{label} overrange seen", any(over), True)
        check(f"{label} tau3 in bank", path.tables[1]["tau3"].tolist(),
              [round_shift(round_shift(s, 6) * round_shift(s * s, 27) * 43691, 30) if filters.third_order else 0
               for s in tables[1].skew])


# ============================================================================
# Whole-model scenario at M = 4
# ============================================================================

def three_rate_skips(frames, log2_period=2, length=1024, phase=0):
    # windows of L + 256 frames from frame 64, the period halving twice and starting over, the skip phase moved by
    # the dither register of the window
    frame = np.arange(frames)
    window = np.maximum(frame - 64, 0) // (length + 256)
    dither, state = [], 0xACE1
    for _ in range(int(window.max()) + 1):
        dither.append(state)
        state = (state >> 1) ^ (0xB400 if state & 1 else 0)
    period = 1 << (log2_period - window % 3)
    return (frame >= 64) & (frame % period == (phase + np.asarray(dither)[window]) % period)


def scenario_text(m=4, n=12, clocks=1700, lock=7, faults=None, ready_low=(), writes=()):
    # sub-ADC s converts frame f at lane s in clock t_f + d_s; skips at PERIOD 4, 2 and 1 in turn from frame 64
    faults = faults or {}
    unresolved = unresolved_bits(m, n)
    frames = clocks - lock + 2
    skip = three_rate_skips(frames + 2)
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
               (swap_clock + 3, "r 204"), (swap_clock + 5, "r 040"), (swap_clock + 8, "r 048"),
               (swap_clock + 9, "r 050"), (swap_clock + 11, "r 054"), (swap_clock + 13, "r 04c"),
               (swap_clock + 15, "r 05c"), (swap_clock + 17, "r 240"), (swap_clock + 19, "r 300"),
               (swap_clock + 21, "w 040 fff f"), (swap_clock + 23, "r 040"), (swap_clock + 25, "r 340"),
               (swap_clock + 27, "r 280")]
    missing_clock, flag_clock = lock + 200, lock + 301
    faults = {(missing_clock, 2): "missing", (flag_clock, 3): "flag"}
    ready_low = (lock + 1500 + latency - 1,)
    text, skip, rotation = scenario_text(m=m, lock=lock, faults=faults, ready_low=ready_low, writes=writes)
    model = Model(parse_scenario_text(text), filters=synthetic_filters())
    model.set_latency(latency)
    epoch = model.epochs[0]
    check("lock clock", epoch.lock, lock)
    check("dither states", [f"{state:04x}" for state in dither_states(7)],
          ["ace1", "e270", "7138", "389c", "1c4e", "0e27", "b313"])
    check("skip requests", model.skip_requests()[:3], [lock + 61, lock + 65, lock + 69])
    clocks = len(model.scenario.reset)
    check("skip requests at three rates", model.skip_requests(),
          [lock + int(f) - 4 for f in np.flatnonzero(skip) if lock + f - 4 < clocks])
    check("skip requests reach the last window", model.skip_requests()[-1] >= lock + 64 + 1280, True)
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
    check("SNAP_OFS as a bank takes it", results[0x340][0].value, 0x140)
    check("ACT_OFS", results[0x280][0].value, 0x140)


def test_third_order_readback():
    # ACT_SKEW3 holds tau3 of the active bank where the term is built, and is not listed elsewhere
    m, lock = 4, 7
    swap_clock = lock + 1328
    writes = [(0, "w 004 8 f"), (0, "w 010 2 f"), (0, "w 00c a f"), (0, "w 100 28f5c f"), (0, "w 104 fffd70a4 f"),
              (40, "w 008 1 f"), (swap_clock - 4, "r 3c0"), (swap_clock + 1, "r 3c0"), (swap_clock + 3, "r 3c4"),
              (swap_clock + 5, "r 3cc"), (swap_clock + 7, "r 3d0"), (swap_clock + 9, "w 3c0 1 f"),
              (swap_clock + 11, "r 244")]
    for n, third_order in ((14, True), (12, False), (14, False)):
        text, _, _ = scenario_text(m=m, n=n, lock=lock, writes=writes)
        model = Model(parse_scenario_text(text), third_order=third_order)
        readback = Readback(model)
        seen = [(op.address, readback.expected(op)) for op in model.operations if op.address >= 0x200]
        label = f"ACT_SKEW3 N={n} THIRD_ORDER={int(third_order)}"
        if third_order:
            check(f"{label} values", [(hex(a), e.value, e.slverr) for a, e in seen],
                  [("0x3c0", 0, False), ("0x3c0", 22, False), ("0x3c4", 0xFFFFFFEA, False), ("0x3cc", 0, False),
                   ("0x3d0", 0, True), ("0x3c0", 0, True), ("0x244", 210, False)])
        else:
            check(f"{label} refused", [(hex(a), e.slverr) for a, e in seen],
                  [("0x3c0", True), ("0x3c0", True), ("0x3c4", True), ("0x3cc", True), ("0x3d0", True),
                   ("0x3c0", True), ("0x244", False)])
    check("THIRD_ORDER default", [load_filters(m, n).third_order for m, n in ((16, 12), (16, 10), (2, 14), (16, 14))],
          [False, False, True, True])


def test_settings_change():
    # STEP written while window 0 measures, PHASE while window 1 measures, nothing while window 2 measures
    lock = 7
    writes = [(0, "w 004 8 f"), (0, "w 010 2 f"), (0, "w 00c a f"), (lock + 200, "w 014 02090202 f"),
              (lock + 64 + 1280 + 200, "w 010 00010002 f")]
    text, _, _ = scenario_text(m=4, lock=lock, clocks=4400, writes=writes)
    model = Model(parse_scenario_text(text), filters=synthetic_filters())
    flags = [(d.restart, d.step_change) for d in model.epochs[0].decisions]
    check("settings comparison", flags, [(False, False), (True, True), (True, False)])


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

    # third-order set: symmetry, and the sign of each response as the package's orientation gives it, taken at
    # the band edge because their bounds leave them free to differ from a derivative at low frequencies
    edge = 0.88 * np.pi
    for m in (2, 4, 8, 16):
        filters = load_filters(m, 14)
        sets = (("hc2", filters.coarse2, 2, 1), ("gin", filters.cross_in, 1, -1), ("gout", filters.cross_out, 1, -1),
                ("h3", filters.third, 3, -1))
        for name, taps, order, mirror in sets:
            check(f"{name} {'symmetric' if mirror > 0 else 'antisymmetric'} M={m}", taps.tolist(),
                  (mirror * taps[::-1]).tolist())
            half = (len(taps) - 1) // 2
            response = np.sum(taps * np.exp(1j * edge * (half - np.arange(len(taps)))))
            ideal = (1j * edge) ** order
            same_sign = np.sign(response.real) == np.sign(ideal.real) if order == 2 else \
                np.sign(response.imag) == np.sign(ideal.imag)
            check(f"{name} response sign M={m}", bool(same_sign), True)
        check(f"third-order reach M={m}", filters.coarse_reach <= filters.coarse_half
              and filters.third_half <= filters.first_half, True)
    try:
        load_filters(16, 12, third_order=True)
        check("THIRD_ORDER refused without h3", False, True)
    except ValueError:
        check("THIRD_ORDER refused without h3", True, True)


def main():
    tests = [test_notation, test_capture_fill, test_capture_clip, test_formats, test_products, test_solver,
             test_offset_gain_loops, test_projection, test_measure, test_supervisor, test_gear_steps, test_agreement,
             test_growth_consistency, test_precision_watch, test_precision_rules, test_loop_precision, test_rollback,
             test_saturation_run, test_hold_limit, test_ref_fraction,
             test_climb, test_snapshot_guard, test_register_legality,
             test_apb_timing, test_visibility,
             test_main_path, test_scenario, test_third_order_readback, test_settings_change, test_package]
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
