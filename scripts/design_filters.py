#!/usr/bin/env python3
# ============================================================================
# design_filters.py : MILP design of the skew correction filters
# ============================================================================

import argparse
import subprocess
import sys
import time
from multiprocessing import get_context
from pathlib import Path

import numpy as np
from scipy.optimize import Bounds, LinearConstraint, milp

sys.dont_write_bytecode = True
from filter_bounds import (BETA, BUILT_CONFIGURATIONS, COARSE_SHARE, CONFIGURATIONS, FIRST_SHARE, SECOND_SHARE,
                           check_grid, coarse_design_bound, combined_figure, first_bound, first_design_bound, kappa,
                           second_design_bound)

# Design DFT size 800 puts the last point, ceil(beta F / 2), exactly on beta pi (the ceiling is guarded
# against rounding). A power of two puts it just past the band, and h1 then spends a bit on it.
DFT_SIZE = 800
FIRST_TAP_LIMIT = 45
SECOND_TAP_LIMIT = 15
SECOND_WIDTH_LIMIT = 16

FIRST_WIDTH_LIMIT = 16
TIME_LIMIT = 30.0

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

def solve(taps, order, frac, coefficient_bounds, design_bound, cuts=(), integral=True, optimize=True):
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
    cost = np.r_[np.zeros(taps), np.full(points, 1.0 if optimize else 0.0)]
    integrality = np.r_[np.full(taps, 1 if integral else 0), np.zeros(points)]
    return milp(cost, constraints=constraints, bounds=Bounds(lower, upper), integrality=integrality,
                options={"time_limit": TIME_LIMIT})


def design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes, cuts=(), optimize=True):
    # Solve, then add every check-grid violation as a constraint and solve again
    label = f"h{order} L={taps} W={width} b={frac}{'' if optimize else ' feasibility'}"
    cuts = list(cuts)
    for _ in range(CUT_ROUNDS):
        result = solve(taps, order, frac, (-(2 ** (width - 1)), 2 ** (width - 1) - 1), design_bound, cuts,
                       optimize=optimize)
        if result.x is None:
            if result.status == 1:
                notes.append(f"{label}: time limit without a solution")
            return None
        if result.status == 1:
            notes.append(f"{label}: time limit, best solution found is kept")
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


def rounded_width(taps, order, design_bound, check_bound, width_limit):
    # Width at which the rounded taps of a continuous design with some slack already meet the bound. The MILP
    # searches only up to a few widths below it, because it cannot prove the narrower ones infeasible in time.
    for slack in SLACKS:
        relaxed = solve(taps, order, 0, (-np.inf, np.inf), np.asarray(design_bound) * slack, integral=False)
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


def search(order, tap_limit, width_limit, design_bound, check_bound, notes):
    # Smallest length, then smallest width, then the fraction width with the least error sum.
    # Feasibility is settled with a zero objective first, because proving the error sum optimal is slow.
    for taps in range(3, tap_limit + 1, 2):
        relaxed = solve(taps, order, 0, (-np.inf, np.inf), design_bound, integral=False)
        if relaxed.x is None:
            continue
        peak = np.max(np.abs(relaxed.x[:taps]))
        rounded = rounded_width(taps, order, design_bound, check_bound, width_limit)
        if rounded is None:
            continue

        for width in range(max(2, rounded - WIDTHS_BELOW), rounded + 1):
            fit = int(np.floor(np.log2((2 ** (width - 1) - 1) / peak)))
            best = None
            for frac in (f for f in (fit, fit - 1) if f >= 0):
                feasible = design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes,
                                            optimize=False)
                if feasible is None:
                    continue
                found = design_with_cuts(taps, order, width, frac, design_bound, check_bound, notes,
                                         cuts=feasible[2])
                if found is None:
                    notes.append(f"h{order} L={taps} W={width} b={frac}: feasibility solution kept")
                    found = feasible
                if best is None or found[1] < best[3]:
                    best = (taps, width, frac, found[1], found[0])
            if best:
                return best
    return None


# ============================================================================
# Per-configuration design
# ============================================================================

def design_configuration(m, n, kappa_m):
    notes = []
    start = time.time()
    bound = first_design_bound(m, n)
    first = search(1, FIRST_TAP_LIMIT, FIRST_WIDTH_LIMIT, bound, bound, notes)
    if first is None:
        return {"m": m, "n": n, "first": None, "second": None, "notes": notes}

    taps, _, frac, _, coefficients = first
    design_bound = second_design_bound(m, n, magnitude_error(coefficients, frac, 1, DESIGN_GRID), kappa_m)
    check_bound = second_design_bound(m, n, magnitude_error(coefficients, frac, 1, CHECK_GRID), kappa_m)
    second = search(2, SECOND_TAP_LIMIT, SECOND_WIDTH_LIMIT, design_bound, check_bound, notes)
    return {"m": m, "n": n, "first": first, "second": second, "notes": notes, "seconds": time.time() - start,
            "xi_1": first_bound(m, n), "first_limit": bound}


def design_job(arguments):
    return design_configuration(*arguments)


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


def configuration_function(name, arguments, leaf, indent=4):
    items = []
    for m in sorted({m for m, _ in CONFIGURATIONS}):
        inner = [(n, leaf(m, n, indent + 4)) for n in sorted({n for mm, n in CONFIGURATIONS if mm == m})]
        items.append((m, case_block("n", inner, indent + 4)))
    return ([f"  function automatic int {name}({arguments});"] + case_block("m", items, indent)
            + ["  endfunction", ""])


def package_text(coarse, coarse_bound, designs):
    by_key = {(d["m"], d["n"]): d for d in designs}
    stated_bound = np.floor(coarse_bound * 1e4) / 1e4
    lines = [
        "// " + "=" * 76,
        "// skw_filter_pkg.sv : generated by scripts/design_filters.py, do not edit by hand",
        "// " + "=" * 76,
        "",
        "package skw_filter_pkg;",
        "",
        "  // Tap k multiplies y[n + (L - 1) / 2 - k], so tap 0 takes the newest sample",
        "",
        "  // Fine filters meet the bounds of equations (31) and (33) of \"A High-Precision Time Skew",
        "  // Estimation and Correction Technique for Time-Interleaved ADCs\" at sigma_tau = 0.01 Ts,",
        "  // eta = 0.98 and beta = 0.88, for every supported pair of m sub-ADCs and n bits",
        "",
        "  // One noise budget holds the coarse residual of its equation (50), both fine errors and the datapath",
        "  // rounding under the quantization noise of the 98th-percentile part. Of that noise h1 takes "
        f"{FIRST_SHARE:.2f},",
        f"  // h2 {SECOND_SHARE:.2f} and the coarse filter at most {COARSE_SHARE:.2f}, which gives |nu_c(w)| <= "
        f"{stated_bound:.4f}",
        "",
        "  // The constants are read by the correction units, so lint of the package alone sees them unused",
        "  // verilator lint_off UNUSEDPARAM",
        "",
        "  // " + "=" * 74,
        "  // Coarse first-derivative filter",
        "  // " + "=" * 74,
        "",
        f"  localparam int HC_TAPS = {coarse[0]};",
        f"  localparam int HC_FRAC = {coarse[2]};",
        f"  localparam int HC_WIDTH = {coarse[1]};",
        "",
        "  function automatic int hc_coef(input int k);",
    ]
    lines += case_block("k", list(enumerate(coarse[4].tolist())), 4)
    lines += ["  endfunction", ""]

    for order, key in ((1, "first"), (2, "second")):
        title = "First" if order == 1 else "Second"
        prefix = f"h{order}"
        lines += ["  // " + "=" * 74, f"  // {title}-derivative filters", "  // " + "=" * 74, ""]
        lines.append(f"  localparam int H{order}_TAPS_MAX = {max(d[key][0] for d in designs)};")
        lines.append("")
        for field, position in (("taps", 0), ("frac", 2), ("width", 1)):
            lines += configuration_function(f"{prefix}_{field}", "input int m, input int n",
                                            lambda m, n, _, p=position: by_key[(m, n)][key][p])
        lines += configuration_function(
            f"{prefix}_coef", "input int m, input int n, input int k",
            lambda m, n, indent: case_block("k", list(enumerate(by_key[(m, n)][key][4].tolist())),
                                            indent + 4))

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

def main():
    parser = argparse.ArgumentParser(description="Design the correction filters and write their package.")
    parser.add_argument("--output", type=Path, default=OUTPUT)
    parser.add_argument("--jobs", type=int, default=1, help="configurations designed at once, one process each")
    arguments = parser.parse_args()
    start = time.time()

    coarse_bound = coarse_design_bound()
    coarse_notes = []
    coarse = search(1, COARSE_TAP_LIMIT, COARSE_WIDTH_LIMIT, coarse_bound, coarse_bound, coarse_notes)
    for note in coarse_notes:
        print(f"WARNING hc {note}", file=sys.stderr)
    if coarse is None:
        sys.exit(f"FAILED: no coarse filter meets {coarse_bound:.5f}")
    error = magnitude_error(coarse[4], coarse[2], 1, CHECK_GRID).max()
    print(f"hc L={coarse[0]} W={coarse[1]} b={coarse[2]} worst error {error:.5f} bound {coarse_bound:.5f} "
          f"taps {coarse[4].tolist()} after {time.time() - start:.1f} s", flush=True)

    kappas = {m: kappa(m) for m in sorted({m for m, _ in CONFIGURATIONS})}
    jobs = [(m, n, kappas[m]) for m, n in CONFIGURATIONS]
    # Workers are spawned, because HiGHS threads of the parent do not survive a fork
    with get_context("spawn").Pool(max(1, arguments.jobs)) as pool:
        designs = []
        for design in pool.imap(design_job, jobs):
            designs.append(design)
            print(f"M={design['m']} N={design['n']} done after {time.time() - start:.1f} s", flush=True)

    failed = False
    columns = " ".join(f"{c:>3}" for c in ("L1", "W1", "b1", "L2", "W2", "b2"))
    print(f"{'M':>3} {'N':>3} {'kappa':>8} {'xi_1':>8} {'h1 limit':>8} {columns} {'total':>6} {'s':>6}")
    for design in designs:
        m, n = design["m"], design["n"]
        for note in design["notes"]:
            print(f"WARNING M={m} N={n} {note}", file=sys.stderr)
        if design["first"] is None or design["second"] is None:
            print(f"FAILED: no filter for M={m} N={n}", file=sys.stderr)
            failed = True
            continue
        first, second = design["first"], design["second"]
        total = combined_figure(m, n, (coarse[4], coarse[2]), (first[4], first[2]), (second[4], second[2]))["figure"]
        if total > 1.0 and (m, n) in BUILT_CONFIGURATIONS:
            print(f"FAILED: M={m} N={n} reaches {total:.3f} of the quantization noise", file=sys.stderr)
            failed = True
        elif total > 1.0:
            print(f"WARNING M={m} N={n} reaches {total:.3f} of the quantization noise, not built", file=sys.stderr)
        print(f"{m:>3} {n:>3} {kappas[m]:>8.3f} {design['xi_1']:>8.5f} {design['first_limit']:>8.5f} "
              f"{first[0]:>3} {first[1]:>3} {first[2]:>3} {second[0]:>3} {second[1]:>3} {second[2]:>3} "
              f"{total:>6.3f} {design['seconds']:>6.1f}")
    if failed:
        sys.exit("FAILED: package not written")

    arguments.output.write_text(formatted(package_text(coarse, coarse_bound, designs)))
    print(f"wrote {arguments.output} in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()
