#!/usr/bin/env python3
# ============================================================================
# test_float_model.py : self-test of the floating-point yardstick
# ============================================================================

import argparse
import re
import sys
import traceback
from fractions import Fraction
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import float_model as fm
import loop_study as study
from stimulus import AmCarriers, SubAdcArray, Tone, coherent_frequency, load_case

CONFIGURATIONS = ((16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14))
# every 14-bit pair of the package, built or not, with the third-order term on as THIRD_ORDER has it
PACKAGE_CONFIGURATIONS = ((16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14), (8, 14), (4, 14), (2, 14))
THIRD_ORDER_PAIRS = ((2, 14), (4, 14), (8, 14), (16, 14))
RECORD = 1 << 15
TARGET_SNDR = 64.5
SINE_SETTLE = 40
NOISE_SETTLE = 400
PACKAGE_SEEDS = range(1, 11)
results = []


def check(name, passed, detail):
    results.append((name, passed))
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}")


def record(m, n, freq, array, frames=None):
    """Uncorrected codes of a run without intervention, with the tags of every sample."""
    frames = frames or RECORD // m
    frame_index = np.arange(64, 64 + frames)
    code, _, tags = array.convert(Tone(freq, amplitude=0.891, phase=0.3), frame_index,
                                  np.zeros(frames, np.int64), np.zeros(frames, bool), np.random.default_rng(9))
    return code.ravel().astype(float), tags.ravel()


def combine(*sndr_db):
    return -10 * np.log10(sum(10 ** (-value / 10) for value in sndr_db))


# ============================================================================
# Tables, filters and multipliers
# ============================================================================

def test_pseudo_inverse():
    for m in (2, 4, 8, 16):
        scaled = 12 * m * fm.u_pseudo_inverse(m)
        table = fm.u_integer(m)
        ok = np.allclose(scaled, table, atol=1e-9) and not table.sum(axis=1).any()
        check(f"u_table M={m}", ok, f"u(0)={table[0, 0]} u(M/2)={table[0, m // 2]} row sums zero")


def test_ideal_filters():
    filters = fm.ideal_filters(third_order=True)
    grid = np.linspace(0, 0.88 * np.pi, 4000)
    first = fm.magnitude_error(filters["h1"], 1, grid).max()
    second = fm.magnitude_error(filters["h2"], 2, grid).max()
    third = fm.magnitude_error(filters["h3"], 3, grid).max()
    check("ideal_filters", max(first, second, third) < 1e-6,
          f"error to 0.88 pi: h1 {first:.1e}, h2 {second:.1e}, h3 {third:.1e}")


def test_third_order_residual():
    # With ideal filters the second-order coarse stage cancels the coarse residual, also with a different tau on
    # every neighbour, so the error of a noise-free tone at 0.44 fs falls by orders of magnitude.
    m, size, pad = 4, 4096, 256
    tau = np.array([0.021, -0.017, 0.006, -0.010])
    index = np.arange(-pad, size + pad)
    tags = index % m
    omega = 2 * np.pi * 0.44
    x = np.cos(omega * (index + tau[tags]))
    errors = {}
    for third_order in (False, True):
        output, _ = fm.correct(x, tags, tau, filters=fm.ideal_filters(third_order=third_order))
        errors[third_order] = np.sqrt(np.mean((output - np.cos(omega * index))[pad:pad + size] ** 2))
    check("third_order_ideal", errors[True] < errors[False] / 20,
          f"rms error of a unit tone at 0.44 fs {errors[False]:.2e} without the term, {errors[True]:.2e} with it")


def test_mitchell():
    rng = np.random.default_rng(4)
    a = rng.integers(-4096, 4096, 20000)
    b = rng.integers(-4096, 4096, 20000)
    product = fm.mitchell(a, b)
    nonzero = (a != 0) & (b != 0)
    ratio = product[nonzero] / (a[nonzero] * b[nonzero])
    powers = fm.mitchell(np.array([1, -8, 256, 0]), np.array([64, 32, -2, 77]))
    ok = (ratio.min() >= 1 - 0.1112 and ratio.max() <= 1.0 and not product[~nonzero].any()
          and powers.tolist() == [64, -256, -512, 0])
    check("mitchell", ok, f"product ratio {ratio.min():.4f} to {ratio.max():.4f}, exact on powers of two")


# ============================================================================
# Spectrum metrics
# ============================================================================

def test_quantization_sndr():
    for n in (10, 12, 14):
        array = SubAdcArray(8, n, skew_sigma=0, offset_sigma=0, gain_sigma=0, enob=np.inf)
        freq = coherent_frequency(0.4, RECORD)
        frames = np.arange(RECORD // 8)
        tone = Tone(freq, amplitude=1 - 2.0 ** (1 - n), phase=0.3)
        code, _, _ = array.convert(tone, frames, np.zeros(len(frames), np.int64), np.zeros(len(frames), bool),
                                   np.random.default_rng(1))
        sndr = fm.spectrum_metrics(code.ravel(), 8, float(freq) * RECORD)["sndr_db"]
        ideal = 6.02 * n + 1.76
        check(f"quantization N={n}", abs(sndr - ideal) < 0.3, f"SNDR {sndr:.2f} dB, ideal {ideal:.2f} dB")


def test_noise_sndr():
    array = SubAdcArray(8, 12, skew_sigma=0, offset_sigma=0, gain_sigma=0, enob=11)
    freq = coherent_frequency(0.3, RECORD)
    frames = np.arange(RECORD // 8)
    tone = Tone(freq, amplitude=1 - 2.0**-11)
    code, _, _ = array.convert(tone, frames, np.zeros(len(frames), np.int64), np.zeros(len(frames), bool),
                               np.random.default_rng(2))
    sndr = fm.spectrum_metrics(code.ravel(), 8, float(freq) * RECORD)["sndr_db"]
    check("enob_11_noise", abs(sndr - 67.98) < 0.4, f"SNDR {sndr:.2f} dB for a full-scale sine, ENOB 11 is 67.98 dB")


def test_window():
    array = SubAdcArray(8, 12, skew_sigma=0, offset_sigma=0, gain_sigma=0, enob=np.inf)
    coherent = coherent_frequency(0.2, RECORD)
    off_bin = 0.2 + 0.37 / RECORD
    figures = []
    for freq, bin_index in ((coherent, float(coherent) * RECORD), (off_bin, off_bin * RECORD)):
        x, _ = record(8, 12, freq, array)
        figures.append(fm.spectrum_metrics(x, 8, bin_index)["sndr_db"])
    check("blackman_harris", abs(figures[0] - figures[1]) < 0.5,
          f"coherent {figures[0]:.2f} dB, windowed off-bin {figures[1]:.2f} dB")


# ============================================================================
# Skew impairment, spur bins and genie correction
# ============================================================================

def test_skew_degradation():
    for m in (8, 16):
        freq = coherent_frequency(0.44, RECORD)
        skewed = SubAdcArray(m, 12, seed=1, offset_sigma=0, gain_sigma=0)
        clean = SubAdcArray(m, 12, seed=1, skew_sigma=0, offset_sigma=0, gain_sigma=0)
        bin_index = float(freq) * RECORD
        x, _ = record(m, 12, freq, skewed)
        measured = fm.spectrum_metrics(x, m, bin_index)
        reference = fm.spectrum_metrics(record(m, 12, freq, clean)[0], m, bin_index)["sndr_db"]
        predicted = combine(fm.skew_limited_sndr(skewed.skew, freq), reference)
        loss = reference - measured["sndr_db"]
        check(f"skew_degradation M={m}", abs(measured["sndr_db"] - predicted) < 0.5 and loss > 30,
              f"SNDR {measured['sndr_db']:.2f} dB, predicted {predicted:.2f} dB, loss {loss:.1f} dB at 0.88 Nyquist")

        power = np.abs(np.fft.rfft(x)) ** 2
        power[[0, int(bin_index)]] = 0
        largest = sorted(np.argsort(power)[-(m - 1):].tolist())
        expected = fm.skew_spur_bins(int(bin_index), RECORD, m)
        check(f"skew_spur_bins M={m}", largest == expected,
              f"largest {m - 1} bins at +-f_in + k fs/M, worst {measured['worst_skew_spur_dbc']:.1f} dBc")


def test_genie(filters="ideal", configurations=((8, 12), (16, 12)), package=None, seed=2):
    figures = {}
    for m, n in configurations:
        freq = coherent_frequency(0.44, RECORD)
        bin_index = float(freq) * RECORD
        array = SubAdcArray(m, n, seed=seed)
        clean = SubAdcArray(m, n, seed=seed, skew_sigma=0, offset_sigma=0, gain_sigma=0)
        chosen = fm.filters_for(m, n, filters, package)
        pad = 16
        x, tags = record(m, n, freq, array, RECORD // m + 2 * pad)
        corrected, _ = fm.correct(x, tags, *fm.genie_coefficients(array), filters=chosen)
        trim = slice(pad * m, pad * m + RECORD)
        output = fm.output_round(corrected, n)
        before = fm.spectrum_metrics(x[trim], m, bin_index)
        after = fm.spectrum_metrics(output[trim], m, bin_index)
        reference = fm.spectrum_metrics(record(m, n, freq, clean)[0][:RECORD], m, bin_index)["sndr_db"]
        figures[(m, n)] = after["sndr_db"]
        floor = TARGET_SNDR if n >= 12 else reference - 1.5
        ok = after["sndr_db"] >= floor and after["sndr_db"] >= reference - 1.5
        if filters == "ideal":
            ok = ok and after["worst_skew_spur_dbc"] < -80
        label = f"genie_{filters} M={m} N={n}" + ("" if seed == 2 and filters == "ideal" else f" seed={seed}")
        check(label, ok,
              f"SNDR {before['sndr_db']:.2f} -> {after['sndr_db']:.2f} dB (mismatch-free {reference:.2f} dB), "
              f"worst skew spur {before['worst_skew_spur_dbc']:.1f} -> {after['worst_skew_spur_dbc']:.1f} dBc")
    return figures


def test_package(package):
    path = Path(package) if package else fm.PACKAGE
    if not path.exists():
        check("package_filters", False, f"{path} not found")
        return
    try:
        for m, n in PACKAGE_CONFIGURATIONS:
            filters = fm.filters_for(m, n, "package", str(path))
            grid = np.linspace(0, 0.88 * np.pi, 2000)
            error = fm.magnitude_error(filters["h1"], 1, grid).max()
            check(f"package_h1 M={m} N={n}", len(filters["h1"]) % 2 == 1,
                  f"{len(filters['h1'])} taps, {filters['h1_frac']} fraction bits, error to 0.88 pi {error:.4f}")
        losses = []
        for seed in PACKAGE_SEEDS:
            ideal = test_genie("ideal", PACKAGE_CONFIGURATIONS, seed=seed)
            package_figures = test_genie("package", PACKAGE_CONFIGURATIONS, str(path), seed=seed)
            losses += [ideal[key] - package_figures[key] for key in ideal]
        check("package_against_ideal", max(losses) < 1.0,
              f"largest SNDR loss against ideal filters {max(losses):.2f} dB over seeds {PACKAGE_SEEDS[0]} to "
              f"{PACKAGE_SEEDS[-1]}")
    except (ValueError, KeyError) as error:
        check("package_filters", False, f"package not readable: {error}")


def quantized_tone(m, n, array, freq, frames):
    frame_index = np.arange(frames)
    code, _, tags = array.convert(Tone(freq, amplitude=0.97, phase=0.7), frame_index, np.zeros(frames, np.int64),
                                  np.zeros(frames, bool), np.random.default_rng(3))
    return code.ravel().astype(float), tags.ravel()


def test_third_order_parts(package):
    # The parts of the third_order case, noise-free at 0.44 fs: with the term the output stays within the budget's
    # SNDR loss against the mismatch-free part, and without it the same part misses that line
    case = load_case("third_order")
    pad = 64
    for m, n in THIRD_ORDER_PAIRS:
        frames = max(case.MEASURED_LEAST, case.SAMPLES_LEAST // m)
        freq = coherent_frequency(case.TONE_TARGET, frames * m)
        bin_index = float(freq) * frames * m
        skew = np.asarray(case.SKEWS[m])
        array = SubAdcArray(m, n, skew=skew, offset=np.zeros(m), gain=np.ones(m), enob=np.inf)
        clean = SubAdcArray(m, n, skew=np.zeros(m), offset=np.zeros(m), gain=np.ones(m), enob=np.inf)
        x, tags = quantized_tone(m, n, array, freq, frames + 2 * pad)
        reference = fm.spectrum_metrics(quantized_tone(m, n, clean, freq, frames)[0], m, bin_index)["sndr_db"]
        figures = {}
        for third_order in (True, False):
            filters = fm.filters_for(m, n, "package", package, third_order)
            output, _ = fm.correct(x, tags, skew - skew.mean(), filters=filters)
            trimmed = fm.output_round(output, n)[pad * m:(pad + frames) * m]
            figures[third_order] = fm.spectrum_metrics(trimmed, m, bin_index)["sndr_db"]
        line = reference - case.BUDGET_LOSS_DB
        check(f"third_order_part M={m} N={n}", figures[True] >= line > figures[False],
              f"SNDR {figures[True]:.2f} dB with the term, {figures[False]:.2f} dB without, budget line "
              f"{line:.2f} dB ({reference:.2f} dB mismatch-free)")


# ============================================================================
# Skip schedule and loop arithmetic
# ============================================================================

def test_schedule():
    m, log2_l = 8, 10
    length = 1 << log2_l
    ok, detail = True, []
    for dither in (False, True):
        settings = fm.LoopSettings(log2_l=log2_l, phase=5, phase_dither=dither)
        schedule = fm.SkipSchedule(m, settings)
        for window in range(6):
            start = schedule.window_start(window)
            frames = np.arange(start, start + length)
            skips = frames[schedule.skip(frames)]
            period = length // m >> (window % fm.RATES)
            before = schedule.skips_before(start)
            skipped = (before + np.arange(len(skips))) % m
            phase = int(schedule.window_phase(window))
            ok &= (len(skips) == length // period and np.all(np.diff(skips) == period)
                   and np.all(skips % period == phase % period) and np.all(np.bincount(skipped, minlength=m)
                                                                           == len(skips) // m))
        if dither:
            states = (schedule.window_phase(np.arange(4)) - settings.phase).tolist()
            ok &= states == [0xACE1, 0xE270, 0x7138, 0x389C]
        early = fm.SkipSchedule(m, settings).skip(np.arange(fm.FIRST_WINDOW_FRAME))
        off = fm.SkipSchedule(m, fm.LoopSettings(log2_l=log2_l, intervention=False)).skip(np.arange(4096))
        ok &= not early.any() and not off.any()
        detail.append(f"dither {'on' if dither else 'off'}")
    check("skip_schedule M=8", ok, "L/P skips per window at P, P/2, P/4 in turn, at PHASE modulo P, every sub-ADC "
          "skipped equally, none before frame 64 or with intervention off, dither states from 0xACE1, "
          + " and ".join(detail))


def test_schedule_fault():
    taper = {"skip_cut": 8}
    aligned = {"skip_cut": 32, "rate_count": 1, "alternate_periods": True}
    cases = ((16, 10, 6, {}, None),
             (16, 10, 5, {}, None),
             (16, 10, 2, {}, None),
             (16, 10, 7, {}, "LOG2_PERIOD 7 is outside 2 to LOG2_L - clog2(M) = 6"),
             (8, 9, 2, {}, "LOG2_L 9 is outside 10 to 16"),
             (4, 10, 8, taper, None),
             (16, 10, 6, taper, "PERIOD/4 is 2^4 at LOG2_PERIOD 6, below the taper's shortest skip period 2^6"),
             (16, 10, 5, dict(taper, intervention=False), None),
             (16, 10, 6, aligned, None),
             (16, 10, 5, aligned, "PERIOD is 2^5 at LOG2_PERIOD 5, below the taper's shortest skip period 2^6"))
    failed = []
    for m, log2_l, log2_period, fields, expected in cases:
        settings = fm.LoopSettings(log2_l=log2_l, log2_period=log2_period, **fields)
        fault = fm.schedule_fault(m, settings)
        try:
            fm.SkipSchedule(m, settings)
            raised = None
        except ValueError as error:
            raised = str(error)
        if fault != expected or raised != expected:
            failed.append(f"M={m} LOG2_L {log2_l} LOG2_PERIOD {log2_period} {fields}: {fault!r}, raised {raised!r}")
    check("schedule_fault", not failed, "; ".join(failed) or f"{len(cases)} settings, field ranges and the taper's "
          "shortest period at three rates and alternating, the schedule refuses exactly the faulty ones")


def test_loop_arithmetic():
    loop = fm.run_loop(8, 12, Tone(0.2933, amplitude=0.891, phase=0.2), 30, seed=4, log2_l=10, measure_every=30)
    records = loop.records
    sums = {name: int(values.sum()) for name, values in loop.store.items()}
    first_two = all(set(entry["held"]) == set(fm.LOOPS) for entry in records[:2])
    third = set(records[2]["applied"]) == set(fm.LOOPS)
    ok = not any(sums.values()) and first_two and third
    check("loop_arithmetic M=8", ok, f"store sums {sums} after 30 windows, every loop held until both other rates "
          f"are measured: {first_two}, all applied in window 2: {third}")


def test_shared_gear():
    rng = np.random.default_rng(6)
    m = 8
    measurement = {"correlations": rng.integers(-2**30, 2**30, m), "slope": 1 << 28,
                   "first_sums": rng.integers(-2**24, 2**24, m), "second_sums": rng.integers(2**36, 2**38, m)}

    def steps(gear, **changes):
        loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(log2_l=13, **changes))
        loop.gear = gear
        solution = loop.solve(measurement)
        return solution["offset"].tolist(), solution["gain"].tolist()

    geared = steps(2)
    shifted = steps(0, offset_shift=4, gain_shift=4)
    ignored = steps(2, shared_gear=False)
    ok = geared == shifted and ignored == steps(0) and geared != ignored
    check("shared_gear M=8", ok, "gear 2 steps the offset and gain loops as shifts larger by 2 at gear 0, and "
          "without shared_gear the gear leaves them alone")


def test_clip_count():
    codes = np.array([2047, 2046, 2046, 2044, -2048, -2047, -2047, 0x7C0, 0x7BF])
    early = np.array([False, False, True, True, False, False, True, True, True])
    unresolved = np.array([1, 1, 1, 1, 1, 1, 1, 6, 6])
    marks = [bool(fm.clip_marks(code, flag, 12, u)) for code, flag, u in zip(codes, early, unresolved)]
    ok = marks == [True, False, True, False, True, False, True, True, False]

    # a tone far past full scale, halfway between the 2M phases of an odd multiple of fs/(2M), puts every sample
    # of a window at a rail, the early-terminated ones at the positive rail included
    m, n, log2_l = 8, 12, 10
    length = 1 << log2_l
    tone = Tone(Fraction(5, 2 * m), amplitude=100.0, phase=np.pi / (2 * m))
    counts = {}
    for clip_max in (m * length - 1, m * length):
        loop = fm.CalibrationLoop(m, n, fm.LoopSettings(log2_l=log2_l, clip_max=clip_max, dexp_min=0), seed=2)
        loop.window = 1
        frames, code, flags, _, _, _ = loop.convert(tone)
        inner = slice(loop.pad * m, (loop.pad + length) * m)
        raised = int(np.sum(flags[inner] & (code[inner] > 0)))
        measurement = loop.measure(tone)
        counts[clip_max] = (measurement["clipped"], "CLIP" in loop.causes(measurement, loop.solve(measurement)))
    ok &= raised > 0 and counts == {m * length - 1: (m * length, True), m * length: (m * length, False)}
    check("clip_count M=8", ok, f"rail marks {marks}, {counts[m * length][0]} of {m * length} samples clipped in a "
          f"window with {raised} early-terminated words at the positive rail, CLIP at CLIP_MAX = M*L - 1 and not at "
          "M*L")


# ============================================================================
# Agreement hold and residue watch rules
# ============================================================================

def agreement_of(history, misses, rate=0, **changes):
    loop = fm.CalibrationLoop(4, 12, fm.LoopSettings(log2_l=10, **changes))
    loop.history, loop.misses = list(history), list(misses)
    norms = {"skew": 100, "offset": 10, "gain": 10}
    return all(value for name, value in loop.agreement(norms, rate).items() if name in fm.LOOPS)


def test_agreement_hold():
    entry = {"skew": 100, "offset": 10, "gain": 10}
    small = {"skew": 10, "offset": 10, "gain": 10}
    cases = (
        ("no entry valid, no misses", [None, None, None], [0, 0, 0], {}, False),
        ("one rate short of HOLD_LIMIT", [None, None, entry], [0, 1, 0], {}, False),
        ("one rate at HOLD_LIMIT left out", [None, None, entry], [0, 2, 0], {}, True),
        ("the rate left out leaves the other checked", [None, None, small], [0, 2, 0], {}, False),
        ("both rates left out agree", [None, None, None], [0, 2, 15], {}, True),
        ("both left out, the study's variant holds", [None, None, None], [0, 2, 15], {"starved_needs_entry": True},
         False),
        ("a starved rate's valid entry is left out", [None, small, entry], [0, 15, 0], {}, True),
        ("the earlier rule keeps a starved rate's valid entry", [None, small, entry], [0, 15, 0],
         {"starved_entry_kept": True}, False),
        ("a valid entry short of HOLD_LIMIT is checked", [None, small, entry], [0, 1, 0], {}, False),
        ("HOLD_LIMIT 0 holds at any miss count", [None, None, entry], [0, 15, 0], {"hold_limit": 0}, False),
        ("HOLD_LIMIT 15 at 14 misses", [None, None, entry], [0, 14, 0], {"hold_limit": 15}, False),
        ("HOLD_LIMIT 15 at 15 misses", [None, None, entry], [0, 15, 0], {"hold_limit": 15}, True),
        ("own rate's misses play no part", [None, entry, entry], [15, 0, 0], {}, True),
    )
    wrong = [label for label, history, misses, changes, wanted in cases
             if agreement_of(history, misses, **changes) != wanted]
    check("agreement_hold", not wrong, f"{len(cases)} cases of HOLD_LIMIT and the miss counts"
          + (f", wrong: {'; '.join(wrong)}" if wrong else ""))


def test_miss_count():
    loop = fm.CalibrationLoop(4, 12, fm.LoopSettings(log2_l=10))
    counts = []
    for _ in range(17):
        loop.count_miss(1, True)
        counts.append(loop.misses[1])
    loop.restart_supervisor()
    loop.history = [None] * fm.RATES
    kept = loop.misses[1]
    loop.count_miss(1, False)
    ok = counts == list(range(1, 16)) + [15, 15] and kept == 15 and loop.misses == [0, 0, 0]
    check("miss_count", ok, f"counts {counts[:3]}..{counts[-3:]}, {kept} after a rollback, cleared by an accepted "
          "window")


def watch_run(residues, directions=None, **changes):
    """Residue watch alone over applied windows; D is positive from the second window on unless directions says."""
    loop = fm.CalibrationLoop(4, 12, fm.LoopSettings(log2_l=10, **changes))
    rho = np.array([3, -1, -1, -1], np.int64)
    events = []
    for number, residue in enumerate(residues):
        sign = 1 if directions is None or directions[number] else -1
        snapshot, rollback, _ = loop.watch(residue, sign ** number * rho, True)
        events.append("R" if rollback else "S" if snapshot else ".")
        if rollback:
            loop.restart_supervisor()
    return "".join(events), loop


def test_ref_fraction():
    previous = {"ref_fraction_bits": 0, "ref_round_up": False, "climb_margin": 0}
    # RES 3 against REF 1 at REF_SHIFT 2: an integer REF never moves, so every window is a rise window
    integer, _ = watch_run([1] + [3] * 12, **previous)
    fraction, loop = watch_run([1] + [3] * 12)
    # at REF_SHIFT 15 an integer REF falls by a whole unit a window, down to RES 1, and then RES 2 rises over it
    residues = [6] + [1] * 5 + [2] * 12
    shift15, _ = watch_run(residues, ref_shift=15, **previous)
    shift15_fraction, deep = watch_run(residues, ref_shift=15)
    ok = ("R" in integer and "R" not in fraction and loop.rise_run == 0 and loop.reference > 2 << 15
          and "R" in shift15 and "R" not in shift15_fraction and deep.reference > (6 << 15) - 128)
    check("ref_fraction", ok, f"RES 3 after 1 at REF_SHIFT 2: {integer} with an integer floored REF, {fraction} "
          f"with 15 fraction bits (REF {loop.reference / 2**15:.3f}); RES 1 then 2 after 6 at REF_SHIFT 15: "
          f"{shift15} and {shift15_fraction} (REF {deep.reference / 2**15:.5f})")


def test_climb_rule():
    residues = [int(1000 * 1.05**k) for k in range(40)]
    climb, loop = watch_run(residues)
    earlier, _ = watch_run(residues, steady_rise=0)
    slow, _ = watch_run([int(1000 * 1.02**k) for k in range(40)])
    steady, _ = watch_run([1000] * 12)
    from_below, below = watch_run([800] + [1000] * 80)
    floored, _ = watch_run([800] + [1000] * 80, ref_round_up=False, climb_margin=0)
    alternating, _ = watch_run([1000] * 12, directions=[k % 2 == 0 for k in range(12)])
    ok = (set(climb) == {"."} and loop.good_run == 0 and "S" in earlier and "R" not in earlier and "S" in slow
          and steady.count("S") == 2 and "S" in from_below and below.reference == 1000 << 15
          and set(floored) == {"."} and alternating.count("S") == 2)
    check("climb_rule", ok, f"growth by 1.05: {climb} with climb windows, {earlier} without; by 1.02, below the "
          f"climb margin: {slow}; constant RES {steady}; constant RES reached from below {from_below}, and "
          f"{floored} with a floored REF and no margin; with D alternating {alternating}")


def test_saturation_run():
    # skews of 0.14 Ts on two sub-ADCs lie beyond the store's range, so the loop walks its entries to the edge
    array = SubAdcArray(8, 12, 4, skew=[0.14, -0.14, 0, 0, 0, 0, 0, 0])
    loop = fm.CalibrationLoop(8, 12, fm.LoopSettings(log2_l=10, intervention=False), array=array, seed=4)
    outcome, restored = "", None
    for _ in range(12):
        entry = loop.step(Tone(0.2933, amplitude=0.891, phase=0.2), metrics=False)
        outcome += "R" if entry["rollback"] else "S" if "skew" in entry["saturated"] else "."
        if entry["rollback"] and restored is None:
            restored = np.array_equal(loop.store["skew"], loop.snapshot["skew"])
    ok = "SSR" in outcome and "SSS" not in outcome and restored
    check("saturation_run M=8", ok, f"skews beyond the store's range: {outcome} (S held by saturation, R rollback) "
          f"at ROLL_RUN 3, snapshot restored {restored}")


def test_starved_rate():
    rows = {}
    for name, changes in (("specified", {}), ("hold_limit 0", {"hold_limit": 0})):
        loop = fm.CalibrationLoop(8, 12, fm.LoopSettings(log2_l=10, **changes), seed=4)
        loop.starved_rates = {1}
        loop.run(Tone(0.2933, amplitude=0.891, phase=0.2), 24, measure_every=24)
        applied = [entry["window"] for entry in loop.records if "skew" in entry["applied"]]
        rows[name] = (applied, loop.misses[1], loop.records[-1]["skew_rms"], loop.records[0]["skew_rms"])
    applied, misses, final, first = rows["specified"]
    held = rows["hold_limit 0"][0]
    # rate 1 is rejected in windows 1, 4 and so on, so its count reaches HOLD_LIMIT in window 4
    ok = applied[:1] == [5] and len(applied) >= 12 and misses == 8 and final < 0.2 * first and not held
    check("starved_rate M=8", ok, f"skew applied in windows {applied[:4]}.. ({len(applied)} of 24), miss count "
          f"{misses}, skew rms {first:.1e} to {final:.1e} Ts; with HOLD_LIMIT 0 applied in {len(held)}")


# ============================================================================
# Loop targets at short length
# ============================================================================

def test_loop_sine():
    for m, freq in ((8, 0.1956), (8, 0.3911), (16, 0.2933)):
        row = study.sine_run((m, freq, 1, 100, {}, "ideal"))
        ok = row["sndr_db"] >= TARGET_SNDR and row["settled"] <= SINE_SETTLE
        check(f"loop_sine M={m} f={freq}", ok,
              f"SNDR {row['sndr_db']:.2f} dB after 100 windows, within 1 dB from window {row['settled']}, gear "
              f"{row['gear']}, skew {row['skew_rms']:.1e} Ts, offset {row['offset_rms']:.3f} LSB, gain "
              f"{row['gain_rms']:.1e} rms")


def test_loop_stationary():
    row = study.stationary_run((8, 1, 3, 100, 60, {}))
    check("loop_stationary M=8 (C3)", row["settled"] <= SINE_SETTLE,
          f"tone at {row['freq']:.6f} fs for 100 windows, gear {row['gear_at_change']} at the change, a sinusoid "
          f"then within 1 dB of {row['final_db']:.2f} dB after {row['settled']} windows")


def test_loop_burst():
    row = study.burst_run((8, 1, 100, {}))
    ok = row["gear_min"] >= row["gear_before"] and not row["rollbacks"]
    check("loop_burst M=8 (C1)", ok,
          f"gear {row['gear_before']} after 100 noise windows, lowest {row['gear_min']} through a "
          f"{study.BURST_WINDOWS}-window tone burst and 30 noise windows, rollbacks {row['rollbacks']}")


def test_loop_stationary_offset():
    loop, spread = study.converged_loop(8, 1, 10, 100, {})
    freq = study.stationary_frequency(8, 10, 1)
    initial = loop.applied()
    loop.run(Tone(freq, amplitude=study.C2_AMPLITUDE, phase=0.5), 30, measure_every=30)
    final = loop.applied()
    offset = float(np.max(np.abs(final[1] - initial[1])))
    gain = float(np.max(np.abs(final[2] - initial[2]))) * 2.0**11
    check("loop_stationary_tone M=8 (C2)", offset <= 1 and gain <= 1,
          f"-20 dBFS tone at {freq:.6f} fs for 30 windows after 100 of a sinusoid: offsets move {offset:.2f} LSB, "
          f"gains {gain:.2f} LSB at full scale")


def probe_spur(array, skew, freq=373 / 1024):
    size = 1 << 14
    coherent = coherent_frequency(freq, size)
    x, tags = record(array.m, array.n, coherent, array, size // array.m)
    corrected, _ = fm.correct(x, tags, skew)
    return fm.spectrum_metrics(fm.output_round(corrected, array.n), array.m, float(coherent) * size)[
        "worst_skew_spur_dbc"]


def test_spur_coincident():
    spurs = {}
    for intervention in (False, True):
        loop = fm.run_loop(2, 12, AmCarriers(), 40, seed=3, intervention=intervention, measure_every=40,
                           array=SubAdcArray(2, 12, 3, offset_sigma=0.0, gain_sigma=0.0))
        skew = loop.applied()[0]
        spurs[intervention] = (probe_spur(loop.array, skew), loop.records[-1]["skew_rms"])
        initial = probe_spur(loop.array, np.zeros(2))
    ok = spurs[True][0] <= initial - 25 and spurs[False][1] > 10 * spurs[True][1]
    check("am_carriers M=2", ok,
          f"probe spur {initial:.1f} dBc uncorrected, {spurs[False][0]:.1f} dBc without intervention "
          f"(residue {spurs[False][1]:.1e}), {spurs[True][0]:.1f} dBc with intervention (residue {spurs[True][1]:.1e})")


# ============================================================================
# Loop targets at full length, outside CI
# ============================================================================

def test_long_sine(pool):
    jobs = [(m, freq, seed, 100, {}, "ideal") for m in (8, 16) for seed in (1, 2) for freq in study.band_tones(9)]
    rows = pool.map(study.sine_run, jobs)
    for m in (8, 16):
        chosen = [row for row in rows if row["m"] == m]
        mean = float(np.mean([row["sndr_db"] for row in chosen]))
        slow = [f"{row['freq']:.4f}" for row in chosen if row["settled"] > SINE_SETTLE]
        check(f"long_sine_mean M={m}", mean >= TARGET_SNDR,
              f"mean SNDR {mean:.2f} dB over {len(chosen)} runs of 9 tones up to 0.44 fs, lowest "
              f"{min(row['sndr_db'] for row in chosen):.2f} dB")
        check(f"long_sine_settling M={m}", not slow,
              f"worst {max(row['settled'] for row in chosen)} windows to within 1 dB, slower than "
              f"{SINE_SETTLE}: {', '.join(slow) or 'none'}")


def test_long_noise(pool):
    for run in pool.map(study.noise_run, [(m, 1, 800, {}) for m in (8, 16)]):
        settled, final, _ = study.block_settling(run["history"])
        history = run["history"]
        spread = [float(np.mean([entry["skew_rms"] for entry in history if low <= entry["window"] < low + 100]))
                  for low in (150, 350, 700)]
        gear = {entry["window"]: entry["gear"] for entry in history}
        falling = spread[2] < spread[1] < spread[0] and gear[799] > gear[200]
        check(f"long_noise M={run['m']}", settled <= NOISE_SETTLE and falling,
              f"within 1 dB of {final:.2f} dB from window {settled}, mean skew rms {spread[0]:.2e}, {spread[1]:.2e}, "
              f"{spread[2]:.2e} Ts over windows 150, 350 and 700 onwards (100 each), gear {gear[200]} at window 200 "
              f"and {gear[799]} at 799")


def test_long_burst(pool):
    for row in pool.map(study.burst_run, [(m, seed, 300, {}) for m in (8, 16) for seed in (1, 2, 3)]):
        check(f"long_burst M={row['m']} seed {row['seed']}",
              row["gear_min"] >= row["gear_before"] and not row["rollbacks"],
              f"gear {row['gear_before']} before, lowest {row['gear_min']}, rollbacks {row['rollbacks']}")


def test_long_stationary(pool):
    for row in pool.map(study.stationary_run, [(m, 1, k, 100, 60, {}) for m in (8, 16) for k in (1, 3)]):
        check(f"long_stationary M={row['m']} k={row['k']}", row["settled"] <= SINE_SETTLE,
              f"gear {row['gear_at_change']}, skew {row['skew_at_change']:.1e} Ts at the change, within 1 dB "
              f"after {row['settled']} windows")


def test_long_c2(pool):
    for m in (8, 16):
        for period, gear, spread, rows in study.c2_sweep(pool, m, 1, 500, {}):
            failed = [row for row in rows if study.c2_failed(row, spread)]
            check(f"long_c2 M={m} PERIOD={period}", not failed,
                  f"{len(rows)} tones from gear {gear}: offsets up to {max(row['offset_lsb'] for row in rows):.2f} "
                  f"LSB, gains {max(row['gain_lsb'] for row in rows):.2f} LSB, skew error up to "
                  f"{max(row['skew_error'] for row in rows):.1e} against a converged spread of {spread:.1e} Ts, "
                  f"largest spur rise {max(row['spur_end_dbc'] - row['spur_start_dbc'] for row in rows):.1f} dB")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Self-test of the floating-point model.")
    parser.add_argument("--package", help="filter package to test instead of rtl/skw_filter_pkg.sv")
    parser.add_argument("--group", choices=("all", "model", "package"), default="all",
                        help="model: the equations and the loop, package: the filter package's correction")
    parser.add_argument("--long", action="store_true", help="also the loop targets at full length (minutes)")
    parser.add_argument("--jobs", type=int, default=3, help="processes for the full-length runs")
    parser.add_argument("--name", default="float_model", help="name of the summary line")
    arguments = parser.parse_args()
    model_tests = [test_pseudo_inverse, test_ideal_filters, test_third_order_residual, test_mitchell,
                   test_quantization_sndr, test_noise_sndr,
                   test_window, test_skew_degradation, test_genie, test_schedule, test_schedule_fault,
                   test_loop_arithmetic,
                   test_shared_gear, test_clip_count, test_agreement_hold, test_miss_count, test_ref_fraction,
                   test_climb_rule, test_saturation_run, test_starved_rate, test_loop_sine, test_loop_stationary,
                   test_loop_burst, test_loop_stationary_offset, test_spur_coincident]
    package_tests = [lambda: test_package(arguments.package), lambda: test_third_order_parts(arguments.package)]
    tests = {"all": model_tests + package_tests, "model": model_tests, "package": package_tests}[arguments.group]
    for test in tests:
        run_test(test)
    if arguments.long:
        with Pool(arguments.jobs) as pool:
            for test in (test_long_sine, test_long_noise, test_long_burst, test_long_stationary, test_long_c2):
                run_test(test, pool)
    failed = [category(name) for name, passed in results if not passed]
    passed = len(results) - len(failed)
    if failed:
        counts = ", ".join(f"{name} {failed.count(name)}" for name in dict.fromkeys(failed))
        print(f"FAIL {arguments.name} failures: {counts} ({passed} passed, {len(failed)} failed)")
        return 1
    print(f"PASS {arguments.name} {passed} passed, 0 failed")
    return 0


def category(name):
    # a check's name as one word, so "long_c2 M=8 PERIOD=1024" reads long_c2_M8_PERIOD1024
    return re.sub(r"[^A-Za-z0-9]+", "_", name.replace("=", "")).strip("_")


def run_test(test, *arguments):
    try:
        test(*arguments)
    except Exception:
        check(getattr(test, "__name__", "test"), False, traceback.format_exc().strip().splitlines()[-1])


if __name__ == "__main__":
    sys.exit(main())
