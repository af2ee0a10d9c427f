#!/usr/bin/env python3
# ============================================================================
# skw_model.py : bit-accurate transaction model of the calibration block
# ============================================================================

import argparse
import itertools
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from skw_model_arith import (DITHER_SEED, clipped, dither_step, fill, offset_gain, round_shift, saturate, tau_first,
                             tau_second, tau_third, to_signed, unresolved_bits)
from skw_model_filters import load_filters
from skw_model_loop import Coefficients, Loop, diag_words, measure
from skw_model_regs import (COUNTERS, EVENT_DELAY, ID_MAGIC, STATUS_BITS, STATUS_MASK, EventSet, Operation, Timeline,
                            apply_writes, decode, schedule_operations)

FIRST_PRESENTED  = 16
SETTINGS_FRAME   = 48
FIRST_WINDOW     = 64
DECISION_OFFSET  = 208
SWAP_OFFSET      = 240
WINDOW_GAP       = 256
LOCK_TIMEOUT     = 1024
SKIP_LEAD        = 4
RATES            = 3
ESTIMATOR_EVENTS = ("WIN_REJECT", "HOLD")
ROTATION_LEAD    = 3


# ============================================================================
# Scenario reader
# ============================================================================

@dataclass
class Scenario:
    m:          int
    n:          int
    reset:      np.ndarray
    ready:      np.ndarray
    valid:      np.ndarray
    early:      np.ndarray
    words:      np.ndarray
    operations: list
    skips:      list

    @property
    def clocks(self):
        return len(self.reset)


def parse_scenario(path):
    return parse_scenario_text(Path(path).read_text(), str(path))


def parse_scenario_text(text, path="scenario"):
    # a cfg record with the input fraction width announces array inputs, which the array model turns into words
    first = next((line.split() for line in text.split("\n") if line.startswith("cfg")), None)
    if first is None:
        raise ValueError(f"{path}: no cfg record")
    if len(first) > 3:
        return array_scenario(text, path)
    return lane_scenario(text, path)


def array_scenario(text, path):
    from stimulus import read_scenario_text

    parsed = read_scenario_text(text, path)
    operations = []
    for order, entry in enumerate(parsed["ops"]):
        operation = Operation(order=order, clock=entry["clock"], write=entry["kind"] == "w", address=entry["address"])
        if operation.write:
            operation.data, operation.strobe = entry["data"], entry["strobe"]
        operations.append(operation)
    operations.sort(key=lambda op: (op.clock, op.order))
    return Scenario(parsed["m"], parsed["n"], reset=np.asarray(parsed["rst_n"], bool),
                    ready=np.asarray(parsed["tready"], bool), valid=np.asarray(parsed["valid"], bool),
                    early=np.asarray(parsed["early"], bool), words=np.asarray(parsed["word"], np.int64),
                    operations=operations, skips=sorted(parsed["skips"]))


def lane_scenario(text, path):
    m = n = None
    clock_rows, operations, skips = [], [], []
    for number, line in enumerate(text.split("\n"), 1):
        if line.startswith("c "):
            clock_rows.append(line[2:].strip())
            continue
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        kind = fields[0]
        if kind == "a":
            write = fields[2] == "w"
            operation = Operation(order=len(operations), clock=int(fields[1]), write=write,
                                  address=int(fields[3], 16))
            if write:
                operation.data = int(fields[4], 16)
                operation.strobe = int(fields[5], 16)
            operations.append(operation)
        elif kind == "k":
            skips.append(int(fields[1]))
        elif kind == "cfg":
            m, n = int(fields[1]), int(fields[2])
        else:
            raise ValueError(f"{path}:{number}: unknown record {kind!r}")

    # every clock record holds rst_n, tready, valid, early and M words, all hex
    tokens = " ".join(clock_rows).split()
    width = 4 + m
    if len(tokens) != width * len(clock_rows):
        raise ValueError(f"{path}: clock record with a lane count other than {m}")
    table = np.fromiter(map(int, tokens, itertools.repeat(16)), dtype=np.int64, count=len(tokens))
    table = table.reshape(len(clock_rows), width)
    lanes = np.arange(m)
    words = table[:, 4:] & ((1 << n) - 1)
    words -= (words >> (n - 1)) << n
    operations.sort(key=lambda op: (op.clock, op.order))
    return Scenario(m, n, reset=table[:, 0] != 0, ready=table[:, 1] != 0,
                    valid=((table[:, 2:3] >> lanes) & 1).astype(bool),
                    early=((table[:, 3:4] >> lanes) & 1).astype(bool),
                    words=words, operations=operations, skips=sorted(skips))


def reset_epochs(reset):
    # a clock counts when rst_ni was sampled high at the two edges before it and is high in it
    high = reset.astype(bool)
    active = high.copy()
    active[1:] &= high[:-1]
    active[2:] &= high[:-2]
    active[:2] = False
    epochs, epoch_of = [], np.full(len(high), -1, dtype=np.int64)
    edges = np.flatnonzero(np.diff(np.concatenate(([0], active.astype(np.int8), [0]))))
    for first, stop in zip(edges[::2], edges[1::2]):
        epoch_of[first:stop] = len(epochs)
        epochs.append((int(first), int(stop - 1)))
    return active, epochs, epoch_of


# ============================================================================
# Window timeline
# ============================================================================

@dataclass
class Window:
    index:    int
    sample:   int
    start:    int
    length:   int
    settings: object
    dither:   int

    @property
    def rate(self):
        return self.index % RATES

    @property
    def period(self):
        if self.settings.log2_period < self.rate:
            raise ValueError(f"window {self.index}: LOG2_PERIOD {self.settings.log2_period} has no rate "
                             f"{self.rate} period")
        return 1 << (self.settings.log2_period - self.rate)

    @property
    def decision(self):
        return self.start + self.length + DECISION_OFFSET

    @property
    def swap(self):
        return self.start + self.length + SWAP_OFFSET

    @property
    def end(self):
        return self.start + self.length + WINDOW_GAP


# ============================================================================
# Capture and lane stage (clock level)
# ============================================================================

@dataclass
class Capture:
    skip:       np.ndarray
    rot:        np.ndarray
    raw:        np.ndarray
    valid:      np.ndarray
    flags:      np.ndarray
    missing:    np.ndarray
    et_error:   np.ndarray
    rot_error:  np.ndarray
    bad:        np.ndarray
    x:          np.ndarray
    tag:        np.ndarray
    early:      np.ndarray
    clip:       np.ndarray
    arrival:    np.ndarray


def capture_frames(scenario, lock, last, frames, skip, rot, unresolved):
    m, n = scenario.m, scenario.n
    lanes = np.arange(m)
    delay = (lanes >= m // 2).astype(np.int64)
    index = np.arange(frames)
    arrival = lock + index[:, None] + delay[None, :]
    inside = arrival <= last
    clock = np.minimum(arrival, last)

    valid = scenario.valid[clock, lanes] & inside
    raw = np.where(valid, scenario.words[clock, lanes], 0)
    received = scenario.early[clock, lanes]
    missing = inside & ~valid

    # early-termination check against the schedule
    expected = skip[index + 1][:, None] & (lanes[None, :] != rot[index][:, None])
    flags = np.where(valid, received, expected)
    differs = np.any(flags != expected, axis=1)
    skip_pattern = flags.sum(axis=1) == m - 1
    rot_error = differs & skip_pattern
    et_error = differs & ~skip_pattern
    bad = np.any(missing, axis=1) | et_error

    lane_values = np.where(valid, fill(raw, flags, unresolved), 0)
    lane_clip = clipped(raw, n, flags, unresolved) & valid
    order = (lanes[None, :] + rot[index][:, None]) % m
    return Capture(
        skip=skip, rot=rot, raw=raw, valid=valid, flags=flags, missing=missing, et_error=et_error,
        rot_error=rot_error, bad=bad,
        x=np.take_along_axis(lane_values, order, axis=1).reshape(-1),
        tag=order.reshape(-1),
        early=np.take_along_axis(flags, order, axis=1).reshape(-1),
        clip=np.take_along_axis(lane_clip, order, axis=1).reshape(-1),
        arrival=arrival)


# ============================================================================
# Main path (frame level)
# ============================================================================

class MainPath:
    def __init__(self, m, n, filters, x, tag, frames):
        self.m, self.n, self.filters = m, n, filters
        self.x, self.tag = x, tag
        self.total = frames * m
        self.frame_table = np.zeros(frames, dtype=np.int64)
        self.tables = []
        self.add_table(Coefficients.zero(m))
        self.y = np.zeros(self.total, dtype=np.int64)
        self.yc = np.zeros(self.total, dtype=np.int64)
        self.r = np.zeros(self.total + m, dtype=np.int64)
        self.over = np.zeros(self.total, dtype=bool)
        self.yd = np.zeros(self.total, dtype=np.int64)
        self.xf = np.zeros(self.total, dtype=np.int64)
        self.y_front = self.yc_front = self.out_front = 0

    def add_table(self, coefficients):
        # tau3 is zero in a build without the third-order term
        tau = np.array(coefficients.skew, dtype=np.int64)
        tau3 = tau_third(tau) if self.filters.third_order else np.zeros_like(tau)
        self.tables.append({"tau": tau, "tau1": tau_first(tau), "tau2": tau_second(tau), "tau3": tau3,
                            "offset": np.array(coefficients.offset, dtype=np.int64),
                            "gain": np.array(coefficients.gain, dtype=np.int64), "values": coefficients.copy()})
        stacked = {key: np.stack([t[key] for t in self.tables])
                   for key in ("tau1", "tau2", "tau3", "offset", "gain")}
        self.stacked = stacked
        return len(self.tables) - 1

    def coefficient(self, key, first, stop):
        samples = np.arange(first, stop)
        return self.stacked[key][self.frame_table[samples // self.m], self.tag[first:stop]]

    def padded(self, array, first, stop):
        result = np.zeros(stop - first, dtype=np.int64)
        low, high = max(first, 0), min(stop, self.total)
        if high > low:
            result[low - first:high - first] = array[low:high]
        return result

    def advance(self, known_frames):
        filters = self.filters
        target = min(known_frames * self.m, self.total)
        if target > self.y_front:
            first = self.y_front
            self.y[first:target] = offset_gain(self.x[first:target], self.coefficient("offset", first, target),
                                               self.coefficient("gain", first, target))
            self.y_front = target

        reach = filters.coarse_reach
        target = self.total if self.y_front == self.total else max(self.y_front - reach, self.yc_front)
        if target > self.yc_front:
            self.yc[self.yc_front:target] = self.coarse(self.yc_front, target)
            self.yc_front = target

        reach = filters.fine_reach
        target = self.total if self.yc_front == self.total else max(self.yc_front - reach, self.out_front)
        if target > self.out_front:
            first = self.out_front
            first_derivative = self.derivative(self.yc, filters.first, first, target)
            second_derivative = self.derivative(self.yc, filters.second, first, target)
            tau1 = self.coefficient("tau1", first, target)
            tau2 = self.coefficient("tau2", first, target)
            check_range((first_derivative, tau1), (second_derivative, tau2))
            corrected = (self.y[first:target]
                         - round_shift(first_derivative * tau1, filters.first_frac + 18)
                         - round_shift(second_derivative * tau2, filters.second_frac + 22))
            if filters.third_order:
                third_derivative = self.derivative(self.yc, filters.third, first, target)
                tau3 = self.coefficient("tau3", first, target)
                check_range((third_derivative, tau3))
                corrected -= round_shift(third_derivative * tau3, filters.third_frac + 27)
            rounded = round_shift(corrected, 4)
            output = saturate(rounded, self.n)
            self.xf[first:target] = corrected
            self.r[first:target] = output
            self.over[first:target] = output != rounded
            self.yd[first:target] = first_derivative >> (filters.first_frac + 4)
            self.out_front = target

    def derivative(self, values, taps, first, stop):
        # tap k multiplies values[n + half - k], samples outside the stream taken as zero
        half = (len(taps) - 1) // 2
        return np.convolve(self.padded(values, first - half, stop + half), taps, mode="valid")

    def coarse(self, first, stop):
        filters = self.filters
        tau1 = self.coefficient("tau1", first, stop)
        value = self.y[first:stop] - round_shift(self.derivative(self.y, filters.coarse, first, stop) * tau1,
                                                 filters.coarse_frac + 18)
        if not filters.third_order:
            return value

        # second-order coarse stage: the hc2 term with tau2, and the cross term on p, each product of p taken with
        # the tau1 of its own sample and frame
        tau2 = self.coefficient("tau2", first, stop)
        second = self.derivative(self.y, filters.coarse2, first, stop)
        value -= round_shift(second * tau2, filters.coarse2_frac + 22)

        half = filters.cross_out_half
        low, high = max(first - half, 0), min(stop + half, self.total)
        inner = round_shift(self.derivative(self.y, filters.cross_in, low, high) * self.coefficient("tau1", low, high),
                            filters.cross_in_frac + 18)
        p = np.zeros(stop - first + 2 * half, dtype=np.int64)
        p[low - (first - half):high - (first - half)] = inner
        cross = np.convolve(p, filters.cross_out, mode="valid")
        check_range((second, tau2), (cross, tau1))
        return value + round_shift(cross * tau1, filters.cross_out_frac + 18)


def check_range(*pairs):
    # products stay inside int64 for every legal format; guard against a package outside them
    limit = 2**62
    for values, coefficients in pairs:
        if values.size and int(np.abs(values).max()) * int(np.abs(coefficients).max()) >= limit:
            raise OverflowError("correction product exceeds the int64 range")


# ============================================================================
# One reset epoch
# ============================================================================

class Epoch:
    def __init__(self, model, index, first, last, registers):
        self.model, self.index = model, index
        self.first, self.last = first, last
        self.registers = registers
        self.lock = None
        self.events = {name: EventSet() for name in STATUS_BITS}
        self.timelines = {"LOCKED": Timeline(0), "LOAD_PENDING": Timeline(0), "BANK": Timeline(0),
                          "ROT_FAULT": Timeline(0), "ROT": Timeline(0), "GEAR": Timeline(0)}
        for name in ("DIAG_DERIV", "DIAG_RESIDUE", "DIAG_CAUSE", "DIAG_POWER"):
            self.timelines[name] = Timeline((0, 0xFFFFFFFF))
        for name in ("SNAP_SKEW", "SNAP_OFS", "SNAP_GAIN"):
            for i in range(model.m):
                self.timelines[(name, i)] = Timeline(0)
        self.windows, self.decisions = [], []
        self.frames = 0
        self.beats = None
        self.beat_words = self.beat_users = None

    def clock(self, frame):
        return self.lock + frame

    def run(self):
        scenario, m = self.model.scenario, self.model.m
        lane_zero = np.flatnonzero(scenario.valid[self.first:self.last + 1, 0])
        timeout_clock = self.first + LOCK_TIMEOUT
        wait = (int(lane_zero[0]) if len(lane_zero) else self.last + 1 - self.first)
        if wait >= LOCK_TIMEOUT - 2 and timeout_clock - 2 <= self.last:
            certain = wait > LOCK_TIMEOUT + 2
            self.events["LOCK_TIMEOUT"].add(timeout_clock - 2, timeout_clock + EVENT_DELAY - 1, certain)
        if not len(lane_zero):
            return
        self.lock = self.first + int(lane_zero[0])
        self.timelines["LOCKED"].add(self.lock, self.lock + EVENT_DELAY - 1, 1)
        self.frames = frames = self.last - self.lock + 1

        self.plan_windows()
        skip, rot = self.schedule(frames + 2 * SKIP_LEAD)
        self.capture = capture = capture_frames(scenario, self.lock, self.last, frames, skip, rot,
                                                self.model.unresolved)
        self.capture_events()
        self.path = MainPath(m, self.model.n, self.model.filters, capture.x, capture.tag, frames)
        self.bank = np.zeros(frames, dtype=np.int64)
        self.run_loop()

    # ------------------------------------------------------------------------
    # Windows and skip schedule
    # ------------------------------------------------------------------------

    def plan_windows(self):
        sample, start, dither = SETTINGS_FRAME, FIRST_WINDOW, DITHER_SEED
        while start < self.frames + 2 * SKIP_LEAD:
            settings = self.registers.settings(self.clock(sample))
            window = Window(len(self.windows), sample, start, 1 << settings.log2_length, settings, dither)
            self.windows.append(window)
            sample, start, dither = window.swap, window.end, dither_step(dither)

    def schedule(self, count):
        skip = np.zeros(count + 1, dtype=bool)
        for window in self.windows:
            first, stop = window.start, min(window.end, count)
            if first >= stop or not window.settings.intervention:
                continue
            frames = np.arange(first, stop)
            period = window.period
            skip[first:stop] = (frames % period) == (window.settings.phase + window.dither) % period
        rot = np.cumsum(skip) % self.model.m
        self.skip_frames = np.flatnonzero(skip[:count])
        for frame in self.skip_frames:
            clock = self.clock(int(frame))
            self.timelines["ROT"].add(clock - EVENT_DELAY, clock + EVENT_DELAY - 1, int(rot[frame]))
        return skip, rot

    def skip_requests(self):
        if self.lock is None:
            return []
        clocks = self.lock + self.skip_frames - SKIP_LEAD
        return [int(c) for c in clocks if c <= self.last]

    def capture_events(self):
        capture = self.capture
        for clock in capture.arrival[capture.missing]:
            self.events["MISSING"].add(int(clock))
        # a frame's group 1 flags arrive one clock after t_f, so its events may register one clock later
        for frame in np.flatnonzero(capture.et_error):
            clock = self.clock(int(frame))
            self.events["ET_ERR"].add(clock, clock + EVENT_DELAY)
        rotation_frames = np.flatnonzero(capture.rot_error)
        for frame in rotation_frames:
            clock = self.clock(int(frame))
            self.events["ROT_ERR"].add(clock, clock + EVENT_DELAY)
        if len(rotation_frames):
            clock = self.clock(int(rotation_frames[0]))
            self.timelines["ROT_FAULT"].add(clock, clock + EVENT_DELAY, 1)
        self.rotation_frames = rotation_frames

    # ------------------------------------------------------------------------
    # Window loop
    # ------------------------------------------------------------------------

    def run_loop(self):
        model = self.model
        loop = Loop(model.m)
        load_edges = sorted(self.registers.load_edges)
        previous_decision = -1
        pending_edges = [(edge, edge, 1) for edge in load_edges]
        clears = []
        previous = None
        for window in self.windows:
            if window.decision >= self.frames:
                break
            restart = previous is not None and previous.agreement_fields() != window.settings.agreement_fields()
            step_change = previous is not None and previous.step_fields() != window.settings.step_fields()
            previous = window.settings
            self.path.advance(window.swap)
            decision_clock = self.clock(window.decision)
            rotation = bool(np.any(self.rotation_frames <= window.decision - ROTATION_LEAD))
            measurement = measure(self.path, self.capture, window.start, window.length, rotation)
            pending = any(previous_decision <= e <= decision_clock - 1 for e in load_edges)
            staged = self.registers.staged(decision_clock)
            decision = loop.decide(window.index, window.decision, window.settings, measurement, pending, staged,
                                   restart=restart, step_change=step_change)
            previous_decision = decision_clock
            self.decisions.append(decision)
            self.decision_events(window, decision, pending, clears)
        for low, high, value in sorted(pending_edges + clears, key=lambda item: (item[0], item[2])):
            self.timelines["LOAD_PENDING"].add(low, high, value)
        self.path.advance(self.frames)

    def decision_events(self, window, decision, pending, clears):
        clock = self.clock(window.decision)
        swap_clock = self.clock(window.swap)
        for name in decision.events:
            if name not in ESTIMATOR_EVENTS or self.model.estimator:
                self.events[name].add(clock)
        if not self.model.estimator:
            for name in ESTIMATOR_EVENTS:
                self.events[name].add(clock, certain=False)
        if pending:
            clears.append((clock, clock + EVENT_DELAY - 1, 0))
        if decision.changed and window.swap < self.frames:
            table = self.path.add_table(decision.bank)
            self.path.frame_table[window.swap:] = table
            self.bank[window.swap:] ^= 1
            self.timelines["BANK"].add(swap_clock - EVENT_DELAY, swap_clock + EVENT_DELAY - 1,
                                       int(self.bank[window.swap]))
        if decision.snapshot:
            values = decision.snapshot_values
            for i in range(self.model.m):
                for name, source in (("SNAP_SKEW", values.skew), ("SNAP_OFS", values.offset),
                                     ("SNAP_GAIN", values.gain)):
                    self.timelines[(name, i)].add(clock, swap_clock - 1, source[i])
        self.timelines["GEAR"].add(clock, clock + EVENT_DELAY - 1, decision.gear)
        measured_end = self.clock(window.start + window.length)
        for name, value in diag_words(decision).items():
            self.timelines[name].add(measured_end, clock + EVENT_DELAY - 1, value)

    # ------------------------------------------------------------------------
    # Output stream
    # ------------------------------------------------------------------------

    def stream(self, latency):
        self.events["OVERFLOW"] = EventSet()
        self.beats = None
        if self.lock is None:
            return
        last_frame = self.last - latency - self.lock
        if last_frame < FIRST_PRESENTED:
            return
        frames = np.arange(FIRST_PRESENTED, last_frame + 1)
        decide_clocks = self.lock + frames + latency - 1
        entered = self.model.scenario.ready[decide_clocks].copy()
        entered[0] = True
        # the discard happens at the edge closing the TREADY-low clock, one clock before the lost beat's own
        for clock in decide_clocks[~entered]:
            self.events["OVERFLOW"].add(int(clock), int(clock) + EVENT_DELAY)
        held = np.maximum.accumulate(np.where(entered, frames, -1))
        self.beats = {"first": int(self.lock + FIRST_PRESENTED + latency), "frame": held, "entered": entered}

    def beat_at(self, clock):
        if self.beats is None:
            return None
        offset = clock - self.beats["first"]
        if offset < 0 or offset >= len(self.beats["frame"]):
            return None
        return int(self.beats["frame"][offset])

    def frame_beat(self, frame):
        if self.beat_words is None:
            m, n = self.model.m, self.model.n
            self.beat_words = ((self.path.r[:self.frames * m] << (16 - n)) & 0xFFFF).reshape(-1, m).tolist()
            self.beat_users = (self.path.over.reshape(-1, m).astype(np.int64) @ (1 << np.arange(m))).tolist()
        return self.beat_words[frame], self.beat_users[frame]

    def active_table(self, clock):
        frame = clock - self.lock if self.lock is not None else -1
        if frame < 0:
            return self.path.tables[0] if self.lock is not None else None
        return self.path.tables[int(self.path.frame_table[min(frame, self.frames - 1)])]


# ============================================================================
# Model
# ============================================================================

class Model:
    def __init__(self, scenario, package=None, estimator=True, filters=None, third_order=None):
        # third_order is THIRD_ORDER of the build, at its default when None; given filters carry their own
        self.scenario = scenario
        self.m, self.n = scenario.m, scenario.n
        self.estimator, self.package = estimator, package
        self.filters = filters if filters is not None else load_filters(self.m, self.n, package, third_order)
        self.third_order = self.filters.third_order
        self.unresolved = unresolved_bits(self.m, self.n)
        self.active, epoch_bounds, self.epoch_of = reset_epochs(scenario.reset)
        self.operations = schedule_operations([op for op in scenario.operations], self.active, self.epoch_of)
        files = apply_writes(self.operations, epoch_bounds, self.m, self.n, self.third_order)
        self.epochs = [Epoch(self, i, first, last, files[i]) for i, (first, last) in enumerate(epoch_bounds)]
        for epoch in self.epochs:
            epoch.run()
        self.latency = None

    def set_latency(self, latency):
        self.latency = latency
        for epoch in self.epochs:
            epoch.stream(latency)

    def skip_requests(self):
        return [c for epoch in self.epochs for c in epoch.skip_requests()]

    def expected_beat(self, clock):
        epoch_index = self.epoch_of[clock] if 0 <= clock < len(self.epoch_of) else -1
        if epoch_index < 0:
            return None
        epoch = self.epochs[epoch_index]
        frame = epoch.beat_at(clock)
        if frame is None:
            return None
        lanes, user = epoch.frame_beat(frame)
        return epoch, frame, lanes, user

    def beat_clocks(self):
        clocks = []
        for epoch in self.epochs:
            if epoch.beats is not None:
                first = epoch.beats["first"]
                clocks.extend(range(first, first + len(epoch.beats["frame"])))
        return clocks

    def lock_clocks(self):
        return [epoch.lock for epoch in self.epochs]


# ============================================================================
# Register readback (clock level)
# ============================================================================

@dataclass
class Expected:
    value:  int
    mask:   int
    slverr: bool
    note:   str = ""


def last_edge_before(edges, clock, floor):
    chosen = [e for e in edges if e <= clock - 1]
    return max(chosen) if chosen else floor


def sign_word(value):
    return int(value) & 0xFFFFFFFF


class Readback:
    def __init__(self, model):
        self.model = model

    def expected(self, operation):
        model = self.model
        if operation.target is None:
            return Expected(0, 0xFFFFFFFF, True, "unmapped, unaligned or index out of range")
        name, index, access = operation.target
        if operation.write:
            return Expected(0, 0, access == "RO" or operation.slverr, "")
        epoch = model.epochs[operation.epoch]
        clock = operation.sample
        m, n = model.m, model.n
        if name == "ID":
            return Expected((ID_MAGIC << 16) | (m << 8) | n, 0xFFFFFFFF, False)
        if name == "CMD":
            return Expected(0, 0xFFFFFFFF, False)
        if index is None and name in epoch.registers.histories:
            return Expected(epoch.registers.value(name, clock), 0xFFFFFFFF, False)
        if name.startswith("STAGE_"):
            return Expected(sign_word(to_signed(epoch.registers.value((name, index), clock), 32)), 0xFFFFFFFF, False)
        if name == "STATUS":
            return self.status(epoch, clock)
        if name in COUNTERS:
            return self.counter(epoch, name, clock)
        if name == "STATE":
            return self.state(epoch, clock)
        if name.startswith("DIAG_"):
            if not model.estimator:
                return Expected(0, 0, False, "estimator not compared")
            (value, mask), certain = epoch.timelines[name].at(clock)
            return Expected(value & mask, mask if certain else 0, False, "" if certain else "window result pending")
        if name.startswith("ACT_"):
            table = epoch.active_table(clock)
            if table is None:
                return Expected(0, 0xFFFFFFFF, False)
            key = {"ACT_SKEW": "tau", "ACT_SKEW2": "tau2", "ACT_SKEW3": "tau3", "ACT_OFS": "offset",
                   "ACT_GAIN": "gain"}[name]
            return Expected(sign_word(table[key][index]), 0xFFFFFFFF, False)
        if name.startswith("SNAP_"):
            value, certain = epoch.timelines[(name, index)].at(clock)
            return Expected(sign_word(value), 0xFFFFFFFF if certain else 0, False,
                            "" if certain else "snapshot written in this gap")
        raise ValueError(f"no readback rule for {name}")

    def status_bits(self, epoch, clock):
        value = mask = 0
        for bit, name in enumerate(STATUS_BITS):
            clear = last_edge_before([e for e, bits in epoch.registers.status_clears if (bits >> bit) & 1], clock,
                                     epoch.first - 1)
            definite, possible = epoch.events[name].count(clock, clear)
            if definite:
                value |= 1 << bit
                mask |= 1 << bit
            elif not possible:
                mask |= 1 << bit
        return value, mask

    def status(self, epoch, clock):
        value, mask = self.status_bits(epoch, clock)
        return Expected(value, mask | ~STATUS_MASK & 0xFFFFFFFF, False,
                        "" if mask == STATUS_MASK else "event within 8 clocks")

    def counter(self, epoch, name, clock):
        clear = last_edge_before(epoch.registers.clear_edges, clock, epoch.first - 1)
        low, high = epoch.events[COUNTERS[name]].count(clock, clear)
        if low != high:
            return Expected(low, 0, False, f"between {low} and {high}")
        return Expected(low, 0xFFFFFFFF, False)

    def state(self, epoch, clock):
        value = mask = 0
        fields = (("LOCKED", 0, 1), ("LOAD_PENDING", 1, 1), ("BANK", 2, 1), ("ROT_FAULT", 3, 1), ("ROT", 4, 4),
                  ("GEAR", 8, 4))
        for name, low, width in fields:
            level, certain = epoch.timelines[name].at(clock)
            field_mask = ((1 << width) - 1) << low
            value |= (level << low) & field_mask
            if certain:
                mask |= field_mask
        mask |= 0xFFFFF000
        return Expected(value, mask, False, "" if mask == 0xFFFFFFFF else "state change within 8 clocks")

    # ------------------------------------------------------------------------
    # Interrupt level per clock
    # ------------------------------------------------------------------------

    def interrupt(self):
        # per clock: 1 certainly high, 0 certainly low, -1 either
        model = self.model
        clocks = model.scenario.clocks
        definite_high = np.zeros(clocks + 1, dtype=bool)
        possible_high = np.zeros(clocks + 1, dtype=bool)
        for epoch in model.epochs:
            start, stop = epoch.first, epoch.last + 1
            history = epoch.registers.histories["IRQ_EN"]
            span = np.arange(start, stop)
            position = np.searchsorted(np.asarray(history.edges, dtype=np.int64), span, side="left") - 1
            values = np.asarray([history.initial] + history.values, dtype=np.int64)
            enables = values[position + 1]
            for bit, name in enumerate(STATUS_BITS):
                edges = [e for e, bits in epoch.registers.status_clears if (bits >> bit) & 1]
                definite, possible = epoch.events[name].bit_per_clock(edges, start, stop)
                enabled = ((enables >> bit) & 1).astype(bool)
                definite_high[start + 1:stop + 1] |= definite & enabled
                possible_high[start + 1:stop + 1] |= possible & enabled
        # index c + 1 holds clock c, index 0 stands for the clock before the run
        level = np.full(clocks, -1, dtype=np.int8)
        high = definite_high[1:] & definite_high[:-1]
        low = ~possible_high[1:] & ~possible_high[:-1]
        level[high] = 1
        level[low] = 0
        return level


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Print what the model predicts for a scenario.")
    parser.add_argument("scenario")
    parser.add_argument("--latency", type=int, default=24)
    parser.add_argument("--package")
    parser.add_argument("--frames", type=int, default=4, help="beats to print per epoch")
    arguments = parser.parse_args()

    model = Model(parse_scenario(arguments.scenario), package=arguments.package)
    model.set_latency(arguments.latency)
    for epoch in model.epochs:
        print(f"epoch {epoch.index}: clocks {epoch.first} to {epoch.last}, t_0 {epoch.lock}")
        if epoch.lock is None:
            continue
        for window in epoch.windows:
            if window.start >= epoch.frames:
                break
            print(f"  window {window.index}: frames {window.start}+{window.length}, decision {window.decision}, "
                  f"swap {window.swap}, intervention {window.settings.intervention} rate {window.rate} period "
                  f"{window.period} phase {window.settings.phase} dither {window.dither:04x}")
        for decision in epoch.decisions:
            causes = decision.causes | decision.holds
            print(f"  decision frame {decision.frame}: {decision.action}, causes {causes:03x}, gear {decision.gear}, "
                  f"events {' '.join(decision.events)}")
        requests = epoch.skip_requests()
        print(f"  {len(requests)} skip requests, first {requests[:6]}")
        if epoch.beats is not None:
            for offset in range(min(arguments.frames, len(epoch.beats["frame"]))):
                clock = epoch.beats["first"] + offset
                lanes, user = epoch.frame_beat(epoch.beat_at(clock))
                print(f"  beat {clock}: frame {epoch.beat_at(clock)} tuser {user:x} "
                      + " ".join(f"{v:04x}" for v in lanes))
    readback = Readback(model)
    for operation in model.operations:
        expected = readback.expected(operation)
        target = decode(operation.address, model.m, model.third_order)
        name = "unmapped" if target is None else target[0] + ("" if target[1] is None else f"[{target[1]}]")
        kind = "w" if operation.write else "r"
        value = "" if operation.write or expected.slverr else f" {expected.value:08x}/{expected.mask:08x}"
        print(f"{kind} {operation.setup} {operation.end} {operation.address:03x} {name}{value} "
              f"slverr {int(expected.slverr)}" + (f" ({expected.note})" if expected.note else ""))


if __name__ == "__main__":
    main()
