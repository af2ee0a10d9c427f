#!/usr/bin/env python3
# ============================================================================
# skw_solver_cases.py : solver and store windows with expected results
# ============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from skw_model_arith import (GAIN_WIDTH, OFFSET_WIDTH, SKEW_WIDTH, STORE_WIDTH, bank_value, clog2, direction,
                             distance, gain_update, in_range, judge_load, offset_update, pseudo_inverse_matrix,
                             saturate, signed_shift, solve_skew, store_value, tau_first, tau_second)

UPDATE_WIDTH        = 24
OFFSET_UPDATE_WIDTH = STORE_WIDTH + 2
GAIN_UPDATE_WIDTH   = STORE_WIDTH + 2
STORE_EXTRA         = 16
RESIDUE_WIDTH       = 32
DIRECTION_WIDTH     = 16
GAP_WIDTH           = 21
NEAR_SHIFT          = 2
STEP_LIMIT          = 15
GEAR_LIMIT          = 15


# ============================================================================
# Solver of the specification, Section 9.3
# ============================================================================
# Expected values come from the transaction model's solver and direction
# product. The same arithmetic is also written out here from the specification
# and must agree. RES is limited to 2^32 - 1.

def solve(correlations, derivative, m, skew_shift, skew_shift_max, gear, reference):
    differences = [correlations[i] - correlations[i - 1] for i in range(m)]
    positive = derivative > 0
    exponent = clog2(derivative) if positive else 0
    base_shift = exponent + clog2(m) + 4 - 24
    step = min(skew_shift + gear, skew_shift_max)
    scaled = [saturate(signed_shift(e, base_shift + step), UPDATE_WIDTH) for e in differences]
    matrix = pseudo_inverse_matrix(m)
    update = [int(sum(matrix[i][j] * scaled[j] for j in range(m))) for i in range(m)]
    residues = [saturate(signed_shift(e, base_shift), RESIDUE_WIDTH) for e in differences]
    residue = min(sum(abs(r) for r in residues), (1 << RESIDUE_WIDTH) - 1)
    short = [saturate(r, DIRECTION_WIDTH) for r in residues]
    gap = sum(abs(a - b) for a, b in zip(short, reference))
    size = sum(abs(a) for a in short)
    assert distance(residues, reference) == (gap, size)

    if positive:
        model = solve_skew(correlations, derivative, m, skew_shift, gear, skew_shift_max)
        assert model["k"] == exponent and model["E"] == scaled and model["v"] == update
        assert model["rho"] == residues
        assert model["res"] == residue
        forward = direction(model["rho"], reference)
        assert forward == sum(a * b for a, b in zip(short, reference))
    else:
        forward = 0

    return {
        "positive": positive,
        "exponent": exponent,
        "residue": residue,
        "direction": forward > 0,
        "update": [saturate(v, UPDATE_WIDTH) for v in update],
        "short": short,
        "gap": gap,
        "size": size,
        "near": gap <= size >> NEAR_SHIFT,
        "clipped": short != residues,
    }


# ============================================================================
# Random windows
# ============================================================================

def random_signed(rng, width):
    return int(rng.integers(-(1 << (width - 1)), 1 << (width - 1), dtype=np.int64))


def random_magnitude(rng, bits):
    if bits <= 0:
        return int(rng.integers(0, 2))
    return (1 << (bits - 1)) + int(rng.integers(0, 1 << (bits - 1), dtype=np.int64))


def random_derivative(rng, width):
    kind = rng.integers(0, 10)
    if kind == 0:
        return -random_magnitude(rng, int(rng.integers(1, width - 1)))
    if kind == 1:
        return 0
    if kind == 2:
        return 1 << int(rng.integers(0, width - 1))
    if kind == 3:
        return (1 << (width - 1)) - 1
    if kind == 4:
        return int(rng.integers(1, 4))
    return random_magnitude(rng, int(rng.integers(8, width)))


def random_correlations(rng, m, width, base_shift, step):
    limit = 1 << (width - 1)
    if rng.integers(0, 8) == 0:
        values = [random_signed(rng, width) for _ in range(m)]
        for i in range(m):
            if rng.integers(0, 6) == 0:
                values[i] = -limit if rng.integers(0, 2) else limit - 1
        return values

    # differences near the scale that E resolves, sometimes past its range
    shift = base_shift + step
    while True:
        spread = min(shift + int(rng.integers(-6, 28)), width - 2 - clog2(m))
        base = random_signed(rng, max(2, width - 2)) if rng.integers(0, 2) else 0
        values = [base]
        for _ in range(m - 1):
            step_value = random_magnitude(rng, max(0, spread - int(rng.integers(0, 6))))
            values.append(values[-1] + (step_value if rng.integers(0, 2) else -step_value))
        if all(-limit <= v < limit for v in values):
            return values


def random_update_vector(rng, m, width, scale):
    sums = [int(rng.normal(0.0, scale)) for _ in range(m)]
    if scale > 0 and rng.integers(0, 10) == 0:
        sums[int(rng.integers(0, m))] += int(rng.choice([-1, 1])) * (1 << (width + 2))
    total = sum(sums)
    return [saturate(m * s - total, width) for s in sums]


def edge_update_vector(rng, m, values):
    # moves entry 0 next to one end of the store's range and the others the
    # opposite way, so the bank rounding and saturation see the ends
    limit = 1 << (STORE_WIDTH - 1)
    if rng.integers(0, 2):
        target = limit - 1 - int(rng.integers(0, 1 << STORE_EXTRA))
    else:
        target = -limit + int(rng.integers(0, 1 << STORE_EXTRA))
    first = target - values[0]
    share, rest = divmod(-first, m - 1)
    return [first] + [share + (1 if i < rest else 0) for i in range(m - 1)]


def random_staged(rng, m):
    limit = 1 << (SKEW_WIDTH - 1)
    kind = rng.integers(0, 4)
    if kind == 0:
        skew = [random_signed(rng, SKEW_WIDTH) for _ in range(m)]
    elif kind == 1:
        # one entry high and the rest low, whose projection leaves the range at M >= 4
        skew = [limit - 1 - int(rng.integers(0, 1 << 10))]
        skew += [-limit + int(rng.integers(0, 1 << 18)) for _ in range(m - 1)]
    else:
        skew = [int(rng.integers(-(1 << 19), 1 << 19)) for _ in range(m)]
    offset = [random_signed(rng, OFFSET_WIDTH) for _ in range(m)]
    gain = [random_signed(rng, GAIN_WIDTH) for _ in range(m)]
    return skew, offset, gain


# ============================================================================
# Distance windows
# ============================================================================
# An anchor window is ready and becomes the reference, up to two windows that
# are not ready follow, and a probe window is then compared with the anchor.
# Both take sh0 >= 0 with e = rho << sh0, so their residue vectors are chosen
# exactly. Circular differences sum to zero, so G comes out odd only when a
# probe entry saturates at 16 bits.

DISTANCE_KINDS = [("pair", delta, clipped) for clipped in (False, True) for delta in (-1, 0, 1)]
DISTANCE_KINDS += [("cleared", 0, False), ("cleared", 0, True)]


def zero_sum_vector(rng, m, clipped):
    limit = 1 << (DIRECTION_WIDTH - 1)
    edges = [limit, -limit - 1, 3 * limit, -3 * limit] if clipped else [limit - 1, -limit]
    while True:
        scale = 1 << int(rng.integers(1, 19 if clipped else 14))
        values = [int(rng.integers(-scale, scale + 1)) for _ in range(m - 1)]
        if rng.integers(0, 2):
            values[int(rng.integers(0, m - 1))] = int(rng.choice(edges))
        values.append(-sum(values))
        rng.shuffle(values)
        if any(saturate(v, DIRECTION_WIDTH) != v for v in values) == clipped:
            return values


def distance_pair(rng, m, delta, clipped):
    limit = 1 << (DIRECTION_WIDTH - 1)
    while True:
        probe = zero_sum_vector(rng, m, clipped)
        short = [saturate(v, DIRECTION_WIDTH) for v in probe]
        gap = (sum(abs(v) for v in short) >> NEAR_SHIFT) + delta
        missing = -sum(short)
        if gap < abs(missing) or (gap - missing) % 2:
            continue

        # the anchor differs from the probe in two entries only
        first, second = (int(i) for i in rng.choice(m, 2, replace=False))
        anchor = list(short)
        anchor[first] += (missing + gap) // 2
        anchor[second] += (missing - gap) // 2
        if all(-limit <= v < limit for v in anchor):
            return anchor, probe


def distance_group(rng, m, kind):
    name, delta, clipped = kind
    if name == "cleared":
        # a reset between a ready window and the probe leaves a zero reference
        probe = zero_sum_vector(rng, m, True) if clipped else [0] * m
        return [{"role": "anchor", "values": zero_sum_vector(rng, m, False)},
                {"role": "probe", "values": probe, "reset": True}]

    # At M = 2 a saturated probe is (32767, -32768) in some order, whose
    # distance to a zero-sum anchor is odd, so only G = Z >> 2 can be drawn.
    if m == 2 and clipped:
        delta = 0
    anchor, probe = distance_pair(rng, m, delta, clipped)
    fillers = [{"role": "filler"} for _ in range(int(rng.integers(0, 3)))]
    return [{"role": "anchor", "values": anchor}] + fillers + [{"role": "probe", "values": probe}]


def vector_correlations(rng, values, shift):
    sums = [int(rng.integers(-(1 << 20), 1 << 20))]
    for value in values[1:]:
        sums.append(sums[-1] + (value << shift))
    return sums


# ============================================================================
# Store and supervisor stand-in
# ============================================================================

def out_of_range(values, updates, width):
    return not in_range([v + u for v, u in zip(values, updates)], width)


def window_cases(m, n, windows, seed):
    rng = np.random.default_rng(seed)
    correlation_width = 2 * n + 18
    derivative_width = 2 * n + 26
    store = {"skew": [0] * m, "offset": [0] * m, "gain": [0] * m}
    snapshot = {key: list(value) for key, value in store.items()}
    reference = [0] * m
    since_ready = 0
    plan = []
    group = 0
    cases = []

    for window in range(windows):
        reset = window > 0 and rng.integers(0, 25) == 0
        if not plan and window > 0 and (group == 0 or rng.integers(0, 6) == 0):
            plan = distance_group(rng, m, DISTANCE_KINDS[group % len(DISTANCE_KINDS)])
            group += 1
        role = plan.pop(0) if plan else {"role": "random"}
        if role["role"] != "random":
            reset = role.get("reset", False)
        forced = {"anchor": True, "filler": False}.get(role["role"])
        if reset:
            store = {"skew": [0] * m, "offset": [0] * m, "gain": [0] * m}
            snapshot = {key: list(value) for key, value in store.items()}
            reference = [0] * m

        skew_shift = int(rng.integers(0, STEP_LIMIT + 1))
        skew_shift_max = int(rng.integers(0, STEP_LIMIT + 1))
        gear = int(rng.integers(0, GEAR_LIMIT + 1))
        if "values" in role:
            shift = int(rng.integers(0, 7))
            derivative = 1 << (20 - clog2(m) + shift)
            correlations = vector_correlations(rng, role["values"], shift)
        else:
            derivative = random_derivative(rng, derivative_width)
            exponent = clog2(derivative) if derivative > 0 else 0
            step = min(skew_shift + gear, skew_shift_max)
            correlations = random_correlations(rng, m, correlation_width, exponent + clog2(m) - 20, step)
        solution = solve(correlations, derivative, m, skew_shift, skew_shift_max, gear, reference)
        if "values" in role:
            assert solution["short"] == [saturate(v, DIRECTION_WIDTH) for v in role["values"]]

        offset_scale = float(rng.choice([0.0, 4.0, 3e4, 3e6, 1e8]))
        gain_scale = float(rng.choice([0.0, 4.0, 3e4, 3e6, 1e8]))
        offset_updates = random_update_vector(rng, m, OFFSET_UPDATE_WIDTH, offset_scale)
        gain_updates = random_update_vector(rng, m, GAIN_UPDATE_WIDTH, gain_scale)
        kind = rng.integers(0, 8)
        if kind < 2:
            log2_length = int(rng.integers(10, 17))
            first_sums = [int(rng.integers(-(1 << 28), 1 << 28)) for _ in range(m)]
            offset_updates = [saturate(d, OFFSET_UPDATE_WIDTH) for d in
                              offset_update(first_sums, m, log2_length, int(rng.integers(1, 16)))]
            second_sums = [int(rng.integers(1 << 30, 1 << 34)) for _ in range(m)]
            gain_updates = [saturate(d, GAIN_UPDATE_WIDTH) for d in
                            gain_update(second_sums, m, log2_length, int(rng.integers(1, 16)))]
        elif kind == 2:
            offset_updates = edge_update_vector(rng, m, store["offset"])
            gain_updates = edge_update_vector(rng, m, store["gain"])

        flags = {
            "skew": out_of_range(store["skew"], solution["update"], SKEW_WIDTH),
            "offset": out_of_range(store["offset"], offset_updates, STORE_WIDTH),
            "gain": out_of_range(store["gain"], gain_updates, STORE_WIDTH),
        }

        load_pending = rng.integers(0, 8) == 0 and forced is not True
        staged = random_staged(rng, m)
        decision = {"valid": True, "rollback": False, "snapshot": False, "saturate": False,
                    "skew": False, "offset": False, "gain": False}
        outcome = {"load_done": False, "load_refused": False, "written": False, "ready": False}

        if load_pending:
            projected, legal = judge_load(staged, m)
            if legal:
                store = {"skew": projected, "offset": [store_value(o) for o in staged[1]],
                         "gain": [store_value(g) for g in staged[2]]}
                snapshot = {key: list(value) for key, value in store.items()}
                outcome["load_done"] = outcome["written"] = True
            else:
                outcome["load_refused"] = True
        elif solution["positive"]:
            # a ready window loads the direction reference whether its update is applied, saturates, is held by
            # the deficit or is overridden by a rollback
            choice = rng.integers(0, 10)
            if choice == 0:
                decision["rollback"] = True
                store = {key: list(value) for key, value in snapshot.items()}
                outcome["written"] = True
                outcome["ready"] = bool(rng.integers(0, 2)) if forced is None else forced
            elif choice == 1:
                outcome["ready"] = bool(rng.integers(0, 2)) if forced is None else forced
            else:
                decision["snapshot"] = rng.integers(0, 4) == 0
                if decision["snapshot"]:
                    snapshot = {key: list(value) for key, value in store.items()}
                wanted = {key: bool(rng.integers(0, 4) != 0) for key in ("skew", "offset", "gain")}
                if forced is not None:
                    wanted["skew"] = forced
                updates = {"skew": solution["update"], "offset": offset_updates, "gain": gain_updates}
                for key in ("skew", "offset", "gain"):
                    if wanted[key] and flags[key]:
                        decision["saturate"] = True
                    elif wanted[key]:
                        decision[key] = True
                        store[key] = [v + u for v, u in zip(store[key], updates[key])]
                        outcome["written"] = True
                outcome["ready"] = wanted["skew"]

        distance_case = {"zero_reference": not any(reference), "held": since_ready > 0 and any(reference)}
        if outcome["ready"]:
            reference = list(solution["short"])
            since_ready = 0
        else:
            since_ready += 1

        cases.append({
            "reset": reset, "load_pending": load_pending, "gear": gear, "skew_shift": skew_shift,
            "skew_shift_max": skew_shift_max, "derivative": derivative, "correlations": correlations,
            "offset_updates": offset_updates, "gain_updates": gain_updates, "staged": staged,
            "decision": decision, "solution": solution, "flags": flags, "outcome": outcome,
            "store": {key: list(value) for key, value in store.items()},
            "snapshot": {key: list(value) for key, value in snapshot.items()},
            "distance": distance_case,
        })
    return cases


# ============================================================================
# Case file
# ============================================================================

def field(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def decision_word(decision):
    order = ("valid", "rollback", "snapshot", "saturate", "skew", "offset", "gain")
    word = 0
    for name in order:
        word = (word << 1) | int(decision[name])
    return word


def write_cases(path, cases, n):
    correlation_width = 2 * n + 18
    derivative_width = 2 * n + 26
    with open(path, "w") as out:
        out.write(f"{len(cases):x} {n:x}\n")
        for case in cases:
            solution, outcome, store, snapshot = case["solution"], case["outcome"], case["store"], case["snapshot"]
            words = [int(case["reset"]), int(case["load_pending"]), case["gear"], case["skew_shift"],
                     case["skew_shift_max"], field(case["derivative"], derivative_width)]
            words += [field(c, correlation_width) for c in case["correlations"]]
            words += [field(d, OFFSET_UPDATE_WIDTH) for d in case["offset_updates"]]
            words += [field(d, GAIN_UPDATE_WIDTH) for d in case["gain_updates"]]
            words += [field(s, SKEW_WIDTH) for s in case["staged"][0]]
            words += [field(s, OFFSET_WIDTH) for s in case["staged"][1]]
            words += [field(s, GAIN_WIDTH) for s in case["staged"][2]]
            words += [decision_word(case["decision"]), int(outcome["ready"])]
            words += [int(solution["positive"]), solution["exponent"], field(solution["residue"], RESIDUE_WIDTH),
                      int(solution["direction"]), field(solution["gap"], GAP_WIDTH), int(solution["near"])]
            words += [field(v, UPDATE_WIDTH) for v in solution["update"]]
            flags = case["flags"]
            words += [(int(flags["gain"]) << 2) | (int(flags["offset"]) << 1) | int(flags["skew"])]
            saturate_event = case["decision"]["saturate"]
            words += [int(saturate_event), int(case["decision"]["rollback"]), int(outcome["load_done"]),
                      int(outcome["load_refused"]), int(outcome["written"])]
            words += [field(t, SKEW_WIDTH) for t in store["skew"]]
            words += [field(int(tau_first(t)), 17) for t in store["skew"]]
            words += [field(int(tau_second(t)), 16) for t in store["skew"]]
            words += [field(o, STORE_WIDTH) for o in store["offset"]]
            words += [field(g, STORE_WIDTH) for g in store["gain"]]
            words += [field(bank_value(o, OFFSET_WIDTH), OFFSET_WIDTH) for o in store["offset"]]
            words += [field(bank_value(g, GAIN_WIDTH), GAIN_WIDTH) for g in store["gain"]]
            words += [field(t, SKEW_WIDTH) for t in snapshot["skew"]]
            words += [field(o, STORE_WIDTH) for o in snapshot["offset"]]
            words += [field(g, STORE_WIDTH) for g in snapshot["gain"]]
            words += [field(bank_value(o, OFFSET_WIDTH), OFFSET_WIDTH) for o in snapshot["offset"]]
            words += [field(bank_value(g, GAIN_WIDTH), GAIN_WIDTH) for g in snapshot["gain"]]
            out.write(" ".join(format(w, "x") if isinstance(w, int) else w for w in words) + "\n")


def round_half_up(value):
    return (int(value) + (1 << (STORE_EXTRA - 1))) >> STORE_EXTRA


def distance_counts(cases):
    counts = {"one below": 0, "at": 0, "one above": 0}
    for case in cases:
        offset = case["solution"]["gap"] - (case["solution"]["size"] >> NEAR_SHIFT)
        name = {-1: "one below", 0: "at", 1: "one above"}.get(offset)
        if name:
            counts[name] += 1
    counts["saturated"] = sum(1 for case in cases if case["solution"]["clipped"])
    counts["zero reference"] = sum(1 for case in cases if case["distance"]["zero_reference"])
    counts["zero vector, zero reference"] = sum(1 for case in cases if case["distance"]["zero_reference"] and
                                                case["solution"]["size"] == 0)
    counts["held reference"] = sum(1 for case in cases if case["distance"]["held"])
    counts["ready"] = sum(1 for case in cases if case["outcome"]["ready"])
    counts["near"] = sum(1 for case in cases if case["solution"]["near"])
    counts["far"] = len(cases) - counts["near"]
    return counts


def main():
    parser = argparse.ArgumentParser(description="solver and store unit test windows")
    parser.add_argument("--m", type=int, required=True)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--windows", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    cases = window_cases(args.m, args.n, args.windows, args.seed)
    write_cases(args.out, cases, args.n)
    saturated = sum(1 for case in cases if any(abs(v) >= (1 << 23) - 1 for v in case["solution"]["update"]))
    held = {key: sum(1 for case in cases if case["flags"][key]) for key in ("offset", "gain")}
    bank_limit = sum(1 for case in cases for key in ("offset", "gain") for v in case["store"][key]
                     if abs(round_half_up(v)) >= 1 << 15)
    print(f"solver cases: {len(cases)} windows, {saturated} with a saturated update entry, "
          f"{held['offset']} and {held['gain']} with an offset or gain candidate out of range, "
          f"{bank_limit} store entries at a bank limit")
    counts = distance_counts(cases)
    print("solver distance cases: " + ", ".join(f"{value} {name}" for name, value in counts.items()))

    # G at and next to Z >> 2 is drawn, not left to chance, so a missing kind is a generator fault
    missing = [name for name, value in counts.items() if value == 0]
    if missing:
        print("FAIL no window with " + ", ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()
