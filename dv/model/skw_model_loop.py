# ============================================================================
# skw_model_loop.py : window-level estimation, supervisor and decisions
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from skw_model_arith import (GAIN_WIDTH, OFFSET_WIDTH, SKEW_WIDTH, STORE_WIDTH, bank_value, clog2, direction, distance,
                             gain_update, in_range, judge_load, leading_one, mitchell, offset_update, power_exponent,
                             round_shift, skew_residue, solve_skew, store_norm, store_value)

CAUSE_BAD_FRAME  = 1 << 0
CAUSE_ROTATION   = 1 << 1
CAUSE_LOW_POWER  = 1 << 2
CAUSE_CLIP       = 1 << 3
CAUSE_STUCK      = 1 << 4
CAUSE_DERIVATIVE = 1 << 5
FIELD_MASK       = 0x3F
WORD_MASK        = 0xFFFFFFFF

RATES       = 3
MISS_MAX    = 15
REF_FRAC    = 15
GUARD_SCALE = 8
PREC_SHIFT  = 4
KREF_FORGET = 16
JUMP_SHIFT  = 2
NEAR_SHIFT  = 2
LOOP_JUMP_SHIFT = 3
DIRECTED_DEFICIT = 2
LOOPS       = ("skew", "offset", "gain")
WIDTHS      = {"skew": SKEW_WIDTH, "offset": STORE_WIDTH, "gain": STORE_WIDTH}
HOLD_BITS   = {"skew": 1 << 6, "offset": 1 << 7, "gain": 1 << 8}


# ============================================================================
# Window measurement
# ============================================================================

@dataclass
class Measurement:
    correlations: list
    derivative:   int
    first_sums:   list
    second_sums:  list
    clip_count:   int
    stuck:        bool
    bad:          bool
    rotation:     bool


def measure(path, capture, start, length, rotation_fault):
    m = path.m
    first, last = start * m, (start + length) * m
    output = path.r[first:last + 1]
    tags = capture.tag[first:last]

    # pairs broken by a skip
    positions = np.arange(first, last) % m
    next_frames = np.arange(first, last) // m + 1
    unbroken = ~((positions == m - 1) & capture.skip[next_frames])

    products = mitchell(output[:-1], output[1:])
    correlations = np.zeros(m, dtype=np.int64)
    np.add.at(correlations, tags[unbroken], products[unbroken])

    derivative_pairs = unbroken & (tags == 0)
    derivative = int(leading_one(output[1:][derivative_pairs], path.yd[first:last][derivative_pairs]).sum())

    rounded = round_shift(path.y[first:last], 4)
    first_sums = np.zeros(m, dtype=np.int64)
    second_sums = np.zeros(m, dtype=np.int64)
    np.add.at(first_sums, tags, rounded)
    np.add.at(second_sums, tags, rounded * rounded)

    frames = slice(start, start + length)
    unresolved = -(-path.n // m)
    lane_words = capture.raw[frames] >> unresolved
    delivered = capture.valid[frames]
    stuck = bool(np.any(np.all(delivered, axis=0) & np.all(lane_words == lane_words[:1], axis=0)))

    return Measurement(
        correlations=[int(c) for c in correlations], derivative=derivative,
        first_sums=[int(s) for s in first_sums], second_sums=[int(s) for s in second_sums],
        clip_count=int(capture.clip[first:last].sum()), stuck=stuck,
        bad=bool(capture.bad[start:start + length + 1].any()), rotation=rotation_fault)


# ============================================================================
# Coefficient store and supervisor state
# ============================================================================

@dataclass
class Coefficients:
    skew:   list
    offset: list
    gain:   list

    @classmethod
    def zero(cls, m):
        return cls([0] * m, [0] * m, [0] * m)

    def copy(self):
        return Coefficients(list(self.skew), list(self.offset), list(self.gain))

    def bank(self):
        # the values a bank takes from a store whose offsets and gains carry extra fraction bits
        return Coefficients(list(self.skew), [bank_value(o, OFFSET_WIDTH) for o in self.offset],
                            [bank_value(g, GAIN_WIDTH) for g in self.gain])


@dataclass
class Supervisor:
    reference:        int = 0
    valid:            bool = False
    good_run:         int = 0
    growth_run:       int = 0
    rise_run:         int = 0
    gear_run:         int = 0
    gear:             int = 0
    saturation_run:   int = 0
    snapshot_residue: int = 0
    guard:            bool = False
    guard_count:      int = 0
    precision:        int = 0
    precision_valid:  bool = False
    kref:             int = 0
    kref_count:       int = 0
    saved_gear:       int = 0
    saved_valid:      bool = False
    last_vector:      list = None
    last_valid:       bool = False
    loop_precision:   list = field(default_factory=lambda: [None, None])
    loop_signs:       list = field(default_factory=lambda: [None, None])


@dataclass
class Decision:
    window:       int
    frame:        int
    causes:       int
    accepted:     bool
    measurement:  Measurement
    solution:     dict
    power:        int
    action:       str
    holds:        int = 0
    norms:        tuple = None
    applied:      bool = False
    events:       list = field(default_factory=list)
    changed:      bool = False
    written:      bool = False
    snapshot:     bool = False
    store:        Coefficients = None
    bank:         Coefficients = None
    snapshot_values: Coefficients = None
    gear:         int = 0
    load:         dict = None
    updates:      dict = None
    restart:      bool = False
    step_change:  bool = False
    deficit:      bool = False


# ============================================================================
# Decision at the decision frame
# ============================================================================

class Loop:
    def __init__(self, m):
        self.m = m
        self.store = Coefficients.zero(m)
        self.snapshot = Coefficients.zero(m)
        self.supervisor = Supervisor()
        self.history = [None] * RATES
        self.misses = [0] * RATES

    def causes(self, settings, measurement, solution, power):
        causes = 0
        if measurement.bad:
            causes |= CAUSE_BAD_FRAME
        if measurement.rotation:
            causes |= CAUSE_ROTATION
        if power < settings.power_min:
            causes |= CAUSE_LOW_POWER
        if measurement.clip_count > settings.clip_max:
            causes |= CAUSE_CLIP
        if measurement.stuck:
            causes |= CAUSE_STUCK
        exponent = solution["k"]
        if exponent is None or exponent < settings.dexp_min or exponent > settings.dexp_max:
            causes |= CAUSE_DERIVATIVE
        return causes

    # ------------------------------------------------------------------------
    # Agreement check
    # ------------------------------------------------------------------------

    def left_out(self, settings, rate):
        # a rate that the input starves, whatever its entry holds
        return settings.hold_limit != 0 and self.misses[rate] >= settings.hold_limit

    def agreement(self, settings, rate, norms):
        if not settings.intervention:
            return [True] * len(norms)
        others = [r for r in range(RATES) if r != rate and not self.left_out(settings, r)]
        if any(self.history[r] is None for r in others):
            return [False] * len(norms)
        return [all(value <= self.history[r][loop] << settings.agree_shift for r in others)
                for loop, value in enumerate(norms)]

    def count_miss(self, rate, accepted):
        # only reset clears the counts, since the input, not the loop, starves a rate
        self.misses[rate] = 0 if accepted else min(self.misses[rate] + 1, MISS_MAX)

    def clear_history(self):
        self.history = [None] * RATES

    # ------------------------------------------------------------------------
    # Residue watch of an applied window
    # ------------------------------------------------------------------------

    def watch(self, settings, residue, vector, previous, directed, restart):
        state = self.supervisor
        guarded = state.guard
        snapshot, rollback, climb = self.residue_steps(settings, residue, vector, previous, directed, restart)

        # a window that does not climb counts toward the end of a guard that was on before it
        if guarded and state.guard:
            state.guard_count += not climb
            if state.guard_count >= GUARD_SCALE << settings.ref_shift:
                state.guard, state.guard_count = False, 0
        return snapshot, rollback

    def residue_steps(self, settings, residue, vector, previous, directed, restart):
        state = self.supervisor
        scaled = residue << REF_FRAC
        if not state.valid:
            state.reference, state.valid = scaled, True
            return False, False, False
        reference = state.reference

        # a window that restores the saved gear restarts REF as a jump does, unless it is a growth window
        jump = scaled > reference << settings.growth_shift
        positive = previous is not None and direction(vector, previous) > 0
        growth = jump and directed
        if (restart or jump) and not growth:
            state.reference = scaled
            state.good_run = state.growth_run = state.rise_run = 0
            return False, False, False

        # a climb window completes no good run, and a steep one counts toward a rollback
        climb = scaled > reference + (reference >> 3) and positive
        rise = climb and scaled > reference + (reference >> 1)
        snapshot = rollback = False
        good = scaled <= reference << 1 and not climb

        # after a rollback REF must come down to twice the residue held with the snapshot
        if state.guard:
            good = good and reference <= state.snapshot_residue << (REF_FRAC + 1)
        state.good_run = state.good_run + 1 if good else 0
        if state.good_run >= settings.snap_run:
            snapshot, state.good_run = True, 0
            state.snapshot_residue = min((reference + (1 << REF_FRAC) - 1) >> REF_FRAC, WORD_MASK)
            state.guard, state.guard_count = False, 0

        state.growth_run = state.growth_run + 1 if growth else 0
        state.rise_run = state.rise_run + 1 if rise else 0
        if state.growth_run >= settings.roll_run or state.rise_run >= settings.roll_run << 1:
            rollback, state.growth_run, state.rise_run = True, 0, 0

        # each gear needs twice the counted windows of the one below
        if not growth and scaled >= reference:
            state.gear_run += 1
            if state.gear_run >= settings.gear_run << state.gear:
                state.gear_run = 0
                if settings.skew_shift + state.gear < settings.skew_shift_max:
                    state.gear += 1

        # rounded toward the residue, so a steady residue is reached exactly
        rounding = (1 << settings.ref_shift) - 1 if scaled > reference else 0
        state.reference = reference + ((scaled - reference + rounding) >> settings.ref_shift)
        return snapshot, rollback, climb

    def precision_steps(self, settings, residue, vector, k):
        """Skew precision watch of a ready window: (hold, directed, restart, previous vector)."""
        state = self.supervisor
        previous = state.last_vector if state.last_valid else None
        state.last_vector, state.last_valid = list(vector), True
        scaled = residue << REF_FRAC
        if not state.precision_valid:
            state.precision, state.precision_valid = scaled, True
            state.kref, state.kref_count = k, 0
            return False, False, False, previous

        # deficit of the window against the precision reached and the best observability seen
        level = (state.precision + (1 << REF_FRAC) - 1) >> REF_FRAC
        deficit = max(0, clog2(residue) - clog2(level) - JUMP_SHIFT) + max(0, state.kref - k - 1)

        # directed: same way as the last ready window; confirmed: also within the precision or a quarter of itself
        directed = previous is not None and direction(vector, previous) > 0 and k >= state.kref - 1
        near = False
        if previous is not None:
            gap, size = distance(vector, previous)
            near = gap <= level << NEAR_SHIFT or gap <= size >> NEAR_SHIFT
        confirmed = directed and near
        steady = scaled >= state.precision

        # PREC falls by half its distance, and rises by a sixteenth of itself only while no gear is saved
        if scaled < state.precision:
            state.precision -= (state.precision - scaled) >> 1
        elif not state.saved_valid:
            state.precision = min(scaled, state.precision + (state.precision >> PREC_SHIFT))

        # KREF is forgotten by one every KREF_FORGET ready windows below it
        if k >= state.kref:
            state.kref, state.kref_count = k, 0
        else:
            state.kref_count += 1
            if state.kref_count >= KREF_FORGET:
                state.kref, state.kref_count = state.kref - 1, 0

        # a directed window is applied at the gear in effect only before any hold and near the precision
        hold = deficit > 0 and not confirmed and (not directed or state.saved_valid or deficit > DIRECTED_DEFICIT)
        restart = False
        if hold:
            if not state.saved_valid:
                state.saved_gear, state.saved_valid = state.gear, True
            elif not directed:
                limit = settings.skew_shift_max - settings.skew_shift
                state.gear = max(state.gear, min(2 * (deficit + JUMP_SHIFT), limit))
                state.gear_run = 0
        elif confirmed and state.saved_valid and (deficit > 0 or steady):
            state.gear, state.gear_run, state.saved_valid = state.saved_gear, 0, False
            state.precision = scaled
            state.kref, state.kref_count = k, 0
            restart = True
        return hold, directed, restart, previous

    def loop_precision_steps(self, settings, index, norm, update, others):
        """Precision watch of the offset (index 0) or gain (index 1) loop: True holds the loop."""
        state = self.supervisor
        signs = [(v > 0) - (v < 0) for v in update]
        previous, state.loop_signs[index] = state.loop_signs[index], signs
        value = max(norm, 1)
        scaled = value << REF_FRAC
        level = state.loop_precision[index]
        if level is None:
            state.loop_precision[index] = scaled
            return False
        deficit = clog2(value) - clog2((level + (1 << REF_FRAC) - 1) >> REF_FRAC) - LOOP_JUMP_SHIFT
        shift = settings.agree_shift
        confirmed = (len(others) == RATES - 1 and previous is not None
                     and all(entry is not None and entry[1 + index] >> shift <= value <= entry[1 + index] << shift
                             for entry in others)
                     and sum(a * b for a, b in zip(signs, previous)) > 0)
        level = scaled if scaled < level else min(scaled, level + (level >> PREC_SHIFT))
        state.loop_precision[index] = level
        return deficit > 0 and not confirmed

    def restart_supervisor(self, rollback):
        state = self.supervisor
        state.valid = False
        state.good_run = state.growth_run = state.rise_run = state.gear_run = state.gear = 0
        state.saturation_run = 0
        state.guard, state.guard_count = rollback, 0
        state.precision_valid = state.saved_valid = state.last_valid = False
        state.loop_precision, state.loop_signs = [None, None], [None, None]
        if not rollback:
            state.snapshot_residue = 0
        self.clear_history()

    # ------------------------------------------------------------------------
    # Decision order
    # ------------------------------------------------------------------------

    def decide(self, window, frame, settings, measurement, load_pending, staged, restart=False, step_change=False):
        m = self.m
        state = self.supervisor
        if restart:
            self.clear_history()
        if step_change:
            state.gear = state.gear_run = 0
            state.saved_valid = False

        solution = solve_skew(measurement.correlations, measurement.derivative, m, settings.skew_shift, state.gear,
                              settings.skew_shift_max)
        power = power_exponent(measurement.second_sums, m, settings.log2_length)
        causes = self.causes(settings, measurement, solution, power)
        accepted = causes == 0
        decision = Decision(window=window, frame=frame, causes=causes, accepted=accepted, measurement=measurement,
                            solution=solution, power=power, action="none", restart=restart,
                            step_change=step_change)
        decision.events.append("WIN_DONE")
        if not accepted:
            decision.events.append("WIN_REJECT")

        # candidate updates of the three stores, every loop stepped with the solver's gear
        offsets = offset_update(measurement.first_sums, m, settings.log2_length, settings.offset_shift, state.gear)
        gains = gain_update(measurement.second_sums, m, settings.log2_length, settings.gain_shift, state.gear)
        candidates = {
            "skew":   [t + v for t, v in zip(self.store.skew, solution["v"])] if solution["v"] else None,
            "offset": [o + d for o, d in zip(self.store.offset, offsets)],
            "gain":   [g + d for g, d in zip(self.store.gain, gains)],
        }
        decision.updates = {"skew": solution["v"], "offset": offsets, "gain": gains}

        # agreement, read before this window writes its own entry
        agree = [True] * len(LOOPS)
        others = [self.history[r] for r in range(RATES) if r != window % RATES and not self.left_out(settings, r)]
        if accepted:
            norms = (solution["res"], store_norm(offsets), store_norm(gains))
            agree = self.agreement(settings, window % RATES, norms)
            if settings.intervention:
                for index, update in enumerate((offsets, gains)):
                    if self.loop_precision_steps(settings, index, norms[1 + index], update, others):
                        agree[1 + index] = False
            decision.norms = norms
            decision.holds = sum(HOLD_BITS[loop] for loop, agrees in zip(LOOPS, agree) if not agrees)
            self.history[window % RATES] = norms
        self.count_miss(window % RATES, accepted)

        before = self.store.copy()
        snapshot = rollback = False
        ready = accepted and not load_pending and not settings.freeze and bool(settings.skew_enable) and agree[0]
        fits = in_range(candidates["skew"], SKEW_WIDTH) if candidates["skew"] else False
        watched = False
        if ready:
            hold, directed, restart, previous = self.precision_steps(settings, solution["res"], solution["rho"],
                                                                     solution["k"])
            if hold:
                # every loop holds, and the residue watch still sees the window
                ready = False
                agree = [False] * len(LOOPS)
                decision.holds |= sum(HOLD_BITS.values())
                decision.deficit = True
            watched = fits
        decision.applied = ready and fits
        if decision.holds:
            decision.events.append("HOLD")
        if watched:
            snapshot, rollback = self.watch(settings, solution["res"], solution["rho"], previous, directed, restart)
        if decision.applied:
            state.saturation_run = 0
        elif ready:
            # a skew update held by saturation in ROLL_RUN decisions orders a rollback
            state.saturation_run += 1
            if state.saturation_run >= settings.roll_run:
                rollback, state.saturation_run = True, 0

        if load_pending:
            projected, legal = judge_load(staged, m)
            decision.load = {"staged": staged, "projected": projected, "legal": legal}
            if legal:
                self.store = Coefficients(projected, [store_value(s) for s in staged[1]],
                                          [store_value(s) for s in staged[2]])
                self.snapshot = self.store.copy()
                decision.snapshot = True
                self.restart_supervisor(rollback=False)
                decision.action = "load"
                decision.events.append("LOAD_DONE")
            else:
                decision.action = "refused"
                decision.events.append("LOAD_REFUSED")
        elif settings.freeze or not (settings.skew_enable or settings.offset_enable or settings.gain_enable):
            decision.action = "frozen"
        elif rollback:
            self.store = self.snapshot.copy()
            self.restart_supervisor(rollback=True)
            decision.action = "rollback"
            decision.events.append("ROLLBACK")
        elif accepted:
            decision.action = "update"
            if snapshot:
                self.snapshot = before.copy()
                decision.snapshot = True
                decision.events.append("SNAPSHOT")
            enables = (settings.skew_enable, settings.offset_enable, settings.gain_enable)
            saturated = False
            for loop, enabled, agrees in zip(LOOPS, enables, agree):
                if not (enabled and agrees):
                    continue
                if in_range(candidates[loop], WIDTHS[loop]):
                    setattr(self.store, loop, candidates[loop])
                    decision.written = True
                else:
                    saturated = True
            if saturated:
                decision.events.append("SATURATE")

        # the shadow bank is written, and the bank bit toggles, whenever the store is written
        decision.changed = decision.written or decision.action in ("load", "rollback")
        decision.store = self.store.copy()
        decision.bank = self.store.bank()
        decision.snapshot_values = self.snapshot.bank()
        decision.gear = state.gear
        return decision


def diag_words(decision):
    # value and mask of the four diagnostic registers; reserved bits read zero
    solution = decision.solution
    measurement = decision.measurement
    positive = measurement.derivative > 0
    exponent = solution["k"] if positive else 0

    # without a positive S the residue is formed with k = 0
    if positive:
        residue = solution["res"]
    else:
        residue = skew_residue(measurement.correlations, 0, len(measurement.correlations))[3]
    power = decision.power
    return {
        "DIAG_DERIV":   ((exponent & FIELD_MASK) | (int(positive) << 8), WORD_MASK),
        "DIAG_RESIDUE": (residue, WORD_MASK),
        "DIAG_CAUSE":   (decision.causes | decision.holds, WORD_MASK),
        "DIAG_POWER":   (power & FIELD_MASK, WORD_MASK),
    }
