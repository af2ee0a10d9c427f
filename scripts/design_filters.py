#!/usr/bin/env python3
# ============================================================================
# design_filters.py : MILP design of the skew correction filters
# ============================================================================

import argparse
import os
import subprocess
import sys
import textwrap
import time
from multiprocessing import get_context
from pathlib import Path

# One BLAS thread, so that no sum depends on the core count of the machine
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ[variable] = "1"

import numpy as np
import scipy
from scipy.optimize import Bounds, LinearConstraint, OptimizeResult, milp

sys.dont_write_bytecode = True
from filter_bounds import (BETA, BUILT_CONFIGURATIONS, COARSE_SHARE, CONFIGURATIONS, FIRST_SHARE, GIN_SHARE,
                           GOUT_SHARE, HC2_SHARE, SECOND_SHARE, THIRD_CONFIGURATIONS, THIRD_SHARE, check_grid,
                           coarse_design_bound, combined_figure, cross_design_bounds, first_bound, first_design_bound,
                           kappa, second_design_bound, third_design_bound)

# Design DFT size 800 puts the last point, ceil(beta F / 2), exactly on beta pi (the ceiling is guarded
# against rounding). A power of two puts it just past the band, and h1 then spends a bit on it.
DFT_SIZE = 800
FIRST_TAP_LIMIT = 45

# A longer 14-bit h1 would reach past what the swap lead and the first output frame cover
FIRST_TAP_LIMITS = {14: 37}
SECOND_TAP_LIMIT = 15
SECOND_WIDTH_LIMIT = 16

FIRST_WIDTH_LIMIT = 16
THIRD_WIDTH_LIMIT = 16
CROSS_WIDTH_LIMIT = 16

# Every tap of g_in and g_out lengthens the serial chain through p
CROSS_TAP_LIMIT = 5

# A solve that reaches this limit stops the design, because its result would depend on the machine
TIME_LIMIT = 900.0

# Integer bounds taken from the linear relaxation are widened by this much against the solver's tolerance
BOUND_TOLERANCE = 1e-6

# Bounds are tightened by this fraction so that the solver's feasibility tolerance cannot reach them
MARGIN = 1e-6
CUT_ROUNDS = 20

# Continuous designs at these fractions of the bound are rounded to find a width that surely works
SLACKS = (0.5, 0.7, 0.85)
WIDTHS_BELOW = 2
COARSE_TAP_LIMIT = 33
COARSE_WIDTH_LIMIT = 14

DESIGN_GRID = 2.0 * np.pi * np.arange(int(np.ceil(BETA * DFT_SIZE / 2 - 1e-9)) + 1) / DFT_SIZE
CHECK_GRID = check_grid()
OUTPUT = Path(__file__).resolve().parents[1] / "rtl" / "skw_filter_pkg.sv"


# ============================================================================
# Frequency responses
# ============================================================================

def error_rows(taps, order, w, frac):
    # Signed magnitude error c - A h for integer taps h, equation (54) of the skew paper
    # ("A High-Precision Time Skew Estimation and Correction Technique for Time-Interleaved ADCs")
    phase = order * np.pi / 2 - w * (taps - 1) / 2
    cosine, sine = np.cos(phase), np.sin(phase)
    real_branch = np.abs(cosine) > np.abs(sine)
    delay = np.outer(w, np.arange(taps))
    real_rows = 2.0**-frac * np.cos(delay) / np.abs(np.where(real_branch, cosine, 1.0))[:, None]
    imag_rows = -(2.0**-frac) * np.sin(delay) / np.abs(np.where(real_branch, 1.0, sine))[:, None]
    rows = np.where(real_branch[:, None], real_rows, imag_rows)
    ideal = w**order * np.where(real_branch, np.sign(cosine), np.sign(sine))
    return rows, ideal


def magnitude_error(coefficients, frac, order, w):
    taps = len(coefficients)
    response = 2.0**-frac * np.exp(-1j * np.outer(w, np.arange(taps))) @ coefficients
    ideal = (1j * w) ** order * np.exp(-1j * w * (taps - 1) / 2)
    return np.abs(ideal - response)


# ============================================================================
# MILP of the skew paper, Appendix C
# ============================================================================

class DesignError(Exception):
    pass


def finished(result, label):
    # Only a proven optimum or proven infeasibility is a result
    if result.status not in (0, 2):
        raise DesignError(f"{label}: solver stopped without proof ({result.message})")
    return result


def solve(taps, order, frac, coefficient_bounds, design_bound, cuts=(), integral=True, optimize=True, label=""):
    points = len(DESIGN_GRID)
    rows, ideal = error_rows(taps, order, DESIGN_GRID, frac)
    identity = np.eye(points)
    constraints = [
        LinearConstraint(np.hstack([rows, -identity]), -np.inf, ideal),
        LinearConstraint(np.hstack([-rows, -identity]), -np.inf, -ideal),
    ]

    equalities = []
    for i in range(taps // 2):
        row = np.zeros(taps + points)
        row[i] = 1.0
        row[taps - 1 - i] = 1.0 if order % 2 else -1.0
        equalities.append(row)
    row = np.zeros(taps + points)
    if order % 2:
        row[taps // 2] = 1.0
    else:
        row[:taps] = 1.0
    equalities.append(row)
    constraints.append(LinearConstraint(np.array(equalities), 0.0, 0.0))

    if cuts:
        cut_w = np.array([w for w, _ in cuts])
        cut_bound = np.array([bound for _, bound in cuts]) * (1.0 - MARGIN)
        cut_rows, cut_ideal = error_rows(taps, order, cut_w, frac)
        cut_matrix = np.hstack([cut_rows, np.zeros((len(cuts), points))])
        constraints.append(LinearConstraint(cut_matrix, cut_ideal - cut_bound, cut_ideal + cut_bound))

    lower = np.r_[np.full(taps, coefficient_bounds[0]), np.zeros(points)]
    error_limit = np.asarray(design_bound) * (1.0 - MARGIN) * np.ones(points)
    upper = np.r_[np.full(taps, coefficient_bounds[1]), error_limit]
    if integral:
        tightened = tightened_bounds(taps, order, constraints, lower, upper, label)
        if tightened is None:
            return OptimizeResult(x=None, status=2, message="linear relaxation infeasible")
        lower, upper = tightened
    cost = np.r_[np.zeros(taps), np.full(points, 1.0 if optimize else 0.0)]
    integrality = np.r_[np.full(taps, 1 if integral else 0), np.zeros(points)]
    result = milp(cost, constraints=constraints, bounds=Bounds(lower, upper), integrality=integrality,
                  options={"time_limit": TIME_LIMIT})
    return finished(result, label)


def tightened_bounds(taps, order, constraints, lower, upper, label):
    # Each tap's range in the linear relaxation holds every integer solution, so the integer bounds can close in on
    # it. Without this the N = 14 first-derivative solves take minutes to prove their optimum.
    lower, upper = lower.copy(), upper.copy()
    continuous = np.zeros(len(lower))
    for i in range(taps // 2 + 1):
        if order % 2 and i == taps // 2:
            continue
        extremes = []
        for sign in (1.0, -1.0):
            cost = np.zeros(len(lower))
            cost[i] = sign
            result = finished(milp(cost, constraints=constraints, bounds=Bounds(lower, upper),
                                   integrality=continuous, options={"time_limit": TIME_LIMIT}), f"{label} bounds")
            if result.x is None:
                return None
            extremes.append(sign * result.fun)
        low, high = np.ceil(extremes[0] - BOUND_TOLERANCE), np.floor(extremes[1] + BOUND_TOLERANCE)
        if low > high:
            return None
        mirror = taps - 1 - i
        lower[i], upper[i] = low, high
        lower[mirror], upper[mirror] = (-high, -low) if order % 2 else (low, high)
    return lower, upper


def design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes, cuts=(), optimize=True,
                     name=None):
    # Solve, then add every check-grid violation as a constraint and solve again
    label = f"{name or f'h{order}'} L={taps} W={width} b={frac}{'' if optimize else ' feasibility'}"
    cuts = list(cuts)
    for _ in range(CUT_ROUNDS):
        result = solve(taps, order, frac, (-(2 ** (width - 1)), 2 ** (width - 1) - 1), design_bound, cuts,
                       optimize=optimize, label=label)
        if result.x is None:
            return None
        coefficients = np.round(result.x[:taps]).astype(int)
        error = magnitude_error(coefficients, frac, order, CHECK_GRID)
        over = error > check_bound
        if not over.any():
            return coefficients, magnitude_error(coefficients, frac, order, DESIGN_GRID).sum(), cuts
        bounds = np.broadcast_to(check_bound, CHECK_GRID.shape)
        cuts.extend(zip(CHECK_GRID[over], bounds[over]))
    notes.append(f"{label}: still violating after {CUT_ROUNDS} cut rounds, taken as infeasible")
    return None


def symmetric(coefficients, order):
    # Mirror the first half and fix the centre tap: zero for odd order, a zero sum for even order
    taps = len(coefficients)
    half = coefficients[: taps // 2]
    centre = 0 if order % 2 else -2 * int(half.sum())
    return np.r_[half, centre, -half[::-1] if order % 2 else half[::-1]].astype(int)


def rounded_width(taps, order, design_bound, check_bound, width_limit, label):
    # Width at which the rounded taps of a continuous design with some slack already meet the bound. The MILP
    # searches only up to a few widths below it.
    for slack in SLACKS:
        relaxed = solve(taps, order, 0, (-np.inf, np.inf), np.asarray(design_bound) * slack, integral=False,
                        label=f"{label} relaxed")
        if relaxed.x is None:
            continue
        for frac in range(width_limit):
            coefficients = symmetric(np.round(relaxed.x[:taps] * 2.0**frac).astype(int), order)
            width = int(np.max(np.abs(coefficients))).bit_length() + 1
            if width > width_limit:
                break
            if (magnitude_error(coefficients, frac, order, CHECK_GRID) <= check_bound).all():
                return width
    return None


def search(order, tap_limit, width_limit, design_bound, check_bound, notes, name=None):
    # Smallest length, then smallest width, then the fraction width with the least error sum.
    # Feasibility is settled with a zero objective first, because proving the error sum optimal is slow.
    name = name or f"h{order}"
    for taps in range(3, tap_limit + 1, 2):
        relaxed = solve(taps, order, 0, (-np.inf, np.inf), design_bound, integral=False, label=f"{name} L={taps}")
        if relaxed.x is None:
            continue
        peak = np.max(np.abs(relaxed.x[:taps]))
        rounded = rounded_width(taps, order, design_bound, check_bound, width_limit, f"{name} L={taps}")
        if rounded is None:
            continue

        for width in range(max(2, rounded - WIDTHS_BELOW), rounded + 1):
            fit = int(np.floor(np.log2((2 ** (width - 1) - 1) / peak)))
            best = None
            for frac in (f for f in (fit, fit - 1) if f >= 0):
                feasible = design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes,
                                            optimize=False, name=name)
                if feasible is None:
                    continue
                found = design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes,
                                         cuts=feasible[2], name=name)
                if found is None:
                    notes.append(f"{name} L={taps} W={width} b={frac}: feasibility solution kept")
                    found = feasible
                if best is None or found[1] < best[3]:
                    best = (taps, width, frac, found[1], found[0])
            if best:
                return best
    return None


# ============================================================================
# Per-configuration design
# ============================================================================

def design_configuration(m, n, kappa_m, coarse, cross):
    notes = []
    start = time.time()
    bound = first_design_bound(m, n)
    first = search(1, FIRST_TAP_LIMITS.get(n, FIRST_TAP_LIMIT), FIRST_WIDTH_LIMIT, bound, bound, notes)
    design = {"m": m, "n": n, "first": first, "second": None, "third": None, "notes": notes,
              "xi_1": first_bound(m, n), "first_limit": bound}
    if first is None:
        return design

    taps, _, frac, _, coefficients = first
    design_bound = second_design_bound(m, n, magnitude_error(coefficients, frac, 1, DESIGN_GRID), kappa_m)
    check_bound = second_design_bound(m, n, magnitude_error(coefficients, frac, 1, CHECK_GRID), kappa_m)
    second = search(2, SECOND_TAP_LIMIT, SECOND_WIDTH_LIMIT, design_bound, check_bound, notes)
    design["second"] = second
    if second is None:
        return design
    filters = ((coarse[4], coarse[2]), (first[4], first[2]), (second[4], second[2]))
    design["figure"] = combined_figure(m, n, *filters)["figure"]

    # h3 reaches no further than h1
    if (m, n) in THIRD_CONFIGURATIONS:
        design["third_bound"] = third_design_bound(m, n)
        third = search(3, taps, THIRD_WIDTH_LIMIT, design["third_bound"], design["third_bound"], notes)
        design["third"] = third
        if third is not None:
            cross_filters = tuple((item[4], item[2]) for item in cross) + ((third[4], third[2]),)
            design["third_figure"] = combined_figure(m, n, *filters, cross_filters)["figure"]
    design["seconds"] = time.time() - start
    return design


def design_job(arguments):
    try:
        return design_configuration(*arguments)
    except DesignError as error:
        return {"m": arguments[0], "n": arguments[1], "error": str(error)}


def design_cross(coarse):
    # hc2 no longer than hc, and g_in and g_out together reaching no further than hc
    design_bounds, check_bounds = cross_design_bounds(DESIGN_GRID), cross_design_bounds(CHECK_GRID)
    notes = []

    def cross(name, order, tap_limit):
        return search(order, tap_limit, CROSS_WIDTH_LIMIT, design_bounds[name], check_bounds[name], notes, name)

    second = cross("hc2", 2, coarse[0])
    gin = cross("gin", 1, CROSS_TAP_LIMIT)
    gout = None if gin is None else cross("gout", 1, min(CROSS_TAP_LIMIT, coarse[0] - gin[0] + 1))
    if second is None or gout is None:
        return None, check_bounds, notes
    return (second, gin, gout), check_bounds, notes


# ============================================================================
# Package writer
# ============================================================================

def case_block(selector, items, indent):
    pad = " " * indent
    lines = [f"{pad}case ({selector})"]
    for key, body in items:
        if isinstance(body, list):
            lines += [f"{pad}  {key}: begin"] + body + [f"{pad}  end"]
        else:
            lines.append(f"{pad}  {f'{key}:':<9}return {body};")
    lines += [f"{pad}  default: return 0;", f"{pad}endcase"]
    return lines


def configuration_function(name, arguments, leaf, indent=4, configurations=CONFIGURATIONS):
    items = []
    for m in sorted({m for m, _ in configurations}):
        inner = [(n, leaf(m, n, indent + 4)) for n in sorted({n for mm, n in configurations if mm == m})]
        items.append((m, case_block("n", inner, indent + 4)))
    return ([f"  function automatic int {name}({arguments});"] + case_block("m", items, indent)
            + ["  endfunction", ""])


def title(text):
    return ["  // " + "=" * 74, f"  // {text}", "  // " + "=" * 74, ""]


def single_filter(prefix, design):
    upper = prefix.upper()
    lines = [f"  localparam int {upper}_TAPS = {design[0]};", f"  localparam int {upper}_FRAC = {design[2]};",
             f"  localparam int {upper}_WIDTH = {design[1]};", "",
             f"  function automatic int {prefix}_coef(input int k);"]
    return lines + case_block("k", list(enumerate(design[4].tolist())), 4) + ["  endfunction", ""]


def per_configuration(prefix, key, designs, configurations):
    by_key = {(d["m"], d["n"]): d for d in designs}
    lines = [f"  localparam int {prefix.upper()}_TAPS_MAX = {max(by_key[c][key][0] for c in configurations)};", ""]
    for field, position in (("taps", 0), ("frac", 2), ("width", 1)):
        lines += configuration_function(f"{prefix}_{field}", "input int m, input int n",
                                        lambda m, n, _, p=position: by_key[(m, n)][key][p],
                                        configurations=configurations)
    lines += configuration_function(
        f"{prefix}_coef", "input int m, input int n, input int k",
        lambda m, n, indent: case_block("k", list(enumerate(by_key[(m, n)][key][4].tolist())), indent + 4),
        configurations=configurations)
    return lines


def stated(bound):
    # Bounds are stated rounded down, so the taps meet the figure given
    return f"{np.floor(bound * 1e4) / 1e4:.4f}"


def comment(text):
    return ["  // " + line for line in textwrap.wrap(text, 100, break_on_hyphens=False)] + [""]


def package_text(coarse, coarse_bound, cross, cross_bounds, designs):
    third_bounds = [f"{stated(d['third_bound'])} at ({d['m']}, {d['n']})" for d in designs
                    if (d["m"], d["n"]) in THIRD_CONFIGURATIONS]
    lines = [
        "// " + "=" * 76,
        "// skw_filter_pkg.sv : generated by scripts/design_filters.py, do not edit by hand",
        "// " + "=" * 76,
        "",
        "package skw_filter_pkg;",
        "",
        "  // Tap k multiplies y[n + (L - 1) / 2 - k], so tap 0 takes the newest sample",
        "",
    ]
    lines += comment(
        "The package holds one coarse filter hc and the fine filters h1 and h2 of every supported pair of m sub-ADCs "
        "and n bits. For the third-order term it adds one second-order coarse set, hc2, g_in and g_out, and h3 of "
        "each pair with n = 14, the only pairs at which the term can be built. h3_taps is 0 elsewhere.")
    lines += comment(
        "h1 and h2 meet the bounds of equations (31) and (33) of \"A High-Precision Time Skew Estimation and "
        "Correction Technique for Time-Interleaved ADCs\" at sigma_tau = 0.01 Ts, eta = 0.98 and beta = 0.88. The "
        "other filters meet bounds derived in the same way, each from its own share of the quantization noise of "
        "the 98th-percentile part. One budget holds these shares, the datapath rounding and the correlation of the "
        "terms.")
    lines += comment(
        f"Shares: h1 {FIRST_SHARE:.2f}, h2 {SECOND_SHARE:.2f}, hc at most {COARSE_SHARE:.2f} (|nu_c(w)| <= "
        f"{stated(coarse_bound)}), and with the term on hc2 {HC2_SHARE:.2f}, g_in {GIN_SHARE:.2f}, g_out "
        f"{GOUT_SHARE:.2f} and h3 {THIRD_SHARE:.2f}. The bounds of hc2, g_in and g_out vary with w, down to "
        f"{stated(cross_bounds['hc2'].min())}, {stated(cross_bounds['gin'].min())} and "
        f"{stated(cross_bounds['gout'].min())}. The bound of h3 is {', '.join(third_bounds[:-1])} and "
        f"{third_bounds[-1]}.")
    lines += [
        "  // The constants are read by the correction units, so lint of the package alone sees them unused",
        "  // verilator lint_off UNUSEDPARAM",
        "",
    ]
    lines += title("Coarse first-derivative filter") + single_filter("hc", coarse)
    lines += title("First-derivative filters") + per_configuration("h1", "first", designs, CONFIGURATIONS)
    lines += title("Second-derivative filters") + per_configuration("h2", "second", designs, CONFIGURATIONS)
    lines += title("Second-order coarse filters")
    for prefix, design in zip(("hc2", "gin", "gout"), cross):
        lines += single_filter(prefix, design)
    lines += title("Third-derivative filters") + per_configuration("h3", "third", designs, THIRD_CONFIGURATIONS)
    lines += ["  // verilator lint_on UNUSEDPARAM", "", "endpackage", ""]
    return "\n".join(lines)


def formatted(text):
    try:
        result = subprocess.run(["verible-verilog-format", "-"], input=text, capture_output=True, text=True)
    except FileNotFoundError:
        sys.exit("FAILED: verible-verilog-format not found, package not written")
    if result.returncode != 0:
        sys.exit(f"FAILED: verible-verilog-format: {result.stderr}")
    return result.stdout


# ============================================================================
# Main
# ============================================================================

def report_filter(name, design, order, bound):
    error = magnitude_error(design[4], design[2], order, CHECK_GRID)
    print(f"{name:<4} L={design[0]} W={design[1]} b={design[2]} worst error {error.max():.5f} "
          f"worst error/bound {np.max(error / bound):.4f} taps {design[4].tolist()}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Design the correction filters and write their package.")
    parser.add_argument("--output", type=Path, default=OUTPUT)
    parser.add_argument("--jobs", type=int, default=1, help="configurations designed at once, one process each")
    arguments = parser.parse_args()
    start = time.time()
    print(f"NumPy {np.__version__}, SciPy {scipy.__version__}")

    try:
        coarse_bound = coarse_design_bound()
        coarse_notes = []
        coarse = search(1, COARSE_TAP_LIMIT, COARSE_WIDTH_LIMIT, coarse_bound, coarse_bound, coarse_notes, "hc")
        if coarse is None:
            sys.exit(f"FAILED: no coarse filter meets {coarse_bound:.5f}")
        cross, cross_bounds, cross_notes = design_cross(coarse)
    except DesignError as error:
        sys.exit(f"FAILED: {error}")
    for note in coarse_notes + cross_notes:
        print(f"WARNING {note}", file=sys.stderr)
    report_filter("hc", coarse, 1, coarse_bound)
    if cross is None:
        sys.exit("FAILED: no second-order coarse set meets its bounds")
    for name, design, order in zip(("hc2", "gin", "gout"), cross, (2, 1, 1)):
        report_filter(name, design, order, cross_bounds[name])
    print(f"coarse filters after {time.time() - start:.1f} s", flush=True)

    kappas = {m: kappa(m) for m in sorted({m for m, _ in CONFIGURATIONS})}
    jobs = [(m, n, kappas[m], coarse, cross) for m, n in CONFIGURATIONS]
    # Workers are spawned, because HiGHS threads of the parent do not survive a fork
    with get_context("spawn").Pool(max(1, arguments.jobs)) as pool:
        designs = []
        for design in pool.imap(design_job, jobs):
            designs.append(design)
            print(f"M={design['m']} N={design['n']} done after {time.time() - start:.1f} s", flush=True)

    failed = False
    columns = " ".join(f"{c:>3}" for c in ("L1", "W1", "b1", "L2", "W2", "b2", "L3", "W3", "b3"))
    print(f"{'M':>3} {'N':>3} {'kappa':>8} {'xi_1':>8} {'h1 limit':>8} {columns} {'off':>6} {'on':>6} {'s':>6}")
    for design in designs:
        m, n = design["m"], design["n"]
        if "error" in design:
            print(f"FAILED: M={m} N={n} {design['error']}", file=sys.stderr)
            failed = True
            continue
        for note in design["notes"]:
            print(f"WARNING M={m} N={n} {note}", file=sys.stderr)
        third_wanted = (m, n) in THIRD_CONFIGURATIONS
        if design["first"] is None or design["second"] is None or (third_wanted and design["third"] is None):
            print(f"FAILED: no filter for M={m} N={n}", file=sys.stderr)
            failed = True
            continue
        figure = design["figure"]
        checked = design["third_figure"] if third_wanted else figure
        if checked > 1.0 and (third_wanted or (m, n) in BUILT_CONFIGURATIONS):
            print(f"FAILED: M={m} N={n} reaches {checked:.3f} of the quantization noise", file=sys.stderr)
            failed = True
        elif checked > 1.0:
            print(f"WARNING M={m} N={n} reaches {checked:.3f} of the quantization noise, not built", file=sys.stderr)
        third = design["third"] or ("-", "-", "-")
        on = f"{design['third_figure']:>6.3f}" if third_wanted else f"{'-':>6}"
        values = design["first"][:3] + design["second"][:3] + third[:3]
        print(f"{m:>3} {n:>3} {kappas[m]:>8.3f} {design['xi_1']:>8.5f} {design['first_limit']:>8.5f} "
              + " ".join(f"{value:>3}" for value in values) + f" {figure:>6.3f} {on} {design['seconds']:>6.1f}")
    if failed:
        sys.exit("FAILED: package not written")

    arguments.output.write_text(formatted(package_text(coarse, coarse_bound, cross, cross_bounds, designs)))
    print(f"wrote {arguments.output} in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()
