# ============================================================================
# skw_model_loop.py : window-level estimation, supervisor and decisions
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from skw_model_arith import (GAIN_WIDTH, OFFSET_WIDTH, SKEW_WIDTH, gain_update, in_range, leading_one, mitchell,
                             offset_update, power_exponent, project_skews, round_shift, solve_skew)

CAUSE_BAD_FRAME  = 1 << 0
CAUSE_ROTATION   = 1 << 1
CAUSE_LOW_POWER  = 1 << 2
CAUSE_CLIP       = 1 << 3
CAUSE_STUCK      = 1 << 4
CAUSE_DERIVATIVE = 1 << 5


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


@dataclass
class Supervisor:
    reference:   int = 0
    valid:       bool = False
    good_run:    int = 0
    growth_run:  int = 0
    gear_run:    int = 0
    gear:        int = 0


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
    events:       list = field(default_factory=list)
    changed:      bool = False
    written:      bool = False
    snapshot:     bool = False
    store:        Coefficients = None
    snapshot_values: Coefficients = None
    gear:         int = 0
    load:         dict = None


# ============================================================================
# Decision at the decision frame
# ============================================================================

class Loop:
    def __init__(self, m):
        self.m = m
        self.store = Coefficients.zero(m)
        self.snapshot = Coefficients.zero(m)
        self.supervisor = Supervisor()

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

    def watch(self, settings, residue):
        state = self.supervisor
        snapshot = rollback = False
        if not state.valid:
            # the first accepted window after reset, rollback or load only sets the reference
            state.reference, state.valid = residue, True
            return snapshot, rollback
        reference = state.reference

        state.good_run = state.good_run + 1 if residue <= 2 * reference else 0
        if state.good_run >= settings.snap_run:
            snapshot, state.good_run = True, 0

        state.growth_run = state.growth_run + 1 if residue > reference << settings.growth_shift else 0
        if state.growth_run >= settings.roll_run:
            rollback, state.growth_run = True, 0

        state.gear_run = state.gear_run + 1 if residue >= reference else 0
        if state.gear_run >= settings.gear_run and settings.skew_shift + state.gear < settings.skew_shift_max:
            state.gear, state.gear_run = state.gear + 1, 0

        state.reference = reference + ((residue - reference) >> settings.ref_shift)
        return snapshot, rollback

    def decide(self, window, frame, settings, measurement, load_pending, staged):
        m = self.m
        state = self.supervisor
        solution = solve_skew(measurement.correlations, measurement.derivative, m, settings.skew_shift, state.gear)
        power = power_exponent(measurement.second_sums, m, settings.log2_length)
        causes = self.causes(settings, measurement, solution, power)
        accepted = causes == 0
        decision = Decision(window=window, frame=frame, causes=causes, accepted=accepted, measurement=measurement,
                            solution=solution, power=power, action="none")
        decision.events.append("WIN_DONE")
        if not accepted:
            decision.events.append("WIN_REJECT")

        before = self.store.copy()
        snapshot = rollback = False
        frozen = settings.freeze or not settings.skew_enable
        if accepted and not frozen:
            snapshot, rollback = self.watch(settings, solution["res"])
            if snapshot:
                self.snapshot = before.copy()
                decision.snapshot = True
                decision.events.append("SNAPSHOT")

        if load_pending:
            projected, legal = project_skews(staged[0], m)
            decision.load = {"staged": staged, "projected": projected, "legal": legal}
            if legal:
                self.store = Coefficients(projected, list(staged[1]), list(staged[2]))
                self.snapshot = self.store.copy()
                decision.snapshot = True
                state.valid, state.gear = False, 0
                decision.action = "load"
                decision.events.append("LOAD_DONE")
            else:
                decision.action = "refused"
                decision.events.append("LOAD_REFUSED")
        elif settings.freeze or not (settings.skew_enable or settings.offset_enable or settings.gain_enable):
            decision.action = "frozen"
        elif rollback:
            self.store = self.snapshot.copy()
            state.valid, state.gear = False, 0
            decision.action = "rollback"
            decision.events.append("ROLLBACK")
        elif accepted:
            decision.action = "update"
            self.update(settings, measurement, solution, decision)

        # the shadow bank is written, and the bank bit toggles, whenever the store is written
        decision.changed = decision.written or decision.action in ("load", "rollback")
        decision.store = self.store.copy()
        decision.snapshot_values = self.snapshot.copy()
        decision.gear = state.gear
        return decision

    def update(self, settings, measurement, solution, decision):
        m = self.m
        if settings.skew_enable:
            skew = [t + v for t, v in zip(self.store.skew, solution["v"])]
            if in_range(skew, SKEW_WIDTH):
                self.store.skew = skew
                decision.written = True
            else:
                decision.events.append("SATURATE")
        if settings.offset_enable:
            offset = [o + d for o, d in
                      zip(self.store.offset, offset_update(measurement.first_sums, m, settings.log2_length,
                                                           settings.offset_shift))]
            if in_range(offset, OFFSET_WIDTH):
                self.store.offset = offset
                decision.written = True
            else:
                decision.events.append("SATURATE")
        if settings.gain_enable:
            gain = [g + d for g, d in
                    zip(self.store.gain, gain_update(measurement.second_sums, m, settings.log2_length,
                                                     settings.gain_shift))]
            if in_range(gain, GAIN_WIDTH):
                self.store.gain = gain
                decision.written = True
            else:
                decision.events.append("SATURATE")


def diag_words(decision):
    # value and mask of the four diagnostic registers, with undefined fields masked
    solution = decision.solution
    positive = decision.measurement.derivative > 0
    derivative = ((solution["k"] & 0x3F) if positive else 0) | (int(positive) << 8)
    derivative_mask = 0x13F if positive else 0x100
    residue, residue_mask = (solution["res"], 0xFFFFFFFF) if positive else (0, 0)
    power, power_mask = (decision.power & 0x3F, 0x3F) if decision.power >= 0 else (0, 0)
    return {
        "DIAG_DERIV":   (derivative, derivative_mask),
        "DIAG_RESIDUE": (residue, residue_mask),
        "DIAG_CAUSE":   (decision.causes, 0x3F),
        "DIAG_POWER":   (power, power_mask),
    }
