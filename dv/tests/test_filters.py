#!/usr/bin/env python3
# ============================================================================
# test_filters.py : check of the generated filter package
# ============================================================================

import os
import re
import sys
from pathlib import Path

# One BLAS thread: the figures are many small products, which threads only slow down on a busy machine
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
sys.dont_write_bytecode = True

from filter_bounds import (BUILT_CONFIGURATIONS, CONFIGURATIONS, PART_SEED, THIRD_CONFIGURATIONS, check_grid,
                           coarse_design_bound, combined_figure, cross_design_bounds, first_bound, kappa,
                           second_bound, third_design_bound)

PACKAGE = ROOT / "rtl" / "skw_filter_pkg.sv"

# The third-order figure is taken at eight seeds of 2,500 parts each, so its 98th percentile stands on the 50
# worst parts of every seed
FIGURE_SEEDS = tuple(PART_SEED + index for index in range(8))
FIGURE_PARTS = 2500
CROSS_FILTERS = (("hc2", 2), ("gin", 1), ("gout", 1))
CHECK_COUNT = (2 + 3 * len(CONFIGURATIONS) + 1 + len(CROSS_FILTERS)
               + len(THIRD_CONFIGURATIONS) * (1 + len(FIGURE_SEEDS)))


# ============================================================================
# Package reader
# ============================================================================

class PackageError(Exception):
    pass


TOKEN = re.compile(r"\s*(-?\d+|\w+|[():;,])")


def tokens(text):
    position, found = 0, []
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise PackageError(f"unexpected text '{text[position:position + 20]}'")
        found.append(match.group(1))
        position = match.end()
    return found


def parse_statement(stream):
    head = stream.pop(0)
    if head == "return":
        value = stream.pop(0)
        if not re.fullmatch(r"-?\d+", value) or stream.pop(0) != ";":
            raise PackageError(f"bad return '{value}'")
        return ("return", int(value))
    if head == "begin":
        body = []
        while stream[0] != "end":
            body.append(parse_statement(stream))
        stream.pop(0)
        return ("block", body)
    if head == "case":
        if stream.pop(0) != "(":
            raise PackageError("bad case")
        selector = stream.pop(0)
        if stream.pop(0) != ")":
            raise PackageError("bad case")
        items = {}
        while stream[0] != "endcase":
            label = stream.pop(0)
            if stream.pop(0) != ":":
                raise PackageError(f"bad case item '{label}'")
            items[label if label == "default" else int(label)] = parse_statement(stream)
        stream.pop(0)
        return ("case", selector, items)
    raise PackageError(f"unexpected '{head}'")


def evaluate(statement, values):
    kind = statement[0]
    if kind == "return":
        return statement[1]
    if kind == "block":
        for inner in statement[1]:
            result = evaluate(inner, values)
            if result is not None:
                return result
        return None
    selected = statement[2].get(values[statement[1]], statement[2].get("default"))
    return None if selected is None else evaluate(selected, values)


def read_package(path):
    text = re.sub(r"//[^\n]*", "", path.read_text())
    if not re.search(r"package\s+skw_filter_pkg\s*;.*endpackage", text, re.S):
        raise PackageError("package skw_filter_pkg not found")
    parameters = {name: int(value) for name, value in
                  re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(-?\d+)\s*;", text)}

    functions = {}
    for name, arguments, body in re.findall(
            r"function\s+automatic\s+int\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)endfunction", text, re.S):
        names = re.findall(r"input\s+int\s+(\w+)", arguments)
        stream = tokens(body)
        statement = parse_statement(stream)
        if stream:
            raise PackageError(f"{name}: trailing text '{' '.join(stream[:5])}'")
        functions[name] = (names, statement)

    def call(name, *values):
        if name not in functions:
            raise PackageError(f"function {name} missing")
        names, statement = functions[name]
        result = evaluate(statement, dict(zip(names, values)))
        if result is None:
            raise PackageError(f"{name}{values} returns nothing")
        return result

    return parameters, call


# ============================================================================
# Responses
# ============================================================================

def magnitude_error(coefficients, frac, order, w):
    offsets = (len(coefficients) - 1) / 2 - np.arange(len(coefficients))
    response = np.exp(1j * np.outer(w, offsets)) @ (np.asarray(coefficients, dtype=float) * 2.0**-frac)
    return np.abs((1j * w) ** order - response)


def worst_ratio(error, bound):
    bound = np.broadcast_to(bound, error.shape)
    ratio = np.where(bound > 0, error / np.where(bound > 0, bound, 1.0), np.where(error > 0, np.inf, 0.0))
    return float(ratio.max())


def fits(coefficients, width):
    return all(-(2 ** (width - 1)) <= c <= 2 ** (width - 1) - 1 for c in coefficients)


def read_filter(call, order, m, n):
    prefix = f"h{order}"
    taps = call(f"{prefix}_taps", m, n)
    frac = call(f"{prefix}_frac", m, n)
    width = call(f"{prefix}_width", m, n)
    if taps < 3 or taps % 2 == 0 or frac < 0 or not 2 <= width <= 32:
        raise PackageError(f"L={taps} b={frac} W={width} not usable")
    return taps, frac, width, [call(f"{prefix}_coef", m, n, k) for k in range(taps)]


# ============================================================================
# Checks
# ============================================================================

def check_package(parameters, call):
    faults = []
    for order in (1, 2):
        longest = max(call(f"h{order}_taps", m, n) for m, n in CONFIGURATIONS)
        stated = parameters.get(f"H{order}_TAPS_MAX")
        if stated != longest:
            faults.append(f"H{order}_TAPS_MAX is {stated}, longest filter {longest}")
        for field in ("taps", "frac", "width"):
            if call(f"h{order}_{field}", 3, 12) != 0 or call(f"h{order}_{field}", 8, 11) != 0:
                faults.append(f"h{order}_{field} not 0 for an unsupported configuration")
    return faults, "interface"


def check_reach(parameters, call):
    names = ("HC_TAPS", "HC2_TAPS", "GIN_TAPS", "GOUT_TAPS", "H3_TAPS_MAX")
    fields = {name: parameters.get(name) for name in names}
    if None in fields.values():
        raise PackageError(f"parameters missing: {fields}")
    faults = []
    half = {name: (fields[name] - 1) // 2 for name in names}
    if half["GIN_TAPS"] + half["GOUT_TAPS"] > half["HC_TAPS"]:
        faults.append("g_in and g_out reach further than hc")
    if fields["HC2_TAPS"] > fields["HC_TAPS"]:
        faults.append("hc2 longer than hc")
    lengths = {(m, n): call("h3_taps", m, n) for m, n in CONFIGURATIONS}
    if fields["H3_TAPS_MAX"] != max(lengths.values()):
        faults.append(f"H3_TAPS_MAX is {fields['H3_TAPS_MAX']}, longest filter {max(lengths.values())}")
    for m, n in CONFIGURATIONS:
        if (m, n) in THIRD_CONFIGURATIONS and lengths[(m, n)] > call("h1_taps", m, n):
            faults.append(f"h3 longer than h1 at M={m} N={n}")
        if (m, n) not in THIRD_CONFIGURATIONS and lengths[(m, n)] != 0:
            faults.append(f"h3_taps not 0 at M={m} N={n}")
    summary = (f"hc2 {fields['HC2_TAPS']}, g_in {fields['GIN_TAPS']} and g_out {fields['GOUT_TAPS']} taps against "
               f"hc {fields['HC_TAPS']}, h3 at most {fields['H3_TAPS_MAX']}")
    return faults, summary


def check_cross(parameters, call, grid, name, order):
    prefix = name.upper()
    fields = {field: parameters.get(f"{prefix}_{field}") for field in ("TAPS", "FRAC", "WIDTH")}
    if None in fields.values():
        raise PackageError(f"{name} parameters missing: {fields}")
    taps, frac, width = fields["TAPS"], fields["FRAC"], fields["WIDTH"]
    if taps < 3 or taps % 2 == 0 or frac < 0 or not 2 <= width <= 32:
        raise PackageError(f"L={taps} b={frac} W={width} not usable")
    coefficients = [call(f"{name}_coef", k) for k in range(taps)]
    faults = symmetry_faults(coefficients, order)
    if not fits(coefficients, width):
        faults.append(f"taps exceed {width} bits")
    error = magnitude_error(coefficients, frac, order, grid)
    ratio = worst_ratio(error, cross_design_bounds(grid)[name])
    if not ratio <= 1.0:
        faults.append("magnitude error above bound")
    return faults, f"L={taps} W={width} b={frac} worst error/bound {ratio:.4f}", (coefficients, frac)


def symmetry_faults(coefficients, order):
    taps = len(coefficients)
    if order % 2:
        mirrored = all(coefficients[k] == -coefficients[taps - 1 - k] for k in range(taps // 2))
        return [] if mirrored and coefficients[taps // 2] == 0 else ["not antisymmetric with a zero centre"]
    mirrored = all(coefficients[k] == coefficients[taps - 1 - k] for k in range(taps // 2))
    return [] if mirrored and sum(coefficients) == 0 else ["not symmetric with a zero sum"]


def check_third(call, m, n, grid):
    taps, frac, width, coefficients = read_filter(call, 3, m, n)
    faults = symmetry_faults(coefficients, 3)
    if not fits(coefficients, width):
        faults.append(f"taps exceed {width} bits")
    error = magnitude_error(coefficients, frac, 3, grid)
    bound = third_design_bound(m, n)
    ratio = worst_ratio(error, bound)
    if not ratio <= 1.0:
        faults.append("magnitude error above bound")
    return (faults, f"L={taps} W={width} b={frac} worst error {error.max():.3f}, bound {bound:.3f}, ratio {ratio:.4f}",
            (coefficients, frac))


def check_third_figure(parameters, call, m, n, first, second, third, seed):
    coarse = ([call("hc_coef", k) for k in range(parameters["HC_TAPS"])], parameters["HC_FRAC"])
    on = combined_figure(m, n, coarse, first, second, third, FIGURE_PARTS, seed)["figure"]
    off = combined_figure(m, n, coarse, first, second, None, FIGURE_PARTS, seed)["figure"]
    summary = f"98th-percentile part {on:.3f} of the quantization noise with the term on, {off:.3f} off"
    return ([] if on <= 1.0 else ["above the quantization noise"]), summary, (on, off)


def check_coarse(parameters, call, grid):
    fields = {name: parameters.get(name) for name in ("HC_TAPS", "HC_FRAC", "HC_WIDTH")}
    if None in fields.values():
        raise PackageError(f"coarse parameters missing: {fields}")
    taps, frac, width = fields["HC_TAPS"], fields["HC_FRAC"], fields["HC_WIDTH"]
    if taps < 3 or taps % 2 == 0 or frac < 0 or not 2 <= width <= 32:
        raise PackageError(f"L={taps} b={frac} W={width} not usable")
    coefficients = [call("hc_coef", k) for k in range(taps)]
    faults = []
    mirrored = all(coefficients[k] == -coefficients[taps - 1 - k] for k in range(taps // 2))
    if coefficients[taps // 2] != 0 or not mirrored:
        faults.append("not antisymmetric with a zero centre")
    if not fits(coefficients, width):
        faults.append(f"taps exceed {width} bits")
    error = magnitude_error(coefficients, frac, 1, grid)
    bound = coarse_design_bound()
    ratio = worst_ratio(error, bound)
    if not ratio <= 1.0:
        faults.append("magnitude error above bound")
    return faults, f"L={taps} W={width} b={frac} worst error {error.max():.4f}, bound {bound:.4f}, ratio {ratio:.4f}"


def check_first(call, m, n, grid):
    taps, frac, width, coefficients = read_filter(call, 1, m, n)
    faults = []
    mirrored = all(coefficients[k] == -coefficients[taps - 1 - k] for k in range(taps // 2))
    if coefficients[taps // 2] != 0 or not mirrored:
        faults.append("not antisymmetric with a zero centre")
    if not fits(coefficients, width):
        faults.append(f"taps exceed {width} bits")
    error = magnitude_error(coefficients, frac, 1, grid)
    ratio = worst_ratio(error, first_bound(m, n))
    if not ratio <= 1.0:
        faults.append("magnitude error above bound")
    return faults, f"L={taps} W={width} b={frac} worst error/bound {ratio:.4f}", error, (coefficients, frac)


def check_second(call, m, n, grid, first_error, kappa_m):
    taps, frac, width, coefficients = read_filter(call, 2, m, n)
    faults = []
    if any(coefficients[k] != coefficients[taps - 1 - k] for k in range(taps // 2)) or sum(coefficients) != 0:
        faults.append("not symmetric with a zero sum")
    if not fits(coefficients, width):
        faults.append(f"taps exceed {width} bits")
    error = magnitude_error(coefficients, frac, 2, grid)
    ratio = worst_ratio(error, second_bound(m, n, first_error, kappa_m))
    if not ratio <= 1.0:
        faults.append("magnitude error above bound")
    return faults, f"L={taps} W={width} b={frac} worst error/bound {ratio:.4f}", (coefficients, frac)


def check_combined(parameters, call, m, n, first, second):
    coarse = ([call("hc_coef", k) for k in range(parameters["HC_TAPS"])], parameters["HC_FRAC"])
    figure = combined_figure(m, n, coarse, first, second)
    percentile_part = int(np.argmin(np.abs(figure["worst"] - figure["figure"])))
    summary = (f"98th-percentile part {figure['figure']:.3f} of the quantization noise at "
               f"{figure['tone'][percentile_part] / np.pi:.3f} pi, tones pi k/M {figure['coincident']:.3f}")
    if (m, n) in THIRD_CONFIGURATIONS:
        summary += ", term off"
    if figure["figure"] <= 1.0:
        return [], summary
    if (m, n) in BUILT_CONFIGURATIONS and (m, n) not in THIRD_CONFIGURATIONS:
        return ["above the quantization noise"], summary
    return None, summary


def report(label, outcome):
    faults, summary = outcome
    verdict = "reported" if faults is None else "FAIL" if faults else "pass"
    notes = {"reported": "above the quantization noise, built with the term on or not at all",
             "FAIL": "; ".join(faults or []), "pass": ""}
    print(f"{label:<16} {summary} {verdict}{': ' + notes[verdict] if notes[verdict] else ''}")
    return verdict


# ============================================================================
# Main
# ============================================================================

def main():
    try:
        parameters, call = read_package(PACKAGE)
    except Exception as error:
        print(f"package          cannot be read: {error}")
        print(f"filters: 0 passed, {CHECK_COUNT} failed, 0 reported")
        return 1

    grid = check_grid()
    kappas = {}
    passed = failed = reported = 0

    def run(label, check, *arguments):
        nonlocal passed, failed, reported
        try:
            outcome = check(*arguments)
            verdict = report(label, outcome[:2])
        except Exception as error:
            print(f"{label:<16} cannot be checked: {error!r} FAIL")
            outcome, verdict = None, "FAIL"
        passed += verdict == "pass"
        reported += verdict == "reported"
        failed += verdict not in ("pass", "reported")
        return outcome

    run("package", check_package, parameters, call)
    run("hc", check_coarse, parameters, call, grid)
    fine = {}
    for m, n in CONFIGURATIONS:
        label = f"M={m:<2} N={n}"
        first = run(f"{label} h1", check_first, call, m, n, grid)
        if first is None:
            print(f"{label + ' h2':<16} cannot be checked without h1 FAIL")
            failed += 1
            continue
        if m not in kappas:
            kappas[m] = kappa(m)
        second = run(f"{label} h2", check_second, call, m, n, grid, first[2], kappas[m])
        if second is None:
            print(f"{label + ' all':<16} cannot be checked without h2 FAIL")
            failed += 1
            continue
        run(f"{label} all", check_combined, parameters, call, m, n, first[3], second[2])
        fine[(m, n)] = (first[3], second[2])

    # third-order term
    run("reach", check_reach, parameters, call)
    cross = [run(name, check_cross, parameters, call, grid, name, order) for name, order in CROSS_FILTERS]
    for m, n in THIRD_CONFIGURATIONS:
        label = f"M={m:<2} N={n}"
        third = run(f"{label} h3", check_third, call, m, n, grid)
        seeds = [f"{label} s{seed}" for seed in FIGURE_SEEDS]
        if third is None or None in cross or (m, n) not in fine:
            for seed_label in seeds:
                print(f"{seed_label:<16} cannot be checked without every filter FAIL")
            failed += len(seeds)
            continue
        filters = tuple(outcome[2] for outcome in cross) + (third[2],)
        figures = [run(seed_label, check_third_figure, parameters, call, m, n, *fine[(m, n)], filters, seed)
                   for seed_label, seed in zip(seeds, FIGURE_SEEDS)]
        if None not in figures:
            print(f"{label + ' worst':<16} {max(f[2][0] for f in figures):.3f} with the term on, "
                  f"{max(f[2][1] for f in figures):.3f} off, over {len(FIGURE_SEEDS)} seeds of {FIGURE_PARTS} parts")

    print(f"filters: {passed} passed, {failed} failed, {reported} reported")
    return 0 if failed == 0 and passed + reported == CHECK_COUNT else 1


if __name__ == "__main__":
    sys.exit(main())
