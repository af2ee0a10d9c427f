# ============================================================================
# host_load_edges.py : host loads at the edges of the coefficient formats
# ============================================================================

from fractions import Fraction

from skw_model_filters import third_order_default
from stimulus import STATUS_BITS, Scenario, Tone, loop_clocks

SKEW_LIMIT  = 1 << 21
FIELD_TOP   = (1 << 15) - 1
FIELD_FLOOR = -(1 << 15)
INNER       = 1 << 14
TAU3_FACTOR = 43691

# Skew magnitudes at the rounding points of the bank terms, each loaded with both signs. tau1 rounds half up at 32,
# tau2 reaches 1 at 8192 and 2 at 14189, tau3 reaches one LSB at 47060, its product lies just off a half at 1760180,
# and tau1 and tau2 reach 2^15 at 2097120 and 2097136.
PROBES = (1, 31, 32, 33, 8191, 8192, 14188, 14189, 47059, 47060, 1 << 20, 1760180, 2097119, 2097120, 2097135, 2097136)

ACTIVE   = ("ACT_SKEW", "ACT_SKEW2", "ACT_OFS", "ACT_GAIN")
SNAPSHOT = ("SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN")
STAGED   = ("STAGE_SKEW", "STAGE_OFS", "STAGE_GAIN")
STATUS   = ("STATUS", "REFUSED_CNT", "STATE")

LOAD_DONE    = 1 << STATUS_BITS["LOAD_DONE"]
LOAD_REFUSED = 1 << STATUS_BITS["LOAD_REFUSED"]


# ============================================================================
# Load rules and bank terms
# ============================================================================

def round_half_up(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def bank_terms(tau):
    """tau2 and tau3 of a store value as the bank holds them."""
    tau1 = round_half_up(tau, 6)
    tau2 = round_half_up(tau * tau, 27)
    tau3 = round_half_up(tau1 * tau2 * TAU3_FACTOR, 30)

    # tau2 is tau^2/2 at 22 fraction bits, rounded once. tau3 is tau^3/6 at 27 fraction bits formed from the
    # rounded tau1 and tau2, which leaves it up to 2 LSB from the exact value.
    if abs(tau2 - Fraction(tau * tau, 1 << 27)) > Fraction(1, 2) or abs(tau3 - Fraction(tau**3, 6 << 45)) > 2:
        raise ValueError(f"bank terms of {tau} stray from tau^2/2 and tau^3/6")
    return tau2, tau3


def project(staged, m):
    total = sum(staged)
    quotient = total >> (m.bit_length() - 1)
    remainder = total - quotient * m
    return [value - quotient - (1 if index < remainder else 0) for index, value in enumerate(staged)]


def accepted(skew, offset, gain, m):
    inside = all(-SKEW_LIMIT <= value < SKEW_LIMIT for value in project(skew, m))
    return inside and all(-m * INNER <= sum(values) < m * INNER for values in (offset, gain))


def padded(head, m):
    return list(head[:m]) + [0] * (m - min(len(head), m))


# ============================================================================
# Loads
# ============================================================================

def projection_edge(m):
    """Largest first entry that projects inside the store with every other entry at the bottom of its field."""
    rest = [-SKEW_LIMIT] * (m - 1)
    low, high = -SKEW_LIMIT, SKEW_LIMIT - 1
    while low < high:
        middle = (low + high + 1) // 2
        if max(project([middle] + rest, m)) < SKEW_LIMIT:
            low = middle
        else:
            high = middle - 1
    inside = [low] + rest

    # At M = 2 the first entry already sits at the top of its field, and the same words in the other order
    # project one LSB past the store, because the remainder goes to entry 0.
    outside = [low + 1] + rest if low + 1 < SKEW_LIMIT else inside[::-1]
    return inside, outside


def edge_loads(m):
    """(name, staged skews, offsets, gains, accepted) in window order."""
    loads = []
    top = [SKEW_LIMIT - 1, -(SKEW_LIMIT - 1)] if m == 2 else [SKEW_LIMIT - 1, -SKEW_LIMIT, 1]
    loads.append(("field extremes", padded(top, m), padded([FIELD_TOP, FIELD_FLOOR, 1, -1], m),
                  padded([FIELD_FLOOR, FIELD_TOP, -1, 1], m), True))

    pairs = m // 2
    for first in range(0, len(PROBES), pairs):
        skew = []
        for magnitude in PROBES[first:first + pairs]:
            skew += [magnitude, -magnitude]
        loads.append((f"rounding points {first // pairs}", padded(skew, m), [1, -1] * pairs, [-1, 1] * pairs, True))

    # offsets just under the top of the inner half and gains at its bottom, both limits being the sum's
    inside, outside = projection_edge(m)
    offset = [FIELD_TOP, 0] + [INNER] * (m - 2)
    gain = [FIELD_FLOOR, 0] + [-INNER] * (m - 2)
    loads.append(("projection edge", inside, offset, gain, True))
    loads.append(("one LSB past the projection edge", outside, [0] * m, [0] * m, False))
    loads.append(("zero", [0] * m, [0] * m, [0] * m, True))

    for name, skew, offset, gain, taken in loads:
        if accepted(skew, offset, gain, m) != taken:
            raise ValueError(f"load {name} is {'refused' if taken else 'accepted'} by the load rules")
    return loads


def bank_words(skew, offset, gain, third_order):
    terms = [bank_terms(tau) for tau in skew]
    words = {"ACT_SKEW": skew, "ACT_SKEW2": [tau2 for tau2, _ in terms], "ACT_OFS": offset, "ACT_GAIN": gain,
             "SNAP_SKEW": skew, "SNAP_OFS": offset, "SNAP_GAIN": gain}
    if third_order:
        words["ACT_SKEW3"] = [tau3 for _, tau3 in terms]
    return words


# ============================================================================
# Case
# ============================================================================

def build(m, n, seed):
    loads = edge_loads(m)
    third_order = third_order_default(n)
    scenario = Scenario(m, n, seed, clocks=loop_clocks(len(loads)))
    scenario.play(Tone(0.3917, amplitude=0.85, phase=0.2))
    scenario.configure(log2_l=10, intervention=True, loops=True)
    plan = scenario.windows()[:len(loads)]
    if len(plan) < len(loads):
        raise ValueError(f"{len(plan)} windows in the run for {len(loads)} loads")
    arrays = ACTIVE[:2] + (("ACT_SKEW3",) if third_order else ()) + ACTIVE[2:] + SNAPSHOT

    bank = bank_words([0] * m, [0] * m, [0] * m, third_order)
    refused = 0
    for number, (window, (name, skew, offset, gain, taken)) in enumerate(zip(plan, loads)):
        decision = scenario.frame_clock(window["decision"])
        swap = scenario.frame_clock(window["swap"])
        following = scenario.frame_clock(plan[number + 1]["swap"]) - 1 if number + 1 < len(plan) else scenario.clocks

        # stage the load and read the staging back before the decision
        first_op = len(scenario.ops)
        command = scenario.host_load(clock=scenario.frame_clock(window["start"] + 100), skew=skew, offset=offset,
                                     gain=gain)
        scenario.read_coefficients(names=STAGED)
        if any(op["slverr"] for op in scenario.ops[first_op:]):
            raise ValueError(f"load {name}: a staging access answers PSLVERR")
        if scenario.ops[-1]["end"] >= decision:
            raise ValueError(f"load {name}: staging ends in clock {scenario.ops[-1]['end']}, decision {decision}")
        staging = {"from": command["end"], "to": scenario.ops[-1]["end"]}
        for register, values in zip(STAGED, (skew, offset, gain)):
            scenario.expect_property("words", f"{name}: {register}", register=register, words=values,
                                     what="staged values", **staging)

        # every coefficient register after the swap
        if taken:
            bank = bank_words(project(skew, m), offset, gain, third_order)
        else:
            refused += 1
        scenario.read_window(window, names=arrays, status=STATUS)
        scenario.clear_status("LOAD_DONE", "LOAD_REFUSED")
        if scenario.ops[-1]["end"] >= following:
            raise ValueError(f"load {name}: reads end in clock {scenario.ops[-1]['end']}, after the next swap")
        span = {"from": swap, "to": following}
        what = "values of the load" if taken else "values of the load before, the refused load changing nothing"
        for register in arrays:
            scenario.expect_property("words", f"{name}: {register}", register=register, words=bank[register],
                                     what=what, **span)
        scenario.expect_property("field", f"{name}: {'LOAD_DONE' if taken else 'LOAD_REFUSED'}", register="STATUS",
                                 mask=LOAD_DONE | LOAD_REFUSED, value=LOAD_DONE if taken else LOAD_REFUSED, **span)
        scenario.expect_property("counter", f"{name}: REFUSED_CNT", register="REFUSED_CNT", min=refused,
                                 max=refused, **span)

    scenario.expect.update(loads=[load[0] for load in loads], refused_loads=refused, third_order=third_order)
    return scenario
