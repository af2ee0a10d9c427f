#!/usr/bin/env python3
# ============================================================================
# skw_supervisor_ref.py : supervisor reference and window sequences
# ============================================================================

import argparse
import random
import sys
from dataclasses import dataclass, field, fields, replace

WORD_MAX = 2**32 - 1
CLIP_COUNT_MAX = 2**18 - 1
RATES = 3
LOOPS = ("skew", "ofs", "gain")
STEP_FIELDS = ("skew_shift", "skew_shift_max", "ofs_shift", "gain_shift")

CAUSE_BAD_FRAME = 0
CAUSE_ROTATION = 1
CAUSE_LOW_POWER = 2
CAUSE_CLIP = 3
CAUSE_STUCK = 4
CAUSE_DERIVATIVE = 5
CAUSE_HOLD = 6
GEAR_TOP = 14
GEAR_RUN_MAX = 15
ROLL_RUN_MAX = 15
HOLD_LIMIT_MAX = 15
MISS_MAX = 15
REF_FRAC = 15
GUARD_SCALE = 8
PREC_SHIFT = 4
KREF_FORGET = 16
JUMP_SHIFT = 2
LOOP_JUMP_SHIFT = 3
NEAR_SHIFT = 2
DIRECTED_DEFICIT = 2
DERIV_EXP = 30
DIRECTION_MAX = 2**15 - 1


def clog2(value):
    return 0 if value <= 1 else (value - 1).bit_length()


# ============================================================================
# Window records
# ============================================================================

@dataclass
class Settings:
    skew_en: int = 1
    ofs_en: int = 1
    gain_en: int = 1
    intv_en: int = 1
    freeze: int = 0
    skew_shift: int = 1
    skew_shift_max: int = 12
    ofs_shift: int = 2
    gain_shift: int = 2
    pwr_min_exp: int = 10
    dexp_min: int = 8
    dexp_max: int = 63
    clip_max: int = 64
    ref_shift: int = 2
    snap_run: int = 4
    roll_run: int = 3
    growth_shift: int = 2
    gear_run: int = 1
    agree_shift: int = 1
    hold_limit: int = 2
    log2_l: int = 13


RESET = Settings()


@dataclass
class Window:
    settings: Settings
    kind: int = 0
    rate: int = 0
    restart: int = 0
    step_changed: int = 0
    load_pending: int = 0
    load_carried: int = 0
    clip_count: int = 0
    stuck: int = 0
    bad: int = 0
    rot_fault: int = 0
    deriv_pos: int = 1
    deriv_exp: int = 30
    residue: int = 1000
    dir_pos: int = 0
    gap: int = 0
    near: int = 0
    power_exp: int = 16
    norm_ofs: int = 100
    norm_gain: int = 100
    ofs_dir_pos: int = 0
    gain_dir_pos: int = 0
    saturate: int = 0
    expected: dict = field(default_factory=dict)


EXPECTED = ("exp_solver_gear", "exp_gear_before", "exp_valid", "exp_rollback", "exp_snapshot", "exp_saturate",
            "exp_skew", "exp_ofs", "exp_gain", "exp_applied", "exp_reject", "exp_hold", "exp_cause",
            "exp_deriv_exp", "exp_deriv_pos", "exp_residue", "exp_power_exp", "exp_gear", "exp_ready",
            "exp_og_compared")

SETTING_NAMES = tuple(f.name for f in fields(Settings))
WINDOW_NAMES = ("kind", "rate", "restart", "step_changed", "load_pending", "load_carried", "clip_count", "stuck",
                "bad", "rot_fault", "deriv_pos", "deriv_exp", "residue", "dir_pos", "gap", "near", "power_exp",
                "norm_ofs", "norm_gain", "ofs_dir_pos", "gain_dir_pos", "saturate")
RECORD_NAMES = SETTING_NAMES + WINDOW_NAMES + EXPECTED


def record_line(window):
    values = [getattr(window.settings, name) for name in SETTING_NAMES]
    values += [getattr(window, name) for name in WINDOW_NAMES]
    values += [window.expected.get(name, 0) for name in EXPECTED]
    return " ".join(str(value) for value in values)


# ============================================================================
# Reference: acceptance, agreement, residue watch and decision order
# ============================================================================

class Supervisor:
    def __init__(self):
        self.coverage = {}
        self.reset()

    def reset(self):
        self.reference = 0
        self.reference_valid = False
        self.good_run = 0
        self.growth_run = 0
        self.rise_run = 0
        self.gear_run = 0
        self.gear = 0
        self.saturation_run = 0
        self.snapshot_residue = 0
        self.guard = False
        self.guard_count = 0
        self.history = [None] * RATES
        self.misses = [0] * RATES
        self.precision = 0
        self.precision_valid = False
        self.kref = 0
        self.kref_count = 0
        self.saved_gear = 0
        self.saved_valid = False
        self.saved_forgotten = False
        self.last_valid = False
        self.loop_precision = [None, None]
        self.signs_valid = [False, False]

    # the miss counts are left alone, since the input, not the loop, starves a rate
    def restart_watch(self, rollback):
        self.reference_valid = False
        self.good_run, self.growth_run, self.rise_run = 0, 0, 0
        self.gear, self.gear_run = 0, 0
        self.saturation_run = 0
        self.history = [None] * RATES
        if self.guard:
            self.cover("guard_restarted" if rollback else "guard_load_clears")
        self.guard, self.guard_count = rollback, 0
        if not rollback:
            self.snapshot_residue = 0
        if self.precision_valid or self.saved_valid or self.last_valid:
            self.cover("precision_cleared_by_rollback" if rollback else "precision_cleared_by_load")
        if any(level is not None for level in self.loop_precision) or any(self.signs_valid):
            self.cover("loop_precision_cleared_by_rollback" if rollback else "loop_precision_cleared_by_load")
        self.precision_valid = self.saved_valid = self.last_valid = False
        self.loop_precision = [None, None]
        self.signs_valid = [False, False]

    def cover(self, name):
        self.coverage[name] = self.coverage.get(name, 0) + 1

    def causes(self, window):
        s = window.settings
        causes = 0
        if window.bad:
            causes |= 1 << CAUSE_BAD_FRAME
        if window.rot_fault:
            causes |= 1 << CAUSE_ROTATION
        if window.power_exp < s.pwr_min_exp:
            causes |= 1 << CAUSE_LOW_POWER
        if window.clip_count > s.clip_max:
            causes |= 1 << CAUSE_CLIP
        if window.stuck:
            causes |= 1 << CAUSE_STUCK
        if not window.deriv_pos or window.deriv_exp < s.dexp_min or window.deriv_exp > s.dexp_max:
            causes |= 1 << CAUSE_DERIVATIVE
        return causes

    def left_out(self, window, rate):
        limit = window.settings.hold_limit
        return limit != 0 and self.misses[rate] >= limit

    def agreement(self, window):
        s = window.settings
        if not s.intv_en:
            return [True] * len(LOOPS)
        norms = (window.residue, window.norm_ofs, window.norm_gain)
        others = [rate for rate in range(RATES) if rate != window.rate]
        checked = [rate for rate in others if not self.left_out(window, rate)]
        self.cover_left_out(window, others, checked)
        agrees = []
        for loop in range(len(LOOPS)):
            agrees.append(all(self.history[rate] is not None and
                              norms[loop] <= (self.history[rate][loop] << s.agree_shift) for rate in checked))
        return agrees

    def cover_left_out(self, window, others, checked):
        s = window.settings
        left = [rate for rate in others if rate not in checked]
        starved = [rate for rate in others if self.misses[rate]]
        if left:
            self.cover("rate_left_out" if checked else "both_left_out")
            if any(self.history[rate] is not None for rate in left):
                self.cover("left_out_valid_entry")
            if s.hold_limit == HOLD_LIMIT_MAX:
                self.cover("hold_limit_longest")
        elif starved and s.hold_limit == 0 and any(self.misses[rate] == MISS_MAX for rate in starved):
            self.cover("hold_limit_zero_starved")
        elif starved and any(self.misses[rate] == s.hold_limit - 1 for rate in starved):
            self.cover("hold_limit_short_by_one")

    def count_miss(self, window, accepted):
        rate = window.rate
        if accepted:
            if self.misses[rate] >= max(window.settings.hold_limit, 1):
                self.cover("starved_rate_returns")
            self.misses[rate] = 0
            return
        if self.misses[rate] == MISS_MAX:
            self.cover("miss_count_saturated")
        self.misses[rate] = min(self.misses[rate] + 1, MISS_MAX)

    # growth needs a window that the precision watch found directed, whatever the history holds
    def cover_growth(self, window, jump, directed):
        if not jump:
            return
        if window.dir_pos and not directed:
            self.cover("jump_direction_unconfirmed")
        if directed and window.settings.intv_en:
            bound = window.residue << window.settings.agree_shift
            if any(entry is not None and entry[0] > bound for entry in self.history):
                self.cover("growth_history_ignored")

    def cover_rise(self, window, rise, climb, bounds):
        scaled = window.residue << REF_FRAC
        reference = self.reference
        rise_bound, climb_bound = bounds
        if rise and scaled <= reference << 1:
            self.cover("rise_blocks_good")
        if climb and not rise:
            self.cover("climb")
            if self.good_run:
                self.cover("climb_blocks_good")
        if scaled == rise_bound and window.dir_pos:
            self.cover("rise_bound_met")
        if scaled == climb_bound and window.dir_pos:
            self.cover("climb_bound_met")
        if scaled > rise_bound and not window.dir_pos:
            self.cover("rise_without_direction")
        if rise_bound > WORD_MAX << REF_FRAC and window.dir_pos:
            self.cover("rise_bound_over_word")
        if rise and self.growth_run and scaled <= reference << window.settings.growth_shift:
            self.cover("rise_breaks_growth_run")
        if reference < (2 << window.settings.ref_shift) << REF_FRAC:
            self.cover(f"ref_small_shift_{window.settings.ref_shift}")
            if rise:
                self.cover("ref_small_rise")

    # a guard that was on before the window counts it, whichever step it stops at
    def watch(self, window, directed, restart, previous):
        guarded = self.guard
        snapshot, rollback, climb = self.residue_steps(window, directed, restart, previous)
        if guarded and self.guard:
            if climb:
                self.cover("guard_climb_not_counted")
            self.guard_count += not climb
            limit = GUARD_SCALE << window.settings.ref_shift
            if self.guard_count >= limit:
                self.cover("guard_limit_lowered" if self.guard_count > limit else "guard_expired")
                if rollback:
                    self.cover("guard_limit_meets_rollback")
                self.guard, self.guard_count = False, 0
        return snapshot, rollback

    def residue_steps(self, window, directed, restart, previous):
        s = window.settings
        scaled = window.residue << REF_FRAC
        if not self.reference_valid:
            self.reference, self.reference_valid = scaled, True
            self.cover("reference_set")
            return False, False, False

        reference = self.reference
        jump = scaled > (reference << s.growth_shift)
        growth = jump and directed
        self.cover_growth(window, jump, directed)
        if restart and growth:
            self.cover("restore_growth_keeps_reference")
        if (restart or jump) and not growth:
            if self.rise_run:
                self.cover("rise_run_cleared_by_jump")
            self.reference, self.good_run, self.growth_run, self.rise_run = scaled, 0, 0, 0
            if restart:
                self.cover("restore_restarts_reference")
            else:
                self.cover("jump_without_direction" if self.gear == 0 else "jump_without_direction_gear_kept")
            return False, False, False

        # a climb window is above REF + (REF >> 3) with a positive direction, a rise window above REF + (REF >> 1)
        climb_bound = reference + (reference >> 3)
        rise_bound = reference + (reference >> 1)
        positive = previous and bool(window.dir_pos)
        climb = scaled > climb_bound and positive
        rise = climb and scaled > rise_bound
        self.cover_rise(window, rise, climb, (rise_bound, climb_bound))
        good = scaled <= reference << 1 and not climb

        # after a rollback REF must also be within twice the residue recorded with the snapshot
        if self.guard:
            bound = self.snapshot_residue << (REF_FRAC + 1)
            if good and reference > bound:
                self.cover("guard_blocks_good")
            if good and reference == bound:
                self.cover("guard_bound_met")
            good = good and reference <= bound

        snapshot = rollback = False
        self.good_run = self.good_run + 1 if good else 0
        if good and self.good_run >= s.snap_run:
            snapshot, self.good_run = True, 0
            if self.guard:
                self.cover("guard_snapshot")
            self.snapshot_residue = min((reference + (1 << REF_FRAC) - 1) >> REF_FRAC, WORD_MAX)
            self.guard, self.guard_count = False, 0

        growth_reached = rise_reached = False
        if growth:
            self.cover("growth")
            self.growth_run += 1
            growth_reached = self.growth_run >= s.roll_run
        else:
            self.growth_run = 0
        if rise:
            self.cover("rise")
            self.rise_run += 1
            rise_reached = self.rise_run >= s.roll_run << 1
            if rise_reached and self.rise_run > s.roll_run << 1:
                self.cover("rise_limit_lowered")
            if rise_reached and s.roll_run == ROLL_RUN_MAX:
                self.cover("rise_longest")
            if rise_reached and not growth_reached:
                self.cover("rise_rollback")
        else:
            if self.rise_run:
                self.cover("rise_run_broken")
            self.rise_run = 0
        if growth_reached or rise_reached:
            rollback, self.growth_run, self.rise_run = True, 0, 0
        if growth and not rollback and self.gear:
            self.cover("growth_keeps_gear")
        if growth and not rollback and self.gear_run:
            self.cover("growth_keeps_gear_run")

        # each gear needs GEAR_RUN << gear counted windows
        if not growth and scaled >= reference:
            self.gear_run += 1
            limit = s.gear_run << self.gear
            if self.gear_run >= limit:
                if self.gear_run > limit:
                    self.cover("gear_limit_lowered")
                self.gear_run = 0
                if s.skew_shift + self.gear < s.skew_shift_max:
                    if self.gear >= 2:
                        self.cover("gear_up_doubled")
                    if self.gear == GEAR_TOP - 1 and s.gear_run == GEAR_RUN_MAX:
                        self.cover("gear_up_longest")
                    self.gear += 1
                    self.cover("gear_up")
                else:
                    self.cover("gear_at_limit")

        # rounded toward R, so a steady residue is reached exactly
        if scaled > reference:
            self.reference = reference + ((scaled - reference + (1 << s.ref_shift) - 1) >> s.ref_shift)
            if scaled - reference < 1 << s.ref_shift:
                self.cover("ref_reaches_residue")
        else:
            self.reference = reference + ((scaled - reference) >> s.ref_shift)
        return snapshot, rollback, climb

    # ------------------------------------------------------------------------
    # Skew precision watch of a ready window
    # ------------------------------------------------------------------------
    def precision_steps(self, window):
        s = window.settings
        k = window.deriv_exp
        previous = self.last_valid
        self.last_valid = True
        scaled = window.residue << REF_FRAC
        if not self.precision_valid:
            self.precision, self.precision_valid = scaled, True
            self.kref, self.kref_count = k, 0
            self.cover("prec_set")
            return False, False, False, previous

        # deficit against the precision reached and the best derivative exponent seen
        level = (self.precision + (1 << REF_FRAC) - 1) >> REF_FRAC
        residue_deficit = max(0, clog2(window.residue) - clog2(level) - JUMP_SHIFT)
        exponent_deficit = max(0, self.kref - k - 1)
        deficit = residue_deficit + exponent_deficit

        # directed: D > 0 against LAST with k >= KREF - 1; confirmed: also G <= P << 2 or G <= Z >> 2
        directed = previous and bool(window.dir_pos) and k >= self.kref - 1
        near = window.gap <= level << NEAR_SHIFT or bool(window.near)
        confirmed = directed and near
        steady = scaled >= self.precision
        self.cover_confirmation(window, level, directed, near, deficit)
        if residue_deficit and exponent_deficit:
            self.cover("deficit_both")
        elif exponent_deficit:
            self.cover("deficit_exponent")

        # PREC falls by half its distance, and rises by at most a sixteenth only while SAVED is invalid
        if scaled < self.precision:
            self.precision -= (self.precision - scaled) >> 1
            self.cover("prec_fall_saved" if self.saved_valid else "prec_fall")
        elif self.saved_valid:
            if scaled > self.precision:
                self.cover("prec_kept_saved")
        elif scaled > self.precision + (self.precision >> PREC_SHIFT):
            self.precision += self.precision >> PREC_SHIFT
            self.cover("prec_rise_limited")
            if window.step_changed:
                self.cover("prec_rise_after_step_change")
        else:
            if scaled > self.precision:
                self.cover("prec_rise_to_residue")
            self.precision = scaled

        # KREF forgotten by one after KREF_FORGET ready windows below it, which leaves SAVED alone
        if k >= self.kref:
            if k > self.kref:
                self.cover("kref_raised")
            self.kref, self.kref_count = k, 0
        else:
            self.kref_count += 1
            if self.kref_count >= KREF_FORGET:
                self.kref, self.kref_count = self.kref - 1, 0
                self.cover("kref_forget")
                if self.saved_valid:
                    self.cover("kref_forget_keeps_saved")
                    self.saved_forgotten = True

        # a directed window with a small deficit is applied until the first hold saves the gear
        hold = deficit > 0 and not confirmed
        if hold and directed and not self.saved_valid and deficit <= DIRECTED_DEFICIT:
            hold = False
            self.cover("directed_small_deficit_applied")
        elif hold and directed and not self.saved_valid:
            self.cover("directed_wide_deficit_held")
        restore = confirmed and self.saved_valid and (deficit > 0 or steady)
        if confirmed and self.saved_valid and not restore:
            self.cover("confirmed_below_precision_kept")
        restart = False
        if hold:
            if not self.saved_valid:
                self.saved_gear, self.saved_valid, self.saved_forgotten = self.gear, True, False
                self.cover("deficit_saves_gear")
            elif directed:
                self.cover("directed_hold_keeps_gear")
            else:
                limit = s.skew_shift_max - s.skew_shift
                raised = max(self.gear, min(2 * (deficit + JUMP_SHIFT), limit))
                self.cover("deficit_raises_gear" if raised > self.gear else "deficit_gear_kept")
                if 2 * (deficit + JUMP_SHIFT) > limit:
                    self.cover("deficit_gear_at_limit")
                self.gear, self.gear_run = raised, 0
        elif restore:
            if deficit > 0:
                self.cover("deficit_restores_gear" if self.saved_gear != self.gear else "deficit_restores_same_gear")
            else:
                self.cover("restore_at_precision")
            if self.precision != scaled or self.kref != k:
                self.cover("restore_restarts_precision")
            if self.saved_forgotten:
                self.cover("restore_after_kref_forget")
            self.gear, self.gear_run, self.saved_valid = self.saved_gear, 0, False
            self.precision, self.kref, self.kref_count = scaled, k, 0
            restart = True
        elif deficit > 0 and confirmed:
            self.cover("deficit_confirmed")
        return hold, directed, restart, previous

    def cover_confirmation(self, window, level, directed, near, deficit):
        if not directed or deficit == 0:
            return
        bound = level << NEAR_SHIFT
        if window.gap == bound:
            self.cover("gap_at_bound")
        elif window.gap == bound + 1 and not window.near:
            self.cover("gap_over_bound")
        if window.gap > bound and window.near:
            self.cover("gap_near_size")
        if not near:
            self.cover("directed_not_near")

    # ------------------------------------------------------------------------
    # Offset (loop 1) and gain (loop 2) precision watch: True holds the loop
    # ------------------------------------------------------------------------
    def loop_precision_steps(self, window, loop, checked):
        s = window.settings
        index = loop - 1
        norm = (window.norm_ofs, window.norm_gain)[index]
        direction = (window.ofs_dir_pos, window.gain_dir_pos)[index]
        previous = self.signs_valid[index]
        self.signs_valid[index] = True
        value = max(norm, 1)
        scaled = value << REF_FRAC
        level = self.loop_precision[index]
        if level is None:
            self.loop_precision[index] = scaled
            return False
        deficit = clog2(value) - clog2((level + (1 << REF_FRAC) - 1) >> REF_FRAC) - LOOP_JUMP_SHIFT
        entries = [self.history[rate] for rate in checked]
        within = (len(checked) == RATES - 1 and
                  all(entry is not None and entry[loop] >> s.agree_shift <= value <= entry[loop] << s.agree_shift
                      for entry in entries))
        confirmed = within and previous and bool(direction)
        self.loop_precision[index] = scaled if scaled < level else min(scaled, level + (level >> PREC_SHIFT))
        name = LOOPS[loop]
        if deficit > 0:
            if confirmed:
                self.cover(f"{name}_precision_confirmed")
            elif within and previous:
                self.cover(f"{name}_precision_hold")
            elif not within:
                self.cover(f"{name}_precision_hold_unchecked")
        return deficit > 0 and not confirmed

    def decide(self, window):
        s = window.settings
        expected = {"exp_gear_before": self.gear}

        # settings change of the window, in effect before its solve and decision
        if window.step_changed:
            if self.gear:
                self.cover("gear_reset_on_step")
            if self.saved_valid:
                self.cover("step_change_drops_saved")
            self.gear, self.gear_run = 0, 0
            self.saved_valid = False
        if window.restart:
            if any(entry is not None for entry in self.history):
                self.cover("history_restart")
            self.history = [None] * RATES
        expected["exp_solver_gear"] = self.gear

        causes = self.causes(window)
        accepted = causes == 0
        if causes and (causes & (causes - 1)) == 0:
            self.cover(f"cause_alone_{causes.bit_length() - 1}")
        agrees = self.agreement(window)
        for loop, agree in enumerate(agrees):
            if accepted and not agree:
                self.cover(f"hold_{LOOPS[loop]}")

        # offset and gain precision watch, after the agreement check and before the window's own entry
        compared = accepted and bool(s.intv_en)
        if compared:
            checked = [rate for rate in range(RATES) if rate != window.rate and not self.left_out(window, rate)]
            for loop in (1, 2):
                if self.loop_precision_steps(window, loop, checked):
                    if agrees[loop]:
                        self.cover(f"{LOOPS[loop]}_precision_adds_hold")
                    agrees[loop] = False
            if s.freeze or window.load_pending or not (s.ofs_en and s.gain_en):
                self.cover("loop_precision_while_still")
        if accepted and not s.intv_en:
            self.cover("intervention_off")

        enables = (s.skew_en, s.ofs_en, s.gain_en)
        saturate = [(window.saturate >> loop) & 1 for loop in range(len(LOOPS))]
        frozen = bool(s.freeze) or not any(enables)
        ready = [accepted and not window.load_pending and not frozen and bool(enables[loop]) and agrees[loop]
                 for loop in range(len(LOOPS))]
        skew_ready = ready[0]

        # precision watch of a ready window, then the residue watch unless the skew update would saturate
        deficit = watched = False
        directed = restart = previous = False
        if skew_ready:
            deficit, directed, restart, previous = self.precision_steps(window)
            watched = not saturate[0]
            if deficit:
                ready = [False] * len(LOOPS)
                agrees = [False] * len(LOOPS)
                self.cover("deficit_hold_watched" if watched else "deficit_hold_saturated")
                if not s.intv_en:
                    self.cover("deficit_hold_intervention_off")
                if self.guard:
                    self.cover("deficit_hold_in_guard")
        holds = [accepted and not agree for agree in agrees]
        skew_applied = ready[0] and not saturate[0]

        snapshot = rollback = False
        if watched:
            snapshot, rollback = self.watch(window, directed, restart, previous)
            if deficit and snapshot:
                self.cover("deficit_hold_snapshot")
            if deficit and rollback:
                self.cover("deficit_hold_rollback")
        if skew_applied:
            if self.saturation_run:
                self.cover("saturation_run_cleared")
            self.saturation_run = 0
        elif deficit and self.saturation_run:
            self.cover("deficit_keeps_saturation_run")
        elif ready[0]:
            self.saturation_run += 1
            if self.saturation_run >= s.roll_run:
                if self.saturation_run > s.roll_run:
                    self.cover("saturation_run_limit_lowered")
                if ready[1] or ready[2]:
                    self.cover("saturation_rollback_over_updates")
                rollback, self.saturation_run = True, 0
                self.cover("saturation_rollback")
        elif self.saturation_run:
            self.cover("saturation_run_kept")
        applies = [ready[loop] and not saturate[loop] and not rollback for loop in range(len(LOOPS))]
        held = not rollback and any(ready[loop] and saturate[loop] for loop in range(len(LOOPS)))

        # decision order
        if window.load_pending:
            self.cover("case_load_carried" if window.load_carried else "case_load_refused")
        elif s.freeze:
            self.cover("case_frozen")
        elif not any(enables):
            self.cover("case_disabled")
        elif rollback:
            self.cover("case_rollback")
        elif accepted:
            self.cover("case_update" if any(applies) else "case_accepted_nothing_applied")
        else:
            self.cover("case_rejected")
        if rollback and any(ready[loop] and saturate[loop] for loop in range(len(LOOPS))):
            self.cover("rollback_over_saturation")
        if snapshot:
            self.cover("snapshot")
        if held:
            self.cover("saturation_held")

        if self.guard and not watched:
            self.cover("guard_kept_frozen" if s.freeze else "guard_kept_rejected" if not accepted else
                       "guard_kept_unapplied")
        if accepted:
            self.history[window.rate] = (window.residue, window.norm_ofs, window.norm_gain)
        self.count_miss(window, accepted)
        if rollback:
            self.restart_watch(rollback=True)

        expected.update({
            "exp_valid": int(not window.load_pending),
            "exp_rollback": int(rollback),
            "exp_snapshot": int(snapshot),
            "exp_saturate": int(held),
            "exp_skew": int(applies[0]),
            "exp_ofs": int(applies[1]),
            "exp_gain": int(applies[2]),
            "exp_applied": int(skew_applied),
            "exp_reject": int(not accepted),
            "exp_hold": int(any(holds)),
            "exp_cause": causes | sum(int(h) << (CAUSE_HOLD + loop) for loop, h in enumerate(holds)),
            "exp_deriv_exp": window.deriv_exp,
            "exp_deriv_pos": window.deriv_pos,
            "exp_residue": window.residue,
            "exp_power_exp": window.power_exp & 0x3F,
            "exp_gear": self.gear,
            "exp_ready": int(skew_ready),
            "exp_og_compared": int(compared),
            "deficit": int(deficit),
            "watched": int(watched),
        })

        # a carried-out load is reported by the store some clocks later
        if window.load_pending and window.load_carried:
            if self.gear or self.reference_valid or any(entry is not None for entry in self.history):
                self.cover("load_resets_state")
            if self.rise_run:
                self.cover("load_clears_rise_run")
            if self.saturation_run:
                self.cover("load_clears_saturation_run")
            self.restart_watch(rollback=False)
        window.expected = expected


# ============================================================================
# Sequences
# ============================================================================

class Sequence:
    def __init__(self, m, n, seed):
        self.m = m
        self.gap_max = m * (2 * DIRECTION_MAX + 1)
        self.rng = random.Random(seed)
        self.supervisor = Supervisor()
        self.settings = Settings(pwr_min_exp=2 * n - 14)
        self.previous = None
        self.index = 0
        self.rot_fault = 0
        self.records = []

    # window with good inputs under the current settings
    def window(self, **changes):
        s = self.settings
        restart = step_changed = 0
        if self.previous is not None:
            step_changed = int(any(getattr(s, name) != getattr(self.previous, name) for name in STEP_FIELDS))
            restart = int(step_changed or s.log2_l != self.previous.log2_l or s.intv_en != self.previous.intv_en)
        # a steady derivative exponent, so that good windows carry no deficit
        window = Window(settings=replace(s), rate=self.index % RATES, restart=restart, step_changed=step_changed,
                        rot_fault=self.rot_fault, clip_count=self.rng.randint(0, s.clip_max),
                        deriv_exp=min(max(DERIV_EXP - self.rng.randint(0, 1), s.dexp_min), s.dexp_max),
                        power_exp=self.rng.randint(s.pwr_min_exp, 30),
                        ofs_dir_pos=self.rng.randint(0, 1), gain_dir_pos=self.rng.randint(0, 1))
        window.residue = self.near_reference(window)
        window.norm_ofs = self.agreeing_norm(window, 1)
        window.norm_gain = self.agreeing_norm(window, 2)
        for name, value in changes.items():
            setattr(window, name, value)
        return window

    def emit(self, window):
        for name in ("residue", "norm_ofs", "norm_gain"):
            if not 0 <= getattr(window, name) <= WORD_MAX:
                raise SystemExit(f"FAIL supervisor vectors: {name} {getattr(window, name)} outside 32 bits")
        self.supervisor.decide(window)
        self.records.append(window)
        self.previous = window.settings
        self.settings = replace(window.settings)
        self.index += 1
        self.rot_fault = window.rot_fault

    def reset(self):
        self.records.append(Window(settings=Settings(), kind=1))
        self.supervisor.reset()
        self.supervisor.cover("reset")
        self.previous = None
        self.index = 0
        self.rot_fault = 0

    def expect(self, name, before):
        if self.supervisor.coverage.get(name, 0) <= before.get(name, 0):
            raise SystemExit(f"FAIL supervisor vectors: directed sequence did not reach {name}")

    def mark(self):
        return dict(self.supervisor.coverage)

    def run(self, count, **changes):
        for _ in range(count):
            self.emit(self.window(**changes))

    # PREC in residue units, rounded up
    def precision_units(self):
        return -(-self.supervisor.precision >> REF_FRAC) if self.supervisor.precision_valid else 0

    # REF in residue units, rounded up
    def reference_units(self):
        return -(-self.supervisor.reference >> REF_FRAC)

    # the smallest residue whose R exceeds a bound on the REF scale, and the largest that does not
    @staticmethod
    def above(bound):
        return min(WORD_MAX, (bound >> REF_FRAC) + 1)

    @staticmethod
    def at_most(bound):
        return min(WORD_MAX, bound >> REF_FRAC)

    # residue within the good band of REF, neither a jump nor a growth
    def near_reference(self, window):
        reference = self.reference_units()
        if not self.supervisor.reference_valid or reference == 0:
            return self.rng.randint(1000, 4000)
        return min(WORD_MAX, max(0, int(reference * self.rng.uniform(0.8, 1.6))))

    def agreeing_norm(self, window, loop):
        bounds = [entry[loop] << window.settings.agree_shift for entry in self.supervisor.history
                  if entry is not None]
        if not bounds:
            return self.rng.randint(100, 400)
        return min(WORD_MAX, self.rng.randint(min(bounds) // 2, min(bounds)))

    # ------------------------------------------------------------------------
    # Directed cases
    # ------------------------------------------------------------------------
    def causes_alone(self):
        s = self.settings
        self.run(3)
        self.emit(self.window(bad=1))
        self.emit(self.window(power_exp=s.pwr_min_exp - 1))
        self.emit(self.window(power_exp=s.pwr_min_exp))
        self.emit(self.window(power_exp=-20))
        self.emit(self.window(clip_count=s.clip_max + 1))
        self.emit(self.window(clip_count=s.clip_max))
        self.emit(self.window(clip_count=CLIP_COUNT_MAX))
        self.emit(self.window(stuck=1))
        self.emit(self.window(stuck=1 << (self.m - 1)))
        self.emit(self.window(deriv_pos=0, deriv_exp=0))
        self.emit(self.window(deriv_exp=s.dexp_min - 1))
        self.emit(self.window(deriv_exp=s.dexp_min))
        self.emit(self.window(deriv_exp=s.dexp_max))
        self.settings.dexp_max = 40
        self.emit(self.window(deriv_exp=41))
        self.settings.dexp_max = 63
        self.run(2)
        self.rot_fault = 1
        self.emit(self.window())
        self.emit(self.window(bad=1, stuck=3))
        self.reset()

    def decision_order(self):
        before = self.mark()
        self.settings.intv_en = 0
        self.run(4)
        self.emit(self.window(load_pending=1, load_carried=1))
        self.run(3)
        self.emit(self.window(load_pending=1, load_carried=0))
        self.settings.freeze = 1
        self.run(2)
        self.emit(self.window(load_pending=1, load_carried=1))
        self.run(2)
        self.settings.freeze = 0
        self.settings.skew_en = self.settings.ofs_en = self.settings.gain_en = 0
        self.run(3)
        self.settings.ofs_en = 1
        self.run(3)
        self.settings.ofs_en = 0
        self.settings.gain_en = 1
        self.run(3)
        self.settings.skew_en = self.settings.ofs_en = 1
        self.run(3)
        self.emit(self.window(saturate=1))
        self.emit(self.window(saturate=6))
        self.emit(self.window(saturate=7))
        self.emit(self.window(saturate=7, bad=1))
        self.emit(self.window(clip_count=self.settings.clip_max + 1, saturate=2))
        self.run(2)
        for name in ("case_load_carried", "case_load_refused", "case_frozen", "case_disabled", "case_update",
                     "case_rejected", "case_accepted_nothing_applied", "saturation_held", "load_resets_state"):
            self.expect(name, before)

    def snapshots(self):
        before = self.mark()
        self.settings.snap_run = 2
        self.run(8)
        self.settings.snap_run = 5
        self.run(12)
        # a lowered limit below the current good run
        self.settings.snap_run = 15
        self.run(9)
        self.settings.snap_run = 3
        self.run(2)
        self.settings.snap_run = 4
        self.expect("snapshot", before)

    def growth_window(self, direction):
        reference = self.supervisor.reference
        residue = self.above(reference << self.settings.growth_shift) + self.rng.randint(0, self.reference_units())
        return self.window(residue=min(WORD_MAX, residue), dir_pos=direction)

    def rollbacks(self):
        before = self.mark()
        self.run(6)
        for _ in range(self.settings.roll_run - 1):
            self.emit(self.growth_window(1))
        # the rollback outranks the offset and gain updates, saturating or not
        window = self.growth_window(1)
        window.saturate = 6
        self.emit(window)
        self.expect("rollback_over_saturation", before)
        self.run(4)
        self.settings.roll_run = 2
        self.emit(self.growth_window(1))
        self.emit(self.window())
        self.emit(self.growth_window(1))
        self.emit(self.growth_window(1))
        self.run(3)
        # rollback ordered under FREEZE is impossible, and the run holds
        self.emit(self.growth_window(1))
        self.settings.freeze = 1
        self.emit(self.growth_window(1))
        self.settings.freeze = 0
        self.emit(self.growth_window(1))
        self.run(3)
        self.settings.roll_run = 3
        self.expect("case_rollback", before)
        self.expect("growth", before)

        # intervention on: a gradual rise passes the agreement check and grows past REF.
        # The agreement check lets the residue rise by at most 2^AGREE_SHIFT in two
        # windows, and REF follows such a rise too closely at REF_SHIFT 2 to see a jump.
        self.settings.intv_en = 1
        self.settings.ref_shift = 3
        before = self.mark()
        self.run(6)
        residue = self.reference_units()
        for _ in range(12):
            residue = min(WORD_MAX, residue * 7 // 5)
            self.emit(self.window(residue=residue, dir_pos=1, norm_ofs=1, norm_gain=1))
        self.run(6)
        self.settings.intv_en = 0
        self.settings.ref_shift = RESET.ref_shift
        self.expect("case_rollback", before)

    # above REF + (REF >> 1) and below a jump
    def rise_window(self, direction=1, even=False, **changes):
        reference = self.supervisor.reference
        low = self.above(reference + (reference >> 1))
        high = max(low, min(self.at_most(reference << 1), self.at_most(reference << self.settings.growth_shift)))
        residue = self.rng.randint(low, high)
        if even and residue & 1:
            residue = residue + 1 if residue < high else residue - 1
        return self.window(residue=min(WORD_MAX, residue), dir_pos=direction, **changes)

    # with exact, the last window runs at REF_SHIFT 0 with an even residue, so REF + (REF >> 1) is a residue
    def rise_run_to(self, count, exact=False):
        for number in range(count):
            last = exact and number == count - 1
            shift = self.settings.ref_shift
            if last:
                self.settings.ref_shift = 0
            self.emit(self.rise_window(even=last))
            self.settings.ref_shift = shift
            if self.records[-1].expected["exp_applied"] != 1:
                raise SystemExit("FAIL supervisor vectors: rise window not applied")

    def expect_rollback(self, wanted, what):
        if self.records[-1].expected["exp_rollback"] != int(wanted):
            raise SystemExit(f"FAIL supervisor vectors: {what}")

    def rises(self):
        # from reset with intervention off, so that the skew loop agrees in every window
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.run(6)

        # ROLL_RUN << 1 rise windows order a rollback, one fewer does not
        self.rise_run_to(2 * self.settings.roll_run - 1)
        self.expect_rollback(False, "rise run rolled back early")
        self.rise_run_to(1)
        self.expect_rollback(True, "rise run did not roll back at ROLL_RUN << 1")
        self.run(4)

        # bound exactly met, no direction and a good window each break the run
        self.rise_run_to(3, exact=True)
        reference = self.supervisor.reference
        self.emit(self.window(residue=(reference + (reference >> 1)) >> REF_FRAC, dir_pos=1))
        self.rise_run_to(3)
        self.emit(self.rise_window(direction=0))
        self.rise_run_to(3)
        self.run(1)
        self.rise_run_to(5)
        self.expect_rollback(False, "broken rise run rolled back")

        # a jump without direction clears the rise run. It is held by the deficit and saves the gear, so the
        # first rise window after it restores the gear and restarts REF.
        self.emit(self.growth_window(0))
        self.rise_run_to(1)
        self.rise_run_to(5)
        self.expect_rollback(False, "rise run not cleared by a jump")
        self.rise_run_to(1)
        self.expect_rollback(True, "rise run did not roll back after the jump")
        self.run(4)

        # growth windows count in the rise run, and a rise window breaks the growth run
        self.settings.roll_run = 3
        for _ in range(2):
            self.emit(self.growth_window(1))
            self.emit(self.rise_window())
        self.expect_rollback(False, "mixed growth and rise rolled back early")
        self.emit(self.growth_window(1))
        self.rise_run_to(1)
        self.expect_rollback(True, "mixed growth and rise run did not roll back")
        self.run(4)

        # a carried-out load clears the rise run
        self.rise_run_to(5)
        self.emit(self.window(load_pending=1, load_carried=1))
        self.run(4)
        self.rise_run_to(5)
        self.expect_rollback(False, "rise run not cleared by a carried-out load")
        self.run(2)

        # a lowered ROLL_RUN below the current rise run
        self.settings.roll_run = ROLL_RUN_MAX
        self.rise_run_to(9)
        self.settings.roll_run = 2
        self.rise_run_to(1)
        self.expect_rollback(True, "lowered ROLL_RUN did not fire at the next rise window")
        self.run(4)

        # the longest rise run at ROLL_RUN 15
        self.settings.roll_run = ROLL_RUN_MAX
        self.rise_run_to(2 * ROLL_RUN_MAX - 1)
        self.expect_rollback(False, "longest rise run rolled back early")
        self.rise_run_to(1)
        self.expect_rollback(True, "longest rise run did not roll back")
        self.settings.roll_run = RESET.roll_run
        self.run(4)

        # REF + (REF >> 1) beyond 32 bits leaves no rise window
        self.settings.ref_shift = 0
        self.settings.growth_shift = 7
        self.emit(self.window(residue=WORD_MAX - 5))
        self.emit(self.window(residue=WORD_MAX - 5, dir_pos=1))
        self.emit(self.window(residue=WORD_MAX, dir_pos=1))
        self.settings.ref_shift = RESET.ref_shift
        self.settings.growth_shift = RESET.growth_shift
        self.run(3)
        self.settings.intv_en = 1
        for name in ("rise", "rise_rollback", "rise_blocks_good", "rise_bound_met", "rise_without_direction",
                     "rise_bound_over_word", "rise_breaks_growth_run", "rise_run_broken", "rise_run_cleared_by_jump",
                     "rise_limit_lowered", "rise_longest", "load_clears_rise_run"):
            self.expect(name, before)
        self.reset()

    # a jump with a positive direction after two windows with the skew loop
    # disabled, so their residues reach the history but not REF
    def history_growth_window(self, norms, steady):
        reference = self.supervisor.reference
        residue = self.above(reference << self.settings.growth_shift) + self.rng.randint(0, 15)
        bound = residue << self.settings.agree_shift
        for scale in norms:
            norm = bound + 1 if scale < 0 else bound * scale // 4
            self.settings.skew_en = 0
            self.emit(self.window(residue=min(WORD_MAX, norm)))
            self.settings.skew_en = 1
        growth = self.supervisor.coverage.get("growth", 0)
        self.emit(self.window(residue=residue, dir_pos=1))
        if self.records[-1].expected["exp_applied"] != 1:
            raise SystemExit("FAIL supervisor vectors: history growth window not applied")
        if (self.supervisor.coverage.get("growth", 0) > growth) != steady:
            raise SystemExit("FAIL supervisor vectors: history growth window decided against the history")

    def growth_history(self):
        # from reset, so that REF starts small and the residues below stay in 32 bits
        self.reset()
        before = self.mark()
        self.settings.intv_en = 1
        self.settings.agree_shift = 1
        self.run(6)

        # a gear above zero and a gear run in progress
        self.settings.gear_run = 1
        for _ in range(3):
            self.emit(self.window(residue=self.reference_units() + 1))
        self.settings.gear_run = 3
        self.emit(self.window(residue=self.reference_units() + 1))
        if self.supervisor.gear == 0 or self.supervisor.gear_run == 0:
            raise SystemExit("FAIL supervisor vectors: gear and gear run not raised before the growth windows")

        # the other rates' skew norms within, at and over the bound: a directed jump grows whatever they hold
        self.settings.roll_run = ROLL_RUN_MAX
        self.history_growth_window((4, 4), True)
        self.history_growth_window((2, 3), True)
        self.history_growth_window((-1, 2), True)
        self.history_growth_window((3, -1), True)
        self.history_growth_window((-1, -1), True)

        # with intervention off, a jump with a positive direction and k two below KREF is not directed, so it
        # is held and restarts REF. The next directed jump restores the saved gear and, being a growth window,
        # keeps REF and counts in the growth run.
        self.settings.intv_en = 0
        self.run(4)
        growth = self.supervisor.coverage.get("growth", 0)
        window = self.growth_window(1)
        window.deriv_exp = self.supervisor.kref - 2
        self.emit(window)
        self.expect_field("exp_hold", 1, "an undirected jump was not held")
        if self.supervisor.coverage.get("growth", 0) != growth:
            raise SystemExit("FAIL supervisor vectors: an undirected jump grew")
        self.emit(self.growth_window(1))
        self.expect_field("exp_hold", 0, "a confirmed jump was held")
        if self.supervisor.coverage.get("growth", 0) != growth + 1:
            raise SystemExit("FAIL supervisor vectors: a restoring growth window did not grow")
        self.expect("restore_growth_keeps_reference", before)

        # The windows near REF that follow are applied, because the restore set PREC to the residue of the jump.
        # At ROLL_RUN 1 the next directed jump grows and orders a rollback at once, also in a STEP change.
        self.settings.roll_run = 1
        self.run(4)
        self.settings.ofs_shift += 1
        self.history_growth_window((-1, -1), True)
        self.settings.ofs_shift = RESET.ofs_shift
        if self.records[-1].expected["exp_rollback"] != 1:
            raise SystemExit("FAIL supervisor vectors: growth with intervention off did not roll back")
        self.settings.roll_run = RESET.roll_run
        self.settings.gear_run = RESET.gear_run
        self.run(3)
        for name in ("growth_history_ignored", "jump_direction_unconfirmed", "growth_keeps_gear",
                     "growth_keeps_gear_run"):
            self.expect(name, before)
        self.reset()

    def jumps(self):
        before = self.mark()
        self.settings.gear_run = 2
        self.run(12)
        for _ in range(3):
            self.emit(self.growth_window(0))
            self.run(2)
        # exact bounds of the jump and good comparisons, at REF_SHIFT 0 so that REF is the last residue
        self.settings.ref_shift = 0
        self.run(1)
        growth = self.settings.growth_shift
        for residue in (lambda ref: ref << growth, lambda ref: (ref << growth) + 1, lambda ref: 2 * ref,
                        lambda ref: 2 * ref + 1, lambda ref: ref, lambda ref: max(0, ref - 1)):
            reference = self.reference_units()
            direction = 0 if residue(1) == (1 << growth) + 1 else 1
            self.emit(self.window(residue=min(WORD_MAX, residue(reference)), dir_pos=direction))
        self.settings.ref_shift = RESET.ref_shift
        self.settings.gear_run = RESET.gear_run
        self.expect("jump_without_direction_gear_kept", before)

    # a window whose residue is at least REF and no jump, counted by the gear run
    def counted_window(self, step=1):
        window = self.window(residue=self.reference_units() + step)
        self.emit(window)
        if window.expected["exp_applied"] != 1:
            raise SystemExit("FAIL supervisor vectors: counted gear window not applied")

    def gear_up_to(self, gear, limit):
        for _ in range(limit):
            if self.supervisor.gear >= gear:
                return
            self.counted_window()
        raise SystemExit(f"FAIL supervisor vectors: gear {gear} not reached in {limit} windows")

    # a carried-out load clears the precision watch, so PREC starts again at the residue of the next window
    def clear_precision(self):
        self.emit(self.window(load_pending=1, load_carried=1))

    def gears(self):
        before = self.mark()
        self.clear_precision()
        self.settings.gear_run = 1
        self.settings.skew_shift = 2
        self.settings.skew_shift_max = 5
        self.run(2)
        # up to the top gear 3 and through one run of 8 windows there
        for _ in range(16):
            self.counted_window()
        # a STEP change returns the gear to zero for the window's own solve
        self.settings.skew_shift_max = 7
        for _ in range(7):
            self.counted_window()
        # gear 3 to 4 after GEAR_RUN 3 << 3 counted windows
        self.settings.gear_run = 3
        self.run(10)
        self.gear_up_to(4, 64)
        self.settings.ofs_shift = 3
        self.run(2)
        # a lowered GEAR_RUN below the current gear run, at gear 2
        self.gear_up_to(2, 64)
        self.settings.gear_run = GEAR_RUN_MAX
        for _ in range(10):
            self.counted_window(2)
        self.settings.gear_run = 2
        self.counted_window()
        self.settings.gear_run = 4
        self.run(3)
        self.settings.skew_shift = RESET.skew_shift
        self.settings.skew_shift_max = RESET.skew_shift_max
        self.settings.gear_run = RESET.gear_run
        for name in ("gear_up", "gear_up_doubled", "gear_at_limit", "gear_limit_lowered", "gear_reset_on_step"):
            self.expect(name, before)

    # The gear climbs to 13 through 2^13 - 1 counted windows at GEAR_RUN 1 and
    # to 14 after 15 << 13 more at GEAR_RUN 15, the longest run whose end shows
    # in the gear. The top gear then counts against the limit 15 << 14.
    def gear_ladder(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.settings.skew_shift = 1
        self.settings.skew_shift_max = self.settings.skew_shift + GEAR_TOP
        self.settings.gear_run = 1
        self.run(2)
        self.gear_up_to(GEAR_TOP - 1, 1 << (GEAR_TOP - 1))
        self.settings.gear_run = GEAR_RUN_MAX
        for _ in range((GEAR_RUN_MAX << (GEAR_TOP - 1)) - 1):
            self.counted_window()
        if self.supervisor.gear != GEAR_TOP - 1:
            raise SystemExit("FAIL supervisor vectors: gear left 13 before the end of its run")
        self.counted_window()
        if self.supervisor.gear != GEAR_TOP:
            raise SystemExit("FAIL supervisor vectors: gear 14 not reached at the end of the longest run")
        for _ in range(20):
            self.counted_window()
        self.settings.intv_en = RESET.intv_en
        self.settings.skew_shift = RESET.skew_shift
        self.settings.skew_shift_max = RESET.skew_shift_max
        self.settings.gear_run = RESET.gear_run
        self.run(3)
        self.expect("gear_up_longest", before)
        self.reset()

    def agreement(self):
        before = self.mark()
        self.settings.intv_en = 1
        self.run(6)
        for loop in range(3):
            norms = {}
            bounds = [entry[loop] << self.settings.agree_shift for entry in self.supervisor.history
                      if entry is not None]
            value = min(WORD_MAX, min(bounds) + 1) if bounds else 1
            norms[("residue", "norm_ofs", "norm_gain")[loop]] = value
            self.emit(self.window(**norms))
            self.run(1)
        # bound exactly met
        bounds = [entry[1] << self.settings.agree_shift for entry in self.supervisor.history if entry is not None]
        self.emit(self.window(norm_ofs=min(WORD_MAX, min(bounds))))
        # history restart by a settings change without a STEP change
        self.settings.log2_l = 12
        self.run(4)
        self.settings.log2_l = 13
        self.settings.agree_shift = 0
        self.run(4)
        self.settings.agree_shift = 15
        self.run(3)
        self.emit(self.window(residue=WORD_MAX, norm_ofs=WORD_MAX, norm_gain=WORD_MAX))
        self.settings.agree_shift = 1
        self.settings.intv_en = 0
        self.run(4)
        self.emit(self.window(residue=self.rng.randint(0, WORD_MAX), norm_ofs=WORD_MAX))
        self.settings.intv_en = 1
        self.run(4)
        for name in ("hold_skew", "hold_ofs", "hold_gain", "history_restart", "intervention_off"):
            self.expect(name, before)

    def full_width(self):
        self.settings.intv_en = 0
        self.settings.growth_shift = 7
        self.settings.ref_shift = 0
        self.emit(self.window(residue=WORD_MAX))
        self.emit(self.window(residue=WORD_MAX - 1))
        self.settings.ref_shift = 15
        self.emit(self.window(residue=0))
        self.emit(self.window(residue=WORD_MAX))
        self.settings.growth_shift = 1
        self.emit(self.window(residue=WORD_MAX, dir_pos=1))
        self.emit(self.window(residue=0))
        self.emit(self.window(residue=1, dir_pos=1))
        self.settings.growth_shift = RESET.growth_shift
        self.settings.ref_shift = RESET.ref_shift
        self.run(3)
        self.settings.intv_en = 1

    # ------------------------------------------------------------------------
    # Starved rates, small residues, climb windows and the saturation run
    # ------------------------------------------------------------------------
    def expect_field(self, field, wanted, what):
        got = self.records[-1].expected[field]
        if got != wanted:
            raise SystemExit(f"FAIL supervisor vectors: {what} ({field} {got}, expected {wanted})")

    def expect_none(self, field, first, what):
        if any(window.expected.get(field) for window in self.records[first:] if window.kind == 0):
            raise SystemExit(f"FAIL supervisor vectors: {what}")

    # One window, rejected by its derivative when its rate is starved, with norms that agree with the rates that
    # are checked and exceed twice those of the rates left out. The norms stay as low as that allows, so the
    # precision watches hold nothing.
    def starved_window(self, starved, **changes):
        if self.index % RATES in starved:
            changes.setdefault("deriv_pos", 0)
            changes.setdefault("deriv_exp", 0)
        window = self.window(**changes)
        supervisor = self.supervisor
        for loop, name in enumerate(("residue", "norm_ofs", "norm_gain")):
            if name in changes:
                continue
            entries = [(rate, entry[loop]) for rate, entry in enumerate(supervisor.history)
                       if entry is not None and rate != window.rate]
            checked = [norm for rate, norm in entries if not supervisor.left_out(window, rate)]
            left = [2 * norm + 1 for rate, norm in entries if supervisor.left_out(window, rate)]
            value = max([min(checked)] + left) if checked else max([2000] + left)
            if checked:
                value = min(value, min(checked) << window.settings.agree_shift)
            setattr(window, name, min(WORD_MAX, max(value, 3)))
        self.emit(window)

    def starved_rates(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 1
        self.settings.hold_limit = 2

        # rate 1 rejected from reset: held until its count reaches HOLD_LIMIT, then left out
        holds = []
        for _ in range(6):
            self.starved_window({1})
            holds.append(self.records[-1].expected["exp_hold"])
        if holds != [1, 0, 1, 1, 0, 0]:
            raise SystemExit(f"FAIL supervisor vectors: starved rate 1 holds {holds}")
        for _ in range(45):
            self.starved_window({1})
            self.expect_field("exp_hold", 0, "a loop held with rate 1 left out")

        # rate 1 returns with small norms, so its entry holds the others until it starves again
        self.run(3)
        self.run(1)
        self.emit(self.window(residue=1, norm_ofs=1, norm_gain=1))
        self.starved_window({1})
        self.expect_field("exp_hold", 1, "the returned rate's small entry held nothing")
        for _ in range(6):
            self.starved_window({1})
        self.expect_field("exp_hold", 0, "a starved rate's valid entry still holds")

        # a carried-out load and a settings change clear the history but keep the counts
        self.starved_window({1}, load_pending=1, load_carried=1)
        self.starved_window({1})
        self.starved_window({1})
        self.expect_field("exp_hold", 1, "the rate that measures was not waited for after the load")
        self.starved_window({1})
        self.starved_window({1})
        self.expect_field("exp_hold", 0, "the starved rate was not left out after the load")
        self.settings.log2_l = 12
        self.starved_window({1})
        self.settings.log2_l = 13
        for _ in range(3):
            self.starved_window({1})

        # both other rates starved: rate 0 agrees with nothing compared
        for _ in range(9):
            self.starved_window({1, 2})
        self.expect_field("exp_hold", 0, "both other rates left out and a loop held")

        # HOLD_LIMIT 0 leaves no rate out, whatever the count
        self.settings.hold_limit = 0
        for _ in range(48):
            self.starved_window({1})
        self.expect_field("exp_hold", 1, "HOLD_LIMIT 0 left a starved rate out")

        # HOLD_LIMIT 15: the fifteenth miss leaves the rate out, and a lowered limit acts at once
        self.settings.hold_limit = HOLD_LIMIT_MAX
        self.run(4)
        self.settings.log2_l = 12
        self.starved_window({1})
        self.settings.log2_l = 13
        for misses, wanted in ((HOLD_LIMIT_MAX - 1, 1), (HOLD_LIMIT_MAX, 0)):
            while self.supervisor.misses[1] < misses:
                self.starved_window({1})
            if self.index % RATES == 1:
                self.starved_window({1})
            self.starved_window({1})
            self.expect_field("exp_hold", wanted, f"HOLD_LIMIT 15 after {misses} misses")
        self.run(4)
        for _ in range(12):
            self.starved_window({2})
        self.settings.hold_limit = 1
        self.starved_window({2})
        self.starved_window({2})
        self.settings.hold_limit = RESET.hold_limit

        # reset clears the counts, so the starved rate holds the loops again
        self.reset()
        self.settings.intv_en = 1
        for _ in range(4):
            self.starved_window({2})
        self.expect_field("exp_hold", 1, "reset kept the miss counts")
        self.run(6)
        for name in ("rate_left_out", "both_left_out", "left_out_valid_entry", "hold_limit_longest",
                     "hold_limit_zero_starved", "hold_limit_short_by_one", "starved_rate_returns",
                     "miss_count_saturated"):
            self.expect(name, before)
        self.reset()

    def small_residues(self):
        before = self.mark()
        for shift, lead, residues in ((2, [1], [3] * 12), (15, [6] + [1] * 5, [2] * 12),
                                      (2, [4, 5, 6, 5, 4, 3], [4] * 6 + [6] * 6)):
            self.reset()
            self.settings.intv_en = 0
            self.settings.ref_shift = shift
            first = len(self.records)
            for residue in lead:
                self.emit(self.window(residue=residue, dir_pos=0))
            for residue in residues:
                self.emit(self.window(residue=residue, dir_pos=1))
            self.expect_none("exp_rollback", first, f"small residues at REF_SHIFT {shift} rolled back")
            for _ in range(30):
                self.emit(self.window(residue=self.rng.randint(0, 6), dir_pos=self.rng.randint(0, 1)))
        self.settings.ref_shift = RESET.ref_shift
        self.settings.intv_en = 1
        for name in ("ref_small_shift_2", "ref_small_shift_15", "ref_small_rise", "ref_reaches_residue", "climb"):
            self.expect(name, before)
        self.reset()

    def climbs(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.settings.snap_run = 4

        # at REF_SHIFT 0 REF is the last residue, so the climb bound of 8000 is exactly 9000
        self.settings.ref_shift = 0
        for _ in range(4):
            self.emit(self.window(residue=8000))
        self.emit(self.window(residue=9001, dir_pos=1))
        self.expect_field("exp_snapshot", 0, "a climb window completed a good run")
        for _ in range(3):
            self.emit(self.window(residue=8000))
        self.emit(self.window(residue=9000, dir_pos=1))
        self.expect_field("exp_snapshot", 1, "a window at the climb bound did not complete the good run")

        # growth by 1.05 a window at REF_SHIFT 2 takes no snapshot and orders no rollback
        self.settings.ref_shift = RESET.ref_shift
        first = len(self.records)
        residue = 8000.0
        for _ in range(40):
            residue *= 1.05
            self.emit(self.window(residue=int(residue), dir_pos=1))
        self.expect_none("exp_snapshot", first + 4, "growth by 1.05 took a snapshot")
        self.expect_none("exp_rollback", first, "growth by 1.05 rolled back")

        # growth by 1.02 stays within the margin and is taken as good
        first = len(self.records)
        for _ in range(20):
            residue *= 1.02
            self.emit(self.window(residue=int(residue), dir_pos=1))
        if not any(window.expected["exp_snapshot"] for window in self.records[first:]):
            raise SystemExit("FAIL supervisor vectors: growth by 1.02 took no snapshot")
        self.settings.intv_en = 1
        for name in ("climb", "climb_blocks_good", "climb_bound_met"):
            self.expect(name, before)
        self.reset()

    def saturated(self, count, **changes):
        for _ in range(count):
            self.emit(self.window(saturate=1, **changes))

    def saturation_runs(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.settings.ofs_en = self.settings.gain_en = 0
        self.run(6)

        # ROLL_RUN held skew updates order a rollback, one fewer does not
        self.saturated(2)
        self.expect_field("exp_rollback", 0, "saturation run rolled back early")
        self.saturated(1)
        self.expect_field("exp_rollback", 1, "saturation run did not roll back at ROLL_RUN")
        self.run(6)

        # an applied window clears the run; frozen, rejected, held and refused-load windows leave it
        self.saturated(2)
        self.run(1)
        self.saturated(2)
        self.settings.freeze = 1
        self.saturated(1)
        self.settings.freeze = 0
        self.saturated(1, bad=1)
        self.saturated(1, load_pending=1, load_carried=0)
        self.settings.skew_en = 0
        self.settings.ofs_en = 1
        self.saturated(1)
        self.settings.skew_en = 1
        self.settings.ofs_en = 0
        self.expect_field("exp_rollback", 0, "a window that kept the run rolled back")
        self.saturated(1)
        self.expect_field("exp_rollback", 1, "a kept run did not roll back")
        self.run(4)

        # a carried-out load clears the run
        self.saturated(2)
        self.emit(self.window(load_pending=1, load_carried=1))
        self.run(3)
        self.saturated(2)
        self.expect_field("exp_rollback", 0, "the run outlived a carried-out load")
        self.run(2)

        # a lowered ROLL_RUN below the running count fires at the next held update
        self.settings.roll_run = ROLL_RUN_MAX
        self.saturated(9)
        self.settings.roll_run = 2
        self.saturated(1)
        self.expect_field("exp_rollback", 1, "lowered ROLL_RUN did not fire")
        self.settings.roll_run = RESET.roll_run
        self.run(4)

        # the rollback outranks offset and gain updates that would apply
        self.settings.ofs_en = self.settings.gain_en = 1
        self.saturated(3)
        self.expect_field("exp_ofs", 0, "an offset update applied over a saturation rollback")
        self.run(4)
        self.settings.intv_en = 1
        for name in ("saturation_rollback", "saturation_run_cleared", "saturation_run_kept",
                     "saturation_run_limit_lowered", "saturation_rollback_over_updates", "load_clears_saturation_run"):
            self.expect(name, before)
        self.reset()

    # ------------------------------------------------------------------------
    # Snapshot guard after a rollback
    # ------------------------------------------------------------------------
    def steady_run(self, count, residue, **changes):
        for _ in range(count):
            self.emit(self.window(residue=residue, dir_pos=0, **changes))

    # a snapshot with REF exactly at the given residue, then a rise run, or a saturation run, that rolls back to it
    def guarded_rollback(self, residue, saturation=False):
        self.clear_precision()
        self.settings.ref_shift = 0
        self.settings.snap_run = 1
        self.steady_run(2, residue)
        self.expect_field("exp_snapshot", 1, "the guard sequence took no snapshot")
        self.settings.ref_shift = RESET.ref_shift
        self.settings.snap_run = RESET.snap_run
        if saturation:
            self.saturated(self.settings.roll_run)
        else:
            self.steady_run(2, residue)
            self.rise_run_to(2 * self.settings.roll_run)
        self.expect_rollback(True, "the guard sequence did not roll back")

    def snapshot_window(self, first):
        return next((number for number, window in enumerate(self.records[first:])
                     if window.expected.get("exp_snapshot")), None)

    # above REF + (REF >> 3) and at most REF + (REF >> 1), with a positive direction
    def climb_window(self):
        reference = self.supervisor.reference
        low = self.above(reference + (reference >> 3))
        high = max(low, self.at_most(reference + (reference >> 1)))
        return self.window(residue=self.rng.randint(low, high), dir_pos=1)

    def guards(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0

        # REF far above the held level keeps every good window from the good run, then falls to twice it
        self.guarded_rollback(1000)
        first = len(self.records)
        self.steady_run(6, 40000)
        self.steady_run(12, 1000)
        self.expect_none("exp_snapshot", first, "a snapshot while REF was above twice the held level")
        self.steady_run(8, 1000)
        if self.snapshot_window(first) is None:
            raise SystemExit("FAIL supervisor vectors: REF back at the held level took no snapshot")

        # a residue that stays at four times the held level waits for the guard to run out
        self.guarded_rollback(1000)
        first = len(self.records)
        self.steady_run(GUARD_SCALE << self.settings.ref_shift, 4000)
        self.expect_none("exp_snapshot", first, "a snapshot before the guard ran out")
        self.steady_run(self.settings.snap_run, 4000)
        self.expect_field("exp_snapshot", 1, "no snapshot by the first good run after the guard")

        # climb windows do not count
        self.guarded_rollback(1000)
        first = len(self.records)
        self.steady_run(20, 4000)
        for _ in range(20):
            self.emit(self.climb_window())
        self.expect_none("exp_rollback", first, "the climb windows rolled back")
        level = self.reference_units()
        self.steady_run(11, level)
        self.expect_none("exp_snapshot", first, "climb windows counted toward the guard")
        self.steady_run(1 + self.settings.snap_run, level)
        if self.snapshot_window(first) is None:
            raise SystemExit("FAIL supervisor vectors: no snapshot after the guard with climb windows")

        # frozen, rejected and held windows do not count, and a rollback in the guard starts it again
        self.guarded_rollback(1000)
        first = len(self.records)
        self.steady_run(20, 4000)
        self.settings.freeze = 1
        self.steady_run(3, 4000)
        self.settings.freeze = 0
        self.steady_run(2, 4000, bad=1)
        self.steady_run(2, 4000, saturate=1)
        self.steady_run(12, 4000)
        self.expect_none("exp_snapshot", first, "frozen, rejected or held windows counted toward the guard")
        self.steady_run(self.settings.snap_run, 4000)
        self.expect_field("exp_snapshot", 1, "the guard outlived its counted windows")
        self.guarded_rollback(1000)
        first = len(self.records)
        self.steady_run(20, 4000)
        self.rise_run_to(2 * self.settings.roll_run)
        self.expect_rollback(True, "no rollback within the guard")
        self.steady_run((GUARD_SCALE << self.settings.ref_shift) + self.settings.snap_run - 1, 8000)
        self.expect_none("exp_snapshot", first, "a rollback did not restart the guard")
        self.steady_run(1, 8000)

        # REF exactly at twice the held level and one above it, near the top of RES
        top = (1 << 31) - 1
        self.guarded_rollback(top, saturation=True)
        self.settings.ref_shift = 0
        first = len(self.records)
        self.steady_run(1 + self.settings.snap_run, 2 * top)
        self.expect_field("exp_snapshot", 1, "REF at twice the held level was refused")
        self.guarded_rollback(top, saturation=True)
        self.settings.ref_shift = 0
        first = len(self.records)
        self.steady_run(2, 2 * top)
        self.settings.ref_shift = 15
        self.steady_run(6, 2 * top + 1)
        self.expect_none("exp_snapshot", first, "REF one above twice the held level took a snapshot")
        self.settings.ref_shift = RESET.ref_shift
        self.steady_run(GUARD_SCALE << self.settings.ref_shift, 2 * top + 1)

        # held levels whose bound needs all 48 bits, after a saturation run
        for level in (1 << 31, WORD_MAX):
            self.guarded_rollback(level, saturation=True)
            self.steady_run(1 + self.settings.snap_run, WORD_MAX)
            self.expect_field("exp_snapshot", 1, f"REF below the 48-bit bound of {level} was refused")

        # a lowered REF_SHIFT ends a longer guard at the next applied window
        self.guarded_rollback(1000)
        self.settings.ref_shift = 3
        self.steady_run(40, 4000)
        self.settings.ref_shift = RESET.ref_shift
        self.steady_run(1 + self.settings.snap_run, 4000)
        self.expect_field("exp_snapshot", 1, "a lowered REF_SHIFT did not end the guard")

        # the limit reached in the window that orders a rollback: the rollback turns the guard on again
        self.guarded_rollback(1000)
        self.settings.ref_shift = 3
        self.steady_run(40, 4000)
        self.rise_run_to(2 * self.settings.roll_run - 1)
        self.settings.ref_shift = RESET.ref_shift
        self.rise_run_to(1)
        self.expect_rollback(True, "no rollback at the guard's limit")
        first = len(self.records)
        self.steady_run(8, 4000)
        self.expect_none("exp_snapshot", first, "the guard's limit outranked the rollback")
        self.steady_run(GUARD_SCALE << self.settings.ref_shift, 4000)

        # a carried-out load ends the guard and clears the held level, so a rollback to it waits the whole guard
        self.guarded_rollback(1000)
        self.steady_run(4, 4000)
        self.emit(self.window(residue=4000, dir_pos=0, load_pending=1, load_carried=1))
        self.steady_run(2, 50)
        self.rise_run_to(2 * self.settings.roll_run)
        self.expect_rollback(True, "no rollback after the load")
        first = len(self.records)
        self.steady_run(GUARD_SCALE << self.settings.ref_shift, 1)
        self.expect_none("exp_snapshot", first, "a snapshot within the guard of a loaded snapshot")
        self.steady_run(self.settings.snap_run, 1)
        self.expect_field("exp_snapshot", 1, "no snapshot after the guard of a loaded snapshot")

        self.settings.intv_en = 1
        for name in ("guard_blocks_good", "guard_bound_met", "guard_snapshot", "guard_expired", "guard_limit_lowered",
                     "guard_restarted", "guard_load_clears", "guard_kept_frozen", "guard_kept_rejected",
                     "guard_kept_unapplied", "guard_climb_not_counted", "guard_limit_meets_rollback"):
            self.expect(name, before)
        self.reset()

    # ------------------------------------------------------------------------
    # Precision watches
    # ------------------------------------------------------------------------
    def expect_state(self, condition, what):
        if not condition:
            raise SystemExit(f"FAIL supervisor vectors: {what}")

    def expect_deficit_hold(self, held, what):
        window = self.records[-1]
        hold_bits = 0x7 << CAUSE_HOLD
        if held:
            self.expect_state(window.expected["exp_cause"] & hold_bits == hold_bits and
                              not (window.expected["exp_skew"] or window.expected["exp_ofs"] or
                                   window.expected["exp_gain"] or window.expected["exp_saturate"]), what)
        else:
            self.expect_state(window.expected["exp_cause"] & hold_bits == 0, what)

    # the residue at which a ready window just carries a residue deficit, or just does not
    def deficit_edge(self, over):
        level = (self.supervisor.precision + (1 << REF_FRAC) - 1) >> REF_FRAC
        edge = 1 << (clog2(level) + JUMP_SHIFT)
        return edge + 1 if over else edge

    def deficit_gears(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.settings.skew_shift, self.settings.skew_shift_max = 1, 12

        # a gear of 2 or more, then held there
        self.settings.gear_run = 1
        self.steady_run(6, 1000)
        self.settings.gear_run = GEAR_RUN_MAX
        gear = self.supervisor.gear
        self.expect_state(gear >= 2, "the gear did not rise before the deficit windows")

        # the first deficit window saves the gear and keeps it, the second raises it
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.expect_deficit_hold(True, "the first deficit window was not held")
        self.expect_field("exp_gear", gear, "the first deficit window changed the gear")
        self.expect_field("exp_ready", 1, "a deficit window did not load the solver's reference")
        level = (self.supervisor.precision + (1 << REF_FRAC) - 1) >> REF_FRAC
        residue = 64 * level
        deficit = clog2(residue) - clog2(level) - JUMP_SHIFT
        self.emit(self.window(residue=residue, dir_pos=0))
        self.expect_deficit_hold(True, "the second deficit window was not held")
        raised = max(gear, min(2 * (deficit + JUMP_SHIFT), self.settings.skew_shift_max - self.settings.skew_shift))
        self.expect_field("exp_gear", raised, "the second deficit window did not raise the gear")

        # a confirmed window with a deficit restores the saved gear and restarts REF
        residue = self.deficit_edge(True) * 8
        self.emit(self.window(residue=residue, dir_pos=1))
        self.expect_deficit_hold(False, "a confirmed window was held")
        self.expect_field("exp_gear", gear, "a confirmed window did not restore the saved gear")
        self.expect_field("exp_applied", 1, "a confirmed window was not applied")
        self.expect_state(self.supervisor.reference == residue << REF_FRAC, "a restoring window did not restart REF")

        # the residue edge of the deficit, below and above
        self.steady_run(4, 1000)
        self.emit(self.window(residue=self.deficit_edge(False), dir_pos=0))
        self.expect_deficit_hold(False, "a window at the deficit edge was held")
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.expect_deficit_hold(True, "a window past the deficit edge was not held")

        # a deficit window whose skew update saturates is held but not watched, and REF stays
        reference = self.supervisor.reference
        self.emit(self.window(residue=self.deficit_edge(True) * 4, dir_pos=0, saturate=7))
        self.expect_deficit_hold(True, "a saturating deficit window was not held")
        self.expect_state(self.supervisor.reference == reference, "a saturating deficit window moved REF")

        # the raise is limited to SKEW_SHIFT_MAX - SKEW_SHIFT
        self.settings.skew_shift_max = 4
        self.steady_run(3, 1000)
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.emit(self.window(residue=WORD_MAX, dir_pos=0))
        self.expect_field("exp_gear", 3, "the deficit raise passed SKEW_SHIFT_MAX - SKEW_SHIFT")
        self.settings.skew_shift_max = RESET.skew_shift_max
        self.settings.gear_run = RESET.gear_run
        self.settings.intv_en = 1
        self.run(3)
        for name in ("deficit_saves_gear", "deficit_raises_gear", "deficit_restores_gear",
                     "restore_restarts_reference", "deficit_hold_watched", "deficit_hold_saturated",
                     "deficit_gear_at_limit", "deficit_hold_intervention_off", "step_change_drops_saved"):
            self.expect(name, before)
        self.reset()

    # a residue with a residue deficit of exactly d > 0 against the current PREC
    def deficit_residue(self, deficit):
        level = (self.supervisor.precision + (1 << REF_FRAC) - 1) >> REF_FRAC
        return (1 << (clog2(level) + JUMP_SHIFT + deficit - 1)) + 1

    # a directed window whose distance lies the given amount past P << 2, or within a quarter of its size
    def directed_window(self, deficit, past, near=0, **changes):
        residue = self.deficit_residue(deficit) if deficit else changes.pop("residue")
        gap = min(self.gap_max, max(0, (self.precision_units() << NEAR_SHIFT) + past))
        return self.window(residue=residue, dir_pos=1, gap=gap, near=near, **changes)

    def confirmations(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0
        self.settings.skew_shift, self.settings.skew_shift_max = 1, 12
        supervisor = self.supervisor

        # a gear of 2 or more, then held there
        self.settings.gear_run = 1
        self.steady_run(6, 1000)
        self.settings.gear_run = GEAR_RUN_MAX
        gear = supervisor.gear
        self.expect_state(gear >= 2, "the gear did not rise before the confirmation windows")

        # directed windows that scatter: applied up to d = 2 before any hold, held above it
        for deficit in (1, 2):
            self.emit(self.directed_window(deficit, 1))
            self.expect_deficit_hold(False, f"a directed window with d = {deficit} and no SAVED was held")
            self.expect_field("exp_applied", 1, f"a directed window with d = {deficit} was not applied")
            self.expect_field("exp_gear", gear, "an applied directed window changed the gear")
            self.steady_run(3, 1000)
        self.emit(self.directed_window(3, 1))
        self.expect_deficit_hold(True, "a directed window with d = 3 was not held")
        self.expect_field("exp_gear", gear, "the first held directed window changed the gear")
        self.expect_state(supervisor.saved_valid and supervisor.saved_gear == gear,
                          "a held directed window saved no gear")

        # with SAVED valid a directed window is held at any deficit and leaves the gear, an undirected one raises it
        self.emit(self.directed_window(1, 1))
        self.expect_deficit_hold(True, "a directed window with SAVED valid was not held")
        self.expect_field("exp_gear", gear, "a held directed window raised the gear")
        self.emit(self.window(residue=self.deficit_residue(1), dir_pos=0))
        self.expect_deficit_hold(True, "an undirected deficit window was not held")
        raised = supervisor.gear
        self.expect_state(raised > gear, "an undirected held window did not raise the gear")
        self.emit(self.directed_window(2, 1))
        self.expect_field("exp_gear", raised, "a held directed window moved a raised gear")

        # G exactly at P << 2 confirms and restores, with PREC at R and KREF at k
        k = supervisor.kref - 1
        window = self.directed_window(1, 0, deriv_exp=k)
        self.emit(window)
        self.expect_deficit_hold(False, "a window with G at P << 2 was held")
        self.expect_field("exp_gear", gear, "a window with G at P << 2 did not restore the gear")
        self.expect_state(not supervisor.saved_valid and supervisor.precision == window.residue << REF_FRAC and
                          supervisor.kref == k and supervisor.kref_count == 0,
                          "a restore did not restart PREC, KREF and its count")
        self.expect_state(supervisor.reference == window.residue << REF_FRAC, "a restore did not restart REF")

        # one past P << 2 is not near, and a quarter of the size confirms whatever G is
        self.steady_run(4, window.residue)
        self.emit(self.window(residue=self.deficit_residue(1), dir_pos=0))
        self.expect_state(supervisor.saved_valid, "no gear saved before the distance edge")
        self.emit(self.directed_window(1, 1))
        self.expect_deficit_hold(True, "a window with G one past P << 2 was not held")
        self.emit(self.directed_window(2, self.gap_max, near=1))
        self.expect_deficit_hold(False, "a window within a quarter of its size was held")
        self.expect_state(not supervisor.saved_valid, "a window within a quarter of its size did not restore")
        self.emit(self.directed_window(1, -1))
        self.expect_deficit_hold(False, "a window with G below P << 2 was held")

        # A confirmed window without a deficit keeps SAVED below PREC and restores at R >= PREC. The two held
        # windows save the gear and raise it, so the restore shows in the gear.
        self.steady_run(16, 1000)
        self.emit(self.window(residue=self.deficit_residue(1), dir_pos=0))
        self.emit(self.window(residue=self.deficit_residue(2), dir_pos=0))
        saved = supervisor.saved_gear
        raised = supervisor.gear
        self.expect_state(supervisor.saved_valid and raised > saved, "no raised gear before the restores")
        self.emit(self.directed_window(0, 0, residue=self.precision_units() - 1))
        self.expect_deficit_hold(False, "a confirmed window without a deficit was held")
        self.expect_field("exp_gear", raised, "a confirmed window below PREC without a deficit restored")
        self.emit(self.directed_window(0, 0, residue=self.precision_units()))
        self.expect_state(not supervisor.saved_valid, "a confirmed window at PREC without a deficit did not restore")
        self.expect_field("exp_gear", saved, "a restore at PREC did not restore the gear")
        self.steady_run(4, 1000)
        self.settings.gear_run = RESET.gear_run
        self.settings.intv_en = 1
        self.run(3)
        for name in ("directed_small_deficit_applied", "directed_wide_deficit_held", "directed_hold_keeps_gear",
                     "gap_at_bound", "gap_over_bound", "gap_near_size", "directed_not_near", "restore_at_precision",
                     "confirmed_below_precision_kept", "restore_restarts_precision"):
            self.expect(name, before)
        self.reset()

    def derivative_references(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0

        # KREF follows the highest k, and a window two below it is held
        self.steady_run(3, 1000)
        self.emit(self.window(residue=1000, deriv_exp=40))
        self.emit(self.window(residue=1000, deriv_exp=39, dir_pos=1))
        self.expect_deficit_hold(False, "a window one below KREF was held")
        self.emit(self.window(residue=1000, deriv_exp=38, dir_pos=1))
        self.expect_deficit_hold(True, "a window two below KREF was not held")
        self.expect_state(self.supervisor.saved_valid, "the first deficit window saved no gear")

        # 16 ready windows below KREF forget it by one and leave SAVED as it is
        saved = self.supervisor.saved_gear
        count = self.supervisor.kref_count
        for number in range(count, KREF_FORGET):
            self.expect_state(self.supervisor.kref == 40 and self.supervisor.saved_valid,
                              f"KREF or SAVED dropped after {number} windows below it")
            self.emit(self.window(residue=1000, deriv_exp=39))
            self.expect_deficit_hold(False, "a window one below KREF was held")
        self.expect_state(self.supervisor.kref == 39 and self.supervisor.saved_valid and
                          self.supervisor.saved_gear == saved,
                          "KREF was not forgotten by one after 16 windows below it, or SAVED went with it")

        # so the next deficit window raises the gear instead of saving it
        gear = self.supervisor.gear
        self.emit(self.window(residue=1000, deriv_exp=37, dir_pos=1))
        self.expect_deficit_hold(True, "a window two below the lowered KREF was not held")
        self.expect_field("exp_gear", max(gear, 2 * (1 + JUMP_SHIFT)), "the exponent deficit raised the gear wrongly")
        self.expect_state(self.supervisor.saved_gear == saved, "a deficit window after the forgetting saved the gear")

        # and a confirmed window at k = KREF - 1 with R >= PREC restores the gear saved before the fall
        self.emit(self.window(residue=self.precision_units(), deriv_exp=38, dir_pos=1, gap=0))
        self.expect_deficit_hold(False, "a confirmed window after the forgetting was held")
        self.expect_field("exp_gear", saved, "a confirmed window after the forgetting did not restore the gear")
        self.expect_state(not self.supervisor.saved_valid and self.supervisor.kref == 38,
                          "a restore after the forgetting kept SAVED or KREF")
        self.steady_run(3, 1000)
        self.settings.intv_en = 1
        for name in ("kref_raised", "kref_forget", "kref_forget_keeps_saved", "restore_after_kref_forget",
                     "deficit_exponent"):
            self.expect(name, before)
        self.reset()

    # PREC 900 rises once to 956.25 in the window that saves the gear and stays there while SAVED is valid, where
    # rising twice more would pass 1024. A fall while SAVED is valid, and a rise in a window whose STEP change drops
    # SAVED, each cross a power of two too. Every level is read back through the deficit edge.
    def saved_precision(self):
        self.reset()
        before = self.mark()
        supervisor = self.supervisor
        self.settings.intv_en = 0
        self.settings.gear_run = GEAR_RUN_MAX
        self.steady_run(4, 900)
        self.expect_state(supervisor.precision == 900 << REF_FRAC, "PREC did not settle at 900")

        self.emit(self.window(residue=4097, dir_pos=0))
        self.expect_deficit_hold(True, "a residue of 4097 against PREC 900 was not held")
        self.expect_state(supervisor.saved_valid and supervisor.precision == (900 << REF_FRAC) + (900 << 11),
                          "the saving window did not raise PREC by a sixteenth")
        self.steady_run(2, 2000)
        self.expect_state(supervisor.precision == (900 << REF_FRAC) + (900 << 11), "PREC rose while SAVED was valid")
        self.emit(self.window(residue=4097, dir_pos=0))
        self.expect_deficit_hold(True, "a residue of 4097 against a kept PREC of 956.25 was not held")
        self.expect_state(supervisor.saved_valid, "a held window dropped SAVED")

        # falling to 483.125 while SAVED is valid, then read back at 2048 and 2049
        self.emit(self.window(residue=10, dir_pos=0))
        self.expect_state(supervisor.precision == 15831040, "PREC did not fall by half its distance")
        self.emit(self.window(residue=2048, dir_pos=0))
        self.expect_deficit_hold(False, "a residue of 2048 against PREC 483.125 was held")
        self.emit(self.window(residue=2049, dir_pos=0))
        self.expect_deficit_hold(True, "a residue of 2049 against PREC 483.125 was not held")

        # a STEP change drops SAVED before its own window, so PREC rises to 513.32 and 2049 is no deficit
        self.expect_state(supervisor.saved_valid and supervisor.precision == 15831040, "PREC or SAVED moved")
        self.settings.skew_shift_max -= 1
        self.steady_run(1, 2000)
        self.expect_state(not supervisor.saved_valid and supervisor.precision == 15831040 + (15831040 >> 4),
                          "PREC did not rise in the window of a STEP change")
        self.emit(self.window(residue=2049, dir_pos=0))
        self.expect_deficit_hold(False, "a residue of 2049 after the rise was held")
        self.settings.skew_shift_max = RESET.skew_shift_max
        self.settings.gear_run = RESET.gear_run
        self.steady_run(3, 1000)
        self.settings.intv_en = 1
        for name in ("prec_kept_saved", "prec_fall_saved", "prec_rise_after_step_change", "step_change_drops_saved"):
            self.expect(name, before)
        self.reset()

    def precision_levels(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0

        # PREC set by the first ready window, falling by half its distance and rising by a sixteenth at most;
        # each level is read back through the deficit edge of the next window
        self.emit(self.window(residue=1000))
        for residue in (400, 390, None, 2000, 5000, 100, None, 101, 3):
            if residue is None:
                residue = (self.supervisor.precision + (self.supervisor.precision >> 5)) >> REF_FRAC
            self.emit(self.window(residue=residue))
            over = self.rng.randint(0, 1)
            self.emit(self.window(residue=self.deficit_edge(over), dir_pos=0))
            self.expect_deficit_hold(over, f"deficit edge after a residue of {residue}")
            if over:
                self.emit(self.window(residue=self.deficit_edge(0), dir_pos=1))
        self.emit(self.window(residue=0))
        self.emit(self.window(residue=WORD_MAX, dir_pos=0))
        self.expect_deficit_hold(True, "a full-scale residue after a zero one was not held")

        # A rise to a residue of 1024 from 964, whose sixteenth would overshoot it by a quarter, leaves PREC at
        # exactly 1024, so a residue of 8000 carries a deficit of one
        self.emit(self.window(residue=100, load_pending=1, load_carried=1))
        for residue in (964, 1024):
            self.emit(self.window(residue=residue))
        self.expect_state(self.supervisor.precision == 1024 << REF_FRAC, "PREC not capped at the residue")
        self.emit(self.window(residue=8000, dir_pos=0))
        self.expect_deficit_hold(True, "a residue of 8000 after PREC capped at 1024 was not held")

        # the same cap at the top of RES, where the sixteenth passes 2^32 - 1 by a fraction
        top_start = (WORD_MAX * 16) // 17
        self.emit(self.window(residue=100, load_pending=1, load_carried=1))
        for residue in (top_start + 1, top_start, WORD_MAX):
            self.emit(self.window(residue=residue, dir_pos=1))
        self.expect_state(self.supervisor.precision == WORD_MAX << REF_FRAC, "PREC not capped at the top of RES")
        self.steady_run(4, 1000)
        self.settings.intv_en = 1
        for name in ("prec_set", "prec_fall", "prec_rise_limited", "prec_rise_to_residue"):
            self.expect(name, before)
        self.reset()

    def precision_clearing(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 0

        # a STEP change drops SAVED, so the next deficit window saves the gear instead of raising it
        self.settings.gear_run = GEAR_RUN_MAX
        self.steady_run(4, 1000)
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.expect_state(self.supervisor.saved_valid, "no gear saved")
        self.settings.gain_shift += 1
        self.steady_run(1, 1000)
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.expect_deficit_hold(True, "a deficit window after a STEP change was not held")
        self.expect_field("exp_gear", 0, "a deficit window after a STEP change raised the gear")
        self.settings.gain_shift = RESET.gain_shift
        self.settings.gear_run = RESET.gear_run

        # a carried-out load clears PREC, SAVED and LAST: the next window sets PREC and is not held
        self.steady_run(2, 1000)
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.emit(self.window(residue=1000, load_pending=1, load_carried=1))
        self.emit(self.window(residue=WORD_MAX >> 4, dir_pos=1))
        self.expect_deficit_hold(False, "the first window after a load was held")
        self.expect_state(not self.supervisor.saved_valid, "a load kept SAVED")
        self.steady_run(2, WORD_MAX >> 4)

        # a refused load leaves them
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.emit(self.window(residue=1000, load_pending=1, load_carried=0))
        self.expect_state(self.supervisor.saved_valid and self.supervisor.precision_valid, "a refused load cleared")

        # a rollback, here by the saturation run, clears them
        self.settings.roll_run = 1
        self.steady_run(3, 1000)
        self.emit(self.window(residue=self.deficit_edge(True), dir_pos=0))
        self.expect_state(self.supervisor.saved_valid, "no gear saved before the rollback")
        self.emit(self.window(residue=1000, saturate=1))
        self.expect_rollback(True, "a saturating window did not roll back at ROLL_RUN 1")
        self.expect_state(not (self.supervisor.precision_valid or self.supervisor.saved_valid or
                               self.supervisor.last_valid), "a rollback kept the precision watch")
        self.emit(self.window(residue=WORD_MAX >> 2, dir_pos=1))
        self.expect_deficit_hold(False, "the first window after a rollback was held")
        self.settings.roll_run = RESET.roll_run
        self.steady_run(3, 1000)
        self.settings.intv_en = 1
        for name in ("precision_cleared_by_load", "precision_cleared_by_rollback", "step_change_drops_saved"):
            self.expect(name, before)
        self.reset()

    def loop_precisions(self):
        self.reset()
        before = self.mark()
        self.settings.intv_en = 1
        self.settings.agree_shift = 15
        self.settings.hold_limit = 0
        for _ in range(6):
            self.emit(self.window(residue=1000, norm_ofs=100, norm_gain=100, ofs_dir_pos=1, gain_dir_pos=1))

        # a norm far above its level holds that loop alone unless the direction and the other rates confirm it
        for loop, name in ((1, "norm_ofs"), (2, "norm_gain")):
            other = "norm_gain" if loop == 1 else "norm_ofs"
            direction = ("ofs_dir_pos", "gain_dir_pos")[loop - 1]
            self.emit(self.window(residue=1000, **{name: 100000, other: 100, direction: 0}))
            self.expect_field("exp_cause", 1 << (CAUSE_HOLD + loop), f"{LOOPS[loop]} precision hold")
            self.emit(self.window(residue=1000, **{name: 100000, other: 100, direction: 1}))
            self.expect_field("exp_cause", 0, f"{LOOPS[loop]} confirmed change held")
            for _ in range(40):
                self.emit(self.window(residue=1000, norm_ofs=100, norm_gain=100))

        # a norm of 1024 after 964 caps the level at exactly 1024, so a norm of 8193 is held
        for loop, name in ((1, "norm_ofs"), (2, "norm_gain")):
            other = "norm_gain" if loop == 1 else "norm_ofs"
            direction = ("ofs_dir_pos", "gain_dir_pos")[loop - 1]
            self.emit(self.window(residue=1000, load_pending=1, load_carried=1))
            self.emit(self.window(residue=1000, **{name: 964, other: 100}))
            self.emit(self.window(residue=1000, **{name: 1024, other: 100}))
            self.expect_state(self.supervisor.loop_precision[loop - 1] == 1024 << REF_FRAC,
                              f"{LOOPS[loop]} level not capped at the norm")
            self.emit(self.window(residue=1000, **{name: 8193, other: 100, direction: 0}))
            self.expect_field("exp_cause", 1 << (CAUSE_HOLD + loop),
                              f"{LOOPS[loop]} norm of 8193 after a level of 1024")
            self.run(6, residue=1000, norm_ofs=100, norm_gain=100)

        # the same cap at the top of the norms
        top_start = (WORD_MAX * 16) // 17
        self.emit(self.window(residue=1000, load_pending=1, load_carried=1))
        for norm in (top_start + 1, top_start, WORD_MAX):
            self.emit(self.window(residue=1000, norm_ofs=norm, norm_gain=norm))
        for index in range(2):
            self.expect_state(self.supervisor.loop_precision[index] == WORD_MAX << REF_FRAC,
                              "level not capped at the top of the norms")
        self.emit(self.window(residue=1000, load_pending=1, load_carried=1))
        self.run(6, residue=1000, norm_ofs=100, norm_gain=100)

        # other rates whose norms lie more than the agreement factor above, and a left-out rate, confirm nothing
        self.settings.agree_shift = 2
        self.run(3, residue=1000, norm_ofs=100, norm_gain=100)
        while self.index % RATES != 1:
            self.emit(self.window(residue=1000, norm_ofs=100, norm_gain=100))
        self.run(2, residue=1000, norm_ofs=100, norm_gain=100000)
        self.emit(self.window(residue=1000, norm_ofs=100, norm_gain=2000, gain_dir_pos=1))
        self.expect_field("exp_cause", 1 << (CAUSE_HOLD + 2), "a gain norm below the agreement factor confirmed")
        for _ in range(30):
            self.emit(self.window(residue=1000, norm_ofs=100, norm_gain=100))
        self.settings.agree_shift = 15
        self.settings.hold_limit = 2
        for _ in range(9):
            self.starved_window({1}, norm_ofs=100, norm_gain=100)
        for _ in range(3):
            self.starved_window({1}, norm_ofs=100000, norm_gain=100, ofs_dir_pos=1)

        # frozen and pending-load windows still compare, and intervention off leaves the state alone
        self.settings.freeze = 1
        self.run(3, residue=1000, norm_ofs=100, norm_gain=100)
        self.settings.freeze = 0
        self.settings.intv_en = 0
        self.run(3, residue=1000, norm_ofs=1 << 30, norm_gain=1 << 30)
        self.settings.intv_en = 1
        self.run(3, residue=1000, norm_ofs=100, norm_gain=100)
        self.emit(self.window(residue=1000, norm_ofs=0, norm_gain=0))
        self.settings.agree_shift = RESET.agree_shift
        self.settings.hold_limit = RESET.hold_limit
        self.run(3)
        for name in ("ofs_precision_hold", "ofs_precision_confirmed", "gain_precision_hold", "gain_precision_confirmed",
                     "ofs_precision_adds_hold", "gain_precision_adds_hold", "ofs_precision_hold_unchecked",
                     "loop_precision_while_still"):
            self.expect(name, before)
        self.reset()

    # ------------------------------------------------------------------------
    # Random windows
    # ------------------------------------------------------------------------
    def random_settings(self):
        rng = self.rng
        s = self.settings
        choice = rng.randrange(12)
        if choice == 0:
            s.freeze = int(rng.random() < 0.15)
        elif choice == 1:
            s.skew_en, s.ofs_en, s.gain_en = (int(rng.random() < 0.8) for _ in range(3))
        elif choice == 2:
            s.intv_en = int(rng.random() < 0.8)
        elif choice == 3:
            s.skew_shift = rng.randint(1, 15)
            s.skew_shift_max = rng.randint(s.skew_shift, 15)
        elif choice == 4:
            s.ofs_shift, s.gain_shift = rng.randint(1, 15), rng.randint(1, 15)
        elif choice == 5:
            s.ref_shift, s.growth_shift = rng.randint(0, 15), rng.randint(1, 7)
        elif choice == 6:
            s.snap_run, s.roll_run, s.gear_run = rng.randint(1, 15), rng.randint(1, 15), rng.randint(1, 15)
        elif choice == 7:
            s.agree_shift = rng.randint(0, 15)
            s.hold_limit = rng.choice((0, 1, 2, 2, 3, HOLD_LIMIT_MAX))
        elif choice == 8:
            s.pwr_min_exp = rng.randint(0, 30)
            s.dexp_min = rng.randint(0, 40)
            s.dexp_max = rng.randint(s.dexp_min, 63)
        elif choice == 9:
            s.clip_max = rng.choice((0, 1, 64, 1000, 2**17 - 1))
        elif choice == 10:
            s.log2_l = rng.randint(10, 16)
        else:
            s.ref_shift, s.snap_run, s.roll_run = RESET.ref_shift, RESET.snap_run, RESET.roll_run
            s.gear_run, s.growth_shift = RESET.gear_run, RESET.growth_shift

    def random_residue(self, window):
        rng = self.rng
        scaled = self.supervisor.reference
        reference = self.reference_units()
        grown = self.at_most(scaled << window.settings.growth_shift)
        climb = self.at_most(scaled + (scaled >> 3))
        rise = self.at_most(scaled + (scaled >> 1))
        options = (reference, max(0, reference - 1), reference + 1, 2 * reference, 2 * reference + 1, grown,
                   grown + 1, int(reference * rng.uniform(0.1, 3.0)), grown + rng.randint(1, 1 << 20),
                   rng.randint(0, WORD_MAX), rng.randint(0, 1 << 12), 0, WORD_MAX, climb, climb + 1, rise, rise + 1,
                   rng.randint(0, 6))
        weights = (2, 1, 2, 1, 1, 1, 1, 8, 3, 1, 1, 1, 1, 1, 1, 1, 1, 1)
        return min(WORD_MAX, rng.choices(options, weights)[0])

    # distances around P << 2, the bound of a confirmed window, and anywhere up to M times 2^16 - 1
    def random_gap(self):
        rng = self.rng
        bound = self.precision_units() << NEAR_SHIFT
        options = (0, max(0, bound - 1), bound, bound + 1, rng.randint(0, 2 * bound + 1), rng.randint(0, self.gap_max))
        weights = (1, 2, 3, 3, 3, 2)
        return min(self.gap_max, rng.choices(options, weights)[0])

    def random_norm(self, window, loop):
        rng = self.rng
        bounds = [entry[loop] << window.settings.agree_shift for entry in self.supervisor.history
                  if entry is not None]
        if bounds and rng.random() < 0.85:
            bound = min(bounds)
            value = rng.choice((bound, bound + 1, rng.randint(bound // 4, bound), 3 * bound + 7))
        else:
            value = rng.choice((rng.randint(0, 1 << 16), rng.randint(0, WORD_MAX), WORD_MAX, 0))
        return min(WORD_MAX, value)

    def random_window(self, starved):
        rng = self.rng
        if rng.random() < 0.08:
            self.random_settings()
        s = self.settings
        window = self.window()
        if rng.random() < 0.03:
            window.restart = 1
        if rng.random() < 0.003:
            window.rot_fault = 1
        window.bad = int(rng.random() < 0.03)
        window.stuck = (1 << rng.randrange(self.m)) if rng.random() < 0.03 else 0
        if rng.random() < 0.04:
            window.clip_count = rng.randint(s.clip_max + 1, CLIP_COUNT_MAX)
        if rng.random() < 0.04:
            window.power_exp = rng.randint(-20, s.pwr_min_exp - 1)
        else:
            window.power_exp = rng.randint(min(s.pwr_min_exp, 30), 30)
        if rng.random() < 0.04:
            window.deriv_pos, window.deriv_exp = 0, 0
        elif rng.random() < 0.1:
            window.deriv_exp = min(max(self.supervisor.kref + rng.randint(-3, 2), s.dexp_min), s.dexp_max)
        elif rng.random() < 0.04 and s.dexp_min > 0:
            window.deriv_exp = rng.randint(0, s.dexp_min - 1)
        elif rng.random() < 0.04 and s.dexp_max < 63:
            window.deriv_exp = rng.randint(s.dexp_max + 1, 63)
        window.residue = self.random_residue(window)
        window.dir_pos = int(rng.random() < 0.5)
        window.gap = self.random_gap()
        window.near = int(rng.random() < 0.3)
        window.norm_ofs = self.random_norm(window, 1)
        window.norm_gain = self.random_norm(window, 2)
        window.saturate = rng.choice((0,) * 12 + (1, 2, 4, 7))
        window.load_pending = int(rng.random() < 0.05)
        window.load_carried = int(rng.random() < 0.7)
        if window.rate in starved:
            window.deriv_pos, window.deriv_exp = 0, 0
        self.emit(window)

    def growth_burst(self):
        for _ in range(self.rng.randint(1, self.settings.roll_run + 1)):
            window = self.growth_window(1)
            window.load_pending = int(self.rng.random() < 0.05)
            window.saturate = self.rng.choice((0,) * 6 + (1, 2))
            self.emit(window)

    # Good windows one below KREF, often after a hold that saves the gear, so that KREF falls while SAVED is
    # valid, and sometimes a confirmed window after them that restores the gear
    def forget_burst(self):
        rng = self.rng
        s = self.settings
        s.freeze, s.skew_en, s.dexp_min, s.dexp_max = 0, 1, 0, 63
        if not self.supervisor.precision_valid:
            self.emit(self.window())
        if rng.random() < 0.6:
            self.emit(self.window(residue=min(WORD_MAX, self.deficit_residue(rng.randint(1, 3))), dir_pos=0))
        for _ in range(rng.randint(12, 24)):
            k = max(self.supervisor.kref - 1, 0)
            window = self.window(deriv_exp=k, dir_pos=rng.randint(0, 1), gap=self.random_gap(),
                                 near=int(rng.random() < 0.3))
            if rng.random() < 0.5:
                window.residue = min(WORD_MAX, max(window.residue, self.precision_units() + rng.randint(0, 64)))
            window.saturate = rng.choice((0,) * 12 + (1, 7))
            self.emit(window)
        if rng.random() < 0.5:
            k = max(self.supervisor.kref - rng.randint(0, 1), 0)
            self.emit(self.window(residue=self.precision_units(), deriv_exp=k, dir_pos=1, gap=0))

    # stretches in which every window of one or two rates is rejected
    def random_run(self, count):
        starved, left = set(), 0
        for _ in range(count):
            if self.rng.random() < (0.1 if self.rot_fault else 0.004):
                self.reset()
            if self.rng.random() < 0.01:
                self.growth_burst()
            if self.rng.random() < 0.004:
                self.forget_burst()
            if not left and self.rng.random() < 0.01:
                starved = set(self.rng.sample(range(RATES), self.rng.choice((1, 1, 2))))
                left = self.rng.randint(3, 60)
            left = max(0, left - 1)
            self.random_window(starved if left else set())


COVERAGE = ["cause_alone_%d" % bit for bit in range(6)] + [
    "case_load_carried", "case_load_refused", "case_frozen", "case_disabled", "case_rollback", "case_update",
    "case_rejected", "case_accepted_nothing_applied", "snapshot", "growth", "growth_keeps_gear",
    "growth_keeps_gear_run", "growth_history_ignored",
    "jump_without_direction", "jump_without_direction_gear_kept", "gear_up", "gear_up_doubled", "gear_at_limit",
    "gear_up_longest", "gear_limit_lowered",
    "gear_reset_on_step", "history_restart", "hold_skew", "hold_ofs", "hold_gain", "intervention_off",
    "saturation_held", "rollback_over_saturation", "load_resets_state", "reset", "reference_set",
    "rise", "rise_rollback", "rise_blocks_good", "rise_bound_met", "rise_without_direction", "rise_bound_over_word",
    "rise_breaks_growth_run", "rise_run_broken", "rise_run_cleared_by_jump", "rise_limit_lowered", "rise_longest",
    "load_clears_rise_run", "rate_left_out", "both_left_out", "left_out_valid_entry", "hold_limit_longest",
    "hold_limit_zero_starved", "hold_limit_short_by_one", "starved_rate_returns", "miss_count_saturated", "climb",
    "climb_blocks_good", "climb_bound_met", "ref_small_shift_2", "ref_small_shift_15", "ref_small_rise",
    "ref_reaches_residue", "saturation_rollback", "saturation_run_cleared", "saturation_run_kept",
    "saturation_run_limit_lowered", "saturation_rollback_over_updates", "load_clears_saturation_run",
    "guard_blocks_good", "guard_bound_met", "guard_snapshot", "guard_expired", "guard_limit_lowered",
    "guard_restarted", "guard_load_clears", "guard_kept_frozen", "guard_kept_rejected", "guard_kept_unapplied",
    "guard_climb_not_counted", "guard_limit_meets_rollback", "prec_set", "prec_fall", "prec_rise_limited",
    "prec_rise_to_residue", "prec_fall_saved", "prec_kept_saved", "prec_rise_after_step_change", "kref_raised",
    "kref_forget", "kref_forget_keeps_saved", "restore_after_kref_forget", "deficit_exponent", "deficit_both",
    "deficit_saves_gear", "deficit_raises_gear", "deficit_gear_kept", "deficit_gear_at_limit", "deficit_restores_gear",
    "deficit_confirmed", "restore_restarts_reference", "restore_growth_keeps_reference",
    "directed_small_deficit_applied", "directed_wide_deficit_held", "directed_hold_keeps_gear", "gap_at_bound",
    "gap_over_bound", "gap_near_size", "directed_not_near", "restore_at_precision", "confirmed_below_precision_kept",
    "restore_restarts_precision", "deficit_hold_watched", "deficit_hold_saturated",
    "deficit_hold_intervention_off", "deficit_hold_in_guard", "deficit_hold_snapshot", "deficit_keeps_saturation_run",
    "step_change_drops_saved", "precision_cleared_by_load", "precision_cleared_by_rollback",
    "loop_precision_cleared_by_load", "loop_precision_cleared_by_rollback", "jump_direction_unconfirmed",
    "ofs_precision_hold", "ofs_precision_confirmed",
    "ofs_precision_hold_unchecked", "ofs_precision_adds_hold", "gain_precision_hold", "gain_precision_confirmed",
    "gain_precision_hold_unchecked", "gain_precision_adds_hold", "loop_precision_while_still"]


# the random run must reach these by itself
RANDOM_COVERAGE = ("prec_kept_saved", "prec_fall_saved", "kref_forget_keeps_saved")


def build(m, n, seed, windows):
    sequence = Sequence(m, n, seed)
    sequence.causes_alone()
    sequence.decision_order()
    sequence.snapshots()
    sequence.rollbacks()
    sequence.rises()
    sequence.growth_history()
    sequence.jumps()
    sequence.gears()
    sequence.gear_ladder()
    sequence.agreement()
    sequence.full_width()
    sequence.starved_rates()
    sequence.small_residues()
    sequence.climbs()
    sequence.saturation_runs()
    sequence.guards()
    sequence.deficit_gears()
    sequence.confirmations()
    sequence.derivative_references()
    sequence.precision_levels()
    sequence.saved_precision()
    sequence.precision_clearing()
    sequence.loop_precisions()
    sequence.reset()
    before = sequence.mark()
    sequence.random_run(windows)
    sequence.random_missing = [name for name in RANDOM_COVERAGE if sequence.supervisor.coverage.get(name, 0) <=
                               before.get(name, 0)]
    return sequence


def main():
    parser = argparse.ArgumentParser(description="supervisor unit vectors")
    parser.add_argument("--m", type=int, required=True)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sequence = build(args.m, args.n, args.seed, args.windows)
    coverage = sequence.supervisor.coverage
    missing = [name for name in COVERAGE if not coverage.get(name)]
    with open(args.out, "w") as out:
        out.write(" ".join(RECORD_NAMES) + " end\n")
        for window in sequence.records:
            out.write(record_line(window) + "\n")
    print("supervisor vectors: %d records, coverage %s" %
          (len(sequence.records), " ".join(f"{name}={coverage.get(name, 0)}" for name in COVERAGE)))
    if missing:
        print("FAIL supervisor vectors: no window covers " + " ".join(missing))
        return 1
    if sequence.random_missing:
        print("FAIL supervisor vectors: no random window covers " + " ".join(sequence.random_missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
