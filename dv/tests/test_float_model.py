#!/usr/bin/env python3
# ============================================================================
# test_float_model.py : self-test of the floating-point yardstick
# ============================================================================

import argparse
import sys
import traceback
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import float_model as fm
from stimulus import AmCarriers, SubAdcArray, Tone, coherent_frequency

CONFIGURATIONS = ((16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14))
RECORD = 1 << 15
TARGET_SNDR = 64.5
results = []


def check(name, passed, detail):
    results.append(passed)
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
    filters = fm.ideal_filters()
    grid = np.linspace(0, 0.88 * np.pi, 4000)
    first = fm.magnitude_error(filters["h1"], 1, grid).max()
    second = fm.magnitude_error(filters["h2"], 2, grid).max()
    check("ideal_filters", first < 1e-6 and second < 1e-6, f"error to 0.88 pi: h1 {first:.1e}, h2 {second:.1e}")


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


def test_genie(filters="ideal", configurations=((8, 12), (16, 12)), package=None):
    figures = {}
    for m, n in configurations:
        freq = coherent_frequency(0.44, RECORD)
        bin_index = float(freq) * RECORD
        array = SubAdcArray(m, n, seed=2)
        clean = SubAdcArray(m, n, seed=2, skew_sigma=0, offset_sigma=0, gain_sigma=0)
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
        check(f"genie_{filters} M={m} N={n}", ok,
              f"SNDR {before['sndr_db']:.2f} -> {after['sndr_db']:.2f} dB (mismatch-free {reference:.2f} dB), "
              f"worst skew spur {before['worst_skew_spur_dbc']:.1f} -> {after['worst_skew_spur_dbc']:.1f} dBc")
    return figures


def test_package(package):
    path = Path(package) if package else fm.PACKAGE
    if not path.exists():
        check("package_filters", False, f"{path} not found")
        return
    try:
        for m, n in CONFIGURATIONS:
            filters = fm.package_filters(m, n, str(path))
            grid = np.linspace(0, 0.88 * np.pi, 2000)
            error = fm.magnitude_error(filters["h1"], 1, grid).max()
            check(f"package_h1 M={m} N={n}", len(filters["h1"]) % 2 == 1,
                  f"{len(filters['h1'])} taps, {filters['h1_frac']} fraction bits, error to 0.88 pi {error:.4f}")
        ideal = test_genie("ideal", CONFIGURATIONS)
        package_figures = test_genie("package", CONFIGURATIONS, str(path))
        worst = min(package_figures[key] - ideal[key] for key in ideal)
        check("package_against_ideal", worst > -1.0, f"largest SNDR loss against ideal filters {-worst:.2f} dB")
    except (ValueError, KeyError) as error:
        check("package_filters", False, f"package not readable: {error}")


# ============================================================================
# Closed loop
# ============================================================================

def test_loop_sine():
    for m, products in ((8, "exact"), (16, "exact"), (8, "mitchell")):
        run = fm.run_loop(m, 12, Tone(0.41, amplitude=0.891, phase=0.2), 40, log2_l=13, seed=3, products=products)
        history = run["history"]
        final = history[-1]["sndr_db"]
        settled = fm.converged_within(history)
        ok = final >= TARGET_SNDR and settled <= 40 and abs(run["skew"].sum()) < 1e-12
        check(f"loop_sine M={m} {products}", ok,
              f"SNDR {history[0]['sndr_db']:.1f} -> {final:.2f} dB, within 1 dB from cycle {settled}, "
              f"residue {history[-1]['residue_rms']:.1e} Ts, coefficient sum {run['skew'].sum():.1e}")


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
        run = fm.run_loop(2, 12, AmCarriers(), 40, log2_l=13, seed=3, intervention=intervention)
        spurs[intervention] = (probe_spur(run["array"], run["skew"]), run["history"][-1]["residue_rms"])
        initial = probe_spur(run["array"], np.zeros(2))
    ok = spurs[True][0] <= initial - 25 and spurs[False][1] > 10 * spurs[True][1]
    check("am_carriers M=2", ok,
          f"probe spur {initial:.1f} dBc uncorrected, {spurs[False][0]:.1f} dBc without intervention "
          f"(residue {spurs[False][1]:.1e}), {spurs[True][0]:.1f} dBc with intervention (residue {spurs[True][1]:.1e})")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Self-test of the floating-point model.")
    parser.add_argument("--package", help="filter package to test instead of rtl/skw_filter_pkg.sv")
    parser.add_argument("--group", choices=("all", "model", "package"), default="all",
                        help="model: the equations and the loop, package: the filter package's correction")
    arguments = parser.parse_args()
    model_tests = [test_pseudo_inverse, test_ideal_filters, test_mitchell, test_quantization_sndr, test_noise_sndr,
                   test_window, test_skew_degradation, test_genie, test_loop_sine, test_spur_coincident]
    package_tests = [lambda: test_package(arguments.package)]
    tests = {"all": model_tests + package_tests, "model": model_tests, "package": package_tests}[arguments.group]
    for test in tests:
        try:
            test()
        except Exception:
            check(getattr(test, "__name__", "test"), False, traceback.format_exc().strip().splitlines()[-1])
    passed = sum(results)
    failed = len(results) - passed
    print(f"float_model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
