#!/usr/bin/env python3
# ============================================================================
# check.py : compare a simulation log with the transaction model
# ============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

from skw_model import FIRST_PRESENTED, Model, Readback, parse_scenario
from skw_model_arith import to_signed
from skw_model_loop import REF_FRAC
from skw_model_metrics import blackman_harris, tone_metrics
from skw_model_regs import ARRAYS, STATUS_BITS, THIRD_ORDER_ARRAYS, decode

try:
    import float_model
    from float_model import spectrum_metrics
except ImportError:
    float_model = spectrum_metrics = None

LATENCY_LIMIT = 40
SHOWN_CASES   = 4
SATURATE      = 1 << STATUS_BITS.index("SATURATE")
UNJUDGED      = "unjudged"

# Latency of each built configuration, the specification's table of Section 7.2. This table is the one place
# that sets it: the model-only check, the long runs and the netlist reset check read it, and a logged stream
# whose latency differs from it fails. A configuration missing from it cannot be checked.
LATENCY = {
    (16, 12): 21,
    (8, 12):  23,
    (4, 12):  27,
    (2, 12):  33,
    (16, 10): 21,
    (16, 14): 24,
    (2, 14):  35,
}


def specified_latency(m, n):
    if (m, n) not in LATENCY:
        raise KeyError(f"no latency for (M, N) = ({m}, {n}) in the table of check.py")
    return LATENCY[(m, n)]


# ============================================================================
# Log reader
# ============================================================================

class Log:
    def __init__(self, path, m):
        self.beats, self.reads, self.writes, self.skips, self.irq, self.errors = {}, [], [], [], [], []
        self.end = None
        self.unparsed = []
        if path is None:
            return
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split()
            kind = fields[0]
            try:
                if kind == "b":
                    if len(fields) != 4 + m:
                        raise ValueError("lane count")
                    self.beats[int(fields[1])] = (int(fields[2]), int(fields[3], 16),
                                                  [int(v, 16) for v in fields[4:]])
                elif kind == "r":
                    self.reads.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16),
                                       int(fields[5])))
                elif kind == "w":
                    # PRDATA is the last field, absent from the older record
                    data = int(fields[5], 16) if len(fields) > 5 else None
                    self.writes.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4]), data))
                elif kind == "s":
                    self.skips.append(int(fields[1]))
                elif kind == "i":
                    self.irq.append((int(fields[1]), int(fields[2])))
                elif kind == "e":
                    self.errors.append((int(fields[1]), " ".join(fields[2:])))
                elif kind == "end":
                    self.end = int(fields[1])
                else:
                    raise ValueError(f"record {kind!r}")
            except (ValueError, IndexError) as error:
                self.unparsed.append(f"line {number}: {error}: {line[:80]}")

    @classmethod
    def empty(cls):
        return cls(None, 0)

    def operations(self):
        merged = [(setup, end, True, address, data, slverr) for setup, end, address, slverr, data in self.writes]
        merged += [(setup, end, False, address, data, slverr) for setup, end, address, data, slverr in self.reads]
        return sorted(merged, key=lambda op: (op[1], op[0]))


# ============================================================================
# Interleaving spurs
# ============================================================================

def interleaving_spurs(samples, reference, m, carriers, spread):
    """Worst spur at k*fs/M +- a carrier in samples less their fit to reference, relative to that carrier in
    reference, in dBc; a Blackman-Harris window and spread bins either side of each line."""
    basis = np.vstack([reference, np.ones_like(reference)]).T
    error = samples - basis @ np.linalg.lstsq(basis, samples, rcond=None)[0]
    size = len(samples)
    window = blackman_harris(size)
    carrier_power = np.abs(np.fft.fft(reference * window)) ** 2
    error_power = np.abs(np.fft.fft(error * window)) ** 2

    def band(power, centre):
        return power[(centre + np.arange(-spread, spread + 1)) % size].sum()

    worst = -np.inf
    for frequency in carriers:
        line = int(round(frequency * size))
        for k in range(1, m):
            for sign in (1, -1):
                spur = (k * size // m + sign * line) % size
                worst = max(worst, 10 * np.log10(max(band(error_power, spur), 1e-300) / band(carrier_power, line)))
    return float(worst)


# ============================================================================
# Comparison
# ============================================================================

class Checker:
    def __init__(self, model, log, name):
        self.model, self.log, self.name = model, log, name
        self.failures = {}
        self.cases = []
        self.metrics = {}
        self.observations = []
        self.responses = []
        self.sndr = {}
        self.spur_levels = {}
        self.limit = min(log.end, model.scenario.clocks - 1) if log.end is not None else model.scenario.clocks - 1

    @property
    def decisions(self):
        lines = []
        for epoch in self.model.epochs:
            for decision in epoch.decisions:
                lines.append(f"epoch {epoch.index} window {decision.window}: {decision.action}, causes "
                             f"{decision.causes | decision.holds:03x}, gear {decision.gear}, "
                             f"RES {decision.solution['res']}" + "".join(f", {event}" for event in decision.events[1:]))
        return lines

    def fail(self, category, text):
        self.failures[category] = self.failures.get(category, 0) + 1
        if self.failures[category] <= SHOWN_CASES:
            self.cases.append(f"[{category}] {text}")

    # ------------------------------------------------------------------------
    # Stream
    # ------------------------------------------------------------------------

    def infer_latency(self):
        if not self.log.beats:
            return None
        first = min(self.log.beats)
        epoch_index = self.model.epoch_of[first] if first < len(self.model.epoch_of) else -1
        if epoch_index < 0 or self.model.epochs[epoch_index].lock is None:
            return None
        return first - (self.model.epochs[epoch_index].lock + FIRST_PRESENTED)

    def check_stream(self):
        model, log = self.model, self.log
        latency = self.infer_latency()
        if latency is None or latency < 1:
            model.set_latency(LATENCY_LIMIT)
            expected = [c for c in model.beat_clocks() if c <= self.limit]
            if log.beats:
                self.fail("stream", f"first beat in clock {min(log.beats)} comes before frame 16 of its lock "
                                    "can be presented")
            elif expected:
                self.fail("stream", f"no beat logged, expected one by clock {expected[0]} at the latency limit")
            return
        self.metrics["LAT"] = latency
        if latency > LATENCY_LIMIT:
            self.fail("latency", f"latency {latency} clocks exceeds the specification's {LATENCY_LIMIT}")
        specified = LATENCY.get((model.m, model.n))
        if specified is None:
            self.fail("latency", f"no specified latency for (M, N) = ({model.m}, {model.n}) to compare "
                                 f"{latency} clocks with")
        elif latency != specified:
            self.fail("latency", f"latency {latency} clocks, the specification gives {specified}")
        model.set_latency(latency)

        expected_clocks = set(c for c in model.beat_clocks() if c <= self.limit)
        for clock in sorted(expected_clocks - set(log.beats)):
            self.fail("stream", f"clock {clock}: beat expected (frame {model.expected_beat(clock)[1]}), "
                                "TVALID low")
        checked = 0
        for clock in sorted(log.beats):
            ready, user, lanes = log.beats[clock]
            if clock > self.limit:
                continue
            if bool(ready) != bool(model.scenario.ready[clock]):
                self.fail("stream", f"clock {clock}: logged tready {ready} differs from the scenario")
            beat = model.expected_beat(clock)
            if beat is None:
                self.fail("stream", f"clock {clock}: beat presented where none is expected")
                continue
            epoch, frame, expected_lanes, expected_user = beat
            checked += 1
            if expected_lanes != lanes or expected_user != user:
                self.fail("data", self.beat_case(epoch, frame, clock, expected_lanes, expected_user, lanes, user))
        self.metrics["beats"] = checked

    def beat_case(self, epoch, frame, clock, expected_lanes, expected_user, lanes, user):
        model = self.model
        m, n = model.m, model.n
        path, capture = epoch.path, epoch.capture
        wrong = [p for p in range(m) if expected_lanes[p] != lanes[p] or ((expected_user ^ user) >> p) & 1]
        table = epoch.path.tables[int(path.frame_table[frame])]
        lines = [f"clock {clock}: frame {frame} (t_f {epoch.clock(frame)}, rot {int(capture.rot[frame])}, "
                 f"skip {int(capture.skip[frame])}, next skip {int(capture.skip[frame + 1])}, "
                 f"bank {int(epoch.bank[frame])}), {len(wrong)} of {m} positions differ"]
        for p in wrong[:3]:
            sample = frame * m + p
            lane = int(capture.tag[sample])
            arrival = int(capture.arrival[frame, lane])
            seen = to_signed(lanes[p], 16) >> (16 - n)
            lines.append(
                f"    position {p}: sub-ADC {lane} on lane {lane} in clock {arrival}, valid "
                f"{int(model.scenario.valid[arrival, lane])} word {int(model.scenario.words[arrival, lane])} "
                f"flag {int(model.scenario.early[arrival, lane])}; x {int(path.x[sample])} "
                f"y {int(path.y[sample])}/16 yc {int(path.yc[sample])}/16; tau {int(table['tau'][lane])} "
                f"o {int(table['offset'][lane])} g {int(table['gain'][lane])}; "
                f"r expected {int(path.r[sample])} over {int(path.over[sample])}, "
                f"seen {seen} over {(user >> p) & 1}")
        return "\n".join(lines)

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------

    def check_apb(self):
        model = self.model
        readback = Readback(model)
        expected_ops = [op for op in model.operations if op.end <= self.limit]
        seen_ops = [op for op in self.log.operations() if op[1] <= self.limit]
        counts = {"reads": 0, "partial": 0, "skipped": 0, "writes": 0}
        skipped_names = {}
        if len(expected_ops) != len(seen_ops):
            self.fail("apb", f"{len(expected_ops)} operations expected by clock {self.limit}, "
                             f"{len(seen_ops)} logged")
        for op, seen in zip(expected_ops, seen_ops):
            setup, end, write, address, data, slverr = seen
            kind = "write" if op.write else "read"
            label = f"{kind} {op.address:03x} ({self.register_name(op.address)})"
            if write != op.write or address != op.address:
                self.fail("apb", f"{label} expected (setup {op.setup}), logged "
                                 f"{'write' if write else 'read'} {address:03x} in clock {setup}; "
                                 "operations out of step, comparison stopped")
                break
            if (setup, end) != (op.setup, op.end):
                self.fail("apb", f"{label}: setup/end expected {op.setup}/{op.end}, logged {setup}/{end}")
            expected = readback.expected(op)
            if op.write:
                counts["writes"] += 1
                self.responses.append((op, bool(slverr)))
                if bool(slverr) != expected.slverr:
                    self.fail("apb", f"{label} data {op.data:08x} strobe {op.strobe:x} ending {op.end}: "
                                     f"PSLVERR expected {int(expected.slverr)}, seen {slverr}")
                continue
            if bool(slverr) != expected.slverr:
                self.fail("apb", f"{label} ending {op.end}: PSLVERR expected {int(expected.slverr)}, seen {slverr}")
                continue
            self.observations.append((op, data, 0xFFFFFFFF))
            if expected.slverr:
                counts["reads"] += 1
                if data != 0:
                    self.fail("apb", f"{label} ending {op.end}: PRDATA {data:08x} with PSLVERR, zero expected")
                continue
            if expected.mask == 0:
                counts["skipped"] += 1
                skipped_names[self.register_name(op.address)] = skipped_names.get(
                    self.register_name(op.address), 0) + 1
                continue
            counts["partial" if expected.mask != 0xFFFFFFFF else "reads"] += 1
            if (data ^ expected.value) & expected.mask:
                self.fail("apb", f"{label} ending {op.end}: expected {expected.value:08x} "
                                 f"(compared bits {expected.mask:08x}), seen {data:08x}"
                                 + (f"; {expected.note}" if expected.note else ""))
        self.metrics.update(counts)
        self.skipped_names = skipped_names

    def check_write_data(self):
        # PRDATA is zero in the completing clock of every write, with or without PSLVERR
        for _, end, address, _, data in self.log.writes:
            label = f"write {address:03x} ({self.register_name(address)}) ending {end}"
            if data is None:
                self.fail("apb", f"{label}: PRDATA not logged")
            elif data != 0:
                self.fail("apb", f"{label}: PRDATA {data:08x}, zero expected")
        self.metrics["write_prdata"] = len(self.log.writes)

    def register_name(self, address):
        target = decode(address, self.model.m, self.model.third_order)
        if target is None:
            return "unmapped"
        name, index, _ = target
        return name if index is None else f"{name}[{index}]"

    # ------------------------------------------------------------------------
    # Skip requests and interrupt
    # ------------------------------------------------------------------------

    def check_skips(self):
        expected = set(c for c in self.model.skip_requests() if c <= self.limit)
        seen = set(c for c in self.log.skips if c <= self.limit)
        for clock in sorted(expected - seen):
            self.fail("skip", f"clock {clock}: skip request expected for frame starting in clock {clock + 4}, "
                              "none seen")
        for clock in sorted(seen - expected):
            self.fail("skip", f"clock {clock}: skip request seen, none expected")
        self.metrics["skips"] = len(expected)
        scenario_skips = set(c for c in self.model.scenario.skips if c <= self.limit)
        if scenario_skips != expected:
            differ = sorted(scenario_skips ^ expected)
            self.notes.append(f"note: scenario k records differ from the model's skip requests at clocks "
                              f"{differ[:6]}{' ...' if len(differ) > 6 else ''}")

    def check_interrupt(self):
        log = self.log
        level = Readback(self.model).interrupt()[:self.limit + 1]
        if not log.irq or log.irq[0][0] != 0:
            self.fail("irq", "no initial interrupt level at clock 0")
            return
        seen = np.zeros(len(level), dtype=np.int8)
        for clock, value in log.irq:
            if clock <= self.limit:
                seen[clock:] = value
        known = level >= 0
        wrong = np.flatnonzero(known & (seen != level))
        if len(wrong):
            readback = Readback(self.model)
            runs = np.split(wrong, np.flatnonzero(np.diff(wrong) > 1) + 1)
            for run in runs:
                clock = int(run[0])
                detail = ""
                epoch_index = self.model.epoch_of[clock]
                if epoch_index >= 0:
                    epoch = self.model.epochs[epoch_index]
                    status, known_bits = readback.status_bits(epoch, clock)
                    enables = epoch.registers.value("IRQ_EN", clock)
                    detail = f" (STATUS {status:03x} over known bits {known_bits & 0xFFF:03x}, IRQ_EN {enables:03x})"
                self.fail("irq", f"clocks {clock} to {run[-1]}: irq expected {level[clock]}, seen {seen[clock]}"
                                 + detail)
        self.metrics["irq_checked"] = int(known.sum())
        self.metrics["irq_open"] = int((~known).sum())

    # ------------------------------------------------------------------------
    # Tone metrics
    # ------------------------------------------------------------------------

    def check_metrics(self, meta):
        model = self.model
        for measure in meta.get("measures", []):
            frequency = measure.get("signal_freq")
            if frequency is None and "carriers" not in measure:
                continue
            epoch = model.epochs[measure.get("epoch", 0)]
            first, count = measure["first_frame"], measure["frames"]
            label = measure.get("name", f"frames {first}+{count}")
            if epoch.lock is None or epoch.beats is None:
                self.fail("metrics", f"{label}: no stream in epoch {measure.get('epoch', 0)}")
                continue
            latency = self.metrics.get("LAT")
            logged = []
            for frame in range(first, first + count):
                clock = epoch.lock + frame + latency
                beat = self.log.beats.get(clock)
                if beat is None or epoch.beat_at(clock) != frame:
                    logged = None
                    break
                logged.extend(to_signed(v, 16) >> (16 - model.n) for v in beat[2])
            if "carriers" in measure:
                if logged is None:
                    self.fail("metrics", f"{label}: frames missing from the log")
                else:
                    self.report_spurs(label, logged, epoch, measure, meta)
                continue
            expected = epoch.path.r[first * model.m:(first + count) * model.m]
            reference = self.tone(expected, frequency, measure)
            if logged is None:
                self.notes.append(f"{label}: frames missing from the log, model SNDR "
                                  f"{reference['sndr_db']:.2f} dB SFDR {reference['sfdr_db']:.2f} dB")
                continue
            result = self.tone(np.array(logged), frequency, measure)
            floating = self.yardstick(epoch, measure, meta)
            yardstick = f", floating-point yardstick {floating:.2f} dB" if floating is not None else ""
            spur = result.get("worst_skew_spur_dbc")
            self.notes.append(f"{label}: SNDR {result['sndr_db']:.2f} dB SFDR {result['sfdr_db']:.2f} dB"
                              + (f" worst skew spur {spur:.2f} dBc" if spur is not None else "")
                              + f" over {len(logged)} samples ({result['window']} window); "
                              f"model {reference['sndr_db']:.2f} dB" + yardstick)
            self.metrics[f"SNDR[{label}]"] = f"{result['sndr_db']:.2f}"
            self.sndr[label] = result["sndr_db"]

    def tone(self, samples, frequency, measure):
        # the yardstick's spectrum helper when it is importable, the local one otherwise
        if spectrum_metrics is not None:
            signal_bin = measure.get("signal_bin")
            if signal_bin is None:
                signal_bin = frequency * len(samples)
            return spectrum_metrics(samples, m=self.model.m, signal_bin=signal_bin)
        result = tone_metrics(samples, frequency)
        result["window"] = "rectangular" if result["coherent"] else "blackman-harris"
        return result

    def genie_output(self, epoch, measure, meta):
        # floating-point correction of the same capture values with the array's true skews, offsets and gains
        model, pad = self.model, 8
        if float_model is None:
            raise ImportError("float_model is needed for a yardstick against the array truth")
        truth = meta["array"]
        first, count = measure["first_frame"] - pad, measure["frames"] + 2 * pad
        x = epoch.capture.x[first * model.m:(first + count) * model.m].astype(float)
        tags = epoch.capture.tag[first * model.m:(first + count) * model.m]
        skew = np.asarray(truth["skew_ts"])
        filters = float_model.filters_for(model.m, model.n, "package")
        output, _ = float_model.correct(x, tags, skew - skew.mean(), np.asarray(truth["offset_lsb"]),
                                        1 / np.asarray(truth["gain"]) - 1, filters)
        return float_model.output_round(output, model.n)[pad * model.m:(pad + measure["frames"]) * model.m]

    def genie(self, epoch, measure, meta):
        return self.tone(self.genie_output(epoch, measure, meta), measure["signal_freq"], measure)["sndr_db"]

    def spurs(self, samples, epoch, measure, meta):
        # interleaving spurs at k*fs/M +- each carrier, in the output less its fit to the genie-corrected output,
        # relative to that carrier; the uncorrected capture values give the level before calibration
        model = self.model
        reference = self.genie_output(epoch, measure, meta)
        first, count = measure["first_frame"] * model.m, measure["frames"] * model.m
        raw = epoch.capture.x[first:first + count].astype(float)
        return (interleaving_spurs(np.asarray(samples, float), reference, model.m, measure["carriers"],
                                   measure["spread"]),
                interleaving_spurs(raw, reference, model.m, measure["carriers"], measure["spread"]))

    def report_spurs(self, label, samples, epoch, measure, meta):
        after, before = self.spurs(samples, epoch, measure, meta)
        self.notes.append(f"{label}: worst interleaving spur {after:.2f} dBc, {before:.2f} dBc before calibration")
        self.metrics[f"SPUR[{label}]"] = f"{after:.2f}"
        self.spur_levels[label] = after

    def yardstick(self, epoch, measure, meta):
        if measure.get("coefficients") == "truth":
            return self.genie(epoch, measure, meta)
        return measure.get("yardstick", {}).get("sndr_db")

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------

    def run(self, meta):
        self.notes = []
        log = self.log
        for line in log.unparsed[:SHOWN_CASES]:
            self.fail("log", f"unparsed {line}")
        if len(log.unparsed) > SHOWN_CASES:
            self.failures["log"] = len(log.unparsed)
        if log.end is None:
            self.fail("log", "no end record, the run did not finish")
        elif log.end < self.model.scenario.clocks - 1:
            self.fail("log", f"the run ended at clock {log.end} of {self.model.scenario.clocks}")
        for clock, text in log.errors:
            self.fail("testbench", f"clock {clock}: {text}")
        if meta:
            for number, entry in enumerate(meta.get("epochs", [])):
                if number < len(self.model.epochs) and entry.get("lock") != self.model.epochs[number].lock:
                    self.notes.append(f"note: epoch {number} locks in clock {self.model.epochs[number].lock} "
                                      f"in the model, {entry.get('lock')} in the meta file")
        self.check_stream()
        self.check_apb()
        self.check_write_data()
        self.check_skips()
        self.check_interrupt()
        if meta:
            self.check_metrics(meta)
            Expectations(self, meta).run()


# ============================================================================
# Model alone
# ============================================================================

class ModelChecker(Checker):
    """Runs the model without a log, at the specification's latency, and judges the case's properties on the
    model's own predictions."""

    def __init__(self, model, name):
        super().__init__(model, Log.empty(), name)
        self.limit = model.scenario.clocks - 1

    def run(self, meta):
        self.notes = []
        model = self.model
        latency = specified_latency(model.m, model.n)
        model.set_latency(latency)
        self.metrics["LAT"] = latency
        self.metrics["beats"] = len(model.beat_clocks())

        readback = Readback(model)
        counts = {"reads": 0, "open": 0, "writes": 0}
        for op in model.operations:
            expected = readback.expected(op)
            if op.write:
                counts["writes"] += 1
                self.responses.append((op, expected.slverr))
                continue
            counts["reads" if expected.mask == 0xFFFFFFFF else "open"] += 1
            self.observations.append((op, expected.value, expected.mask))
        self.metrics.update(counts)

        requests = model.skip_requests()
        self.metrics["skips"] = len(requests)
        if requests != sorted(model.scenario.skips):
            differ = sorted(set(requests) ^ set(model.scenario.skips))
            self.fail("skip", f"scenario k records and the model's skip requests differ at clocks {differ[:6]}")
        if meta:
            self.check_stimulus(meta)
            self.model_metrics(meta)
            Expectations(self, meta).run()

    def check_stimulus(self, meta):
        # the scenario writer keeps its own register file; its APB timing and PSLVERR must agree with the model
        operations = self.model.operations
        written = meta.get("apb", [])
        if len(written) != len(operations):
            self.fail("stimulus", f"{len(written)} accesses in the meta file, {len(operations)} in the model")
            return
        readback = Readback(self.model)
        ordered = sorted(written, key=lambda entry: (entry["setup"], entry["end"]))
        for entry, op in zip(ordered, operations):
            expected = readback.expected(op)
            if (entry["setup"], entry["end"]) != (op.setup, op.end) or bool(entry["slverr"]) != expected.slverr:
                self.fail("stimulus", f"{entry.get('label')}: {entry['setup']}/{entry['end']} PSLVERR "
                                      f"{int(entry['slverr'])} in the scenario writer, {op.setup}/{op.end} "
                                      f"PSLVERR {int(expected.slverr)} in the model")

    def model_metrics(self, meta):
        model = self.model
        for measure in meta.get("measures", []):
            frequency = measure.get("signal_freq")
            if frequency is None and "carriers" not in measure:
                continue
            epoch = model.epochs[measure.get("epoch", 0)]
            first, count = measure["first_frame"], measure["frames"]
            label = measure.get("name", f"frames {first}+{count}")
            if epoch.lock is None or first + count > epoch.frames:
                self.fail("metrics", f"{label}: frames {first}+{count} outside the stream of epoch "
                                     f"{measure.get('epoch', 0)}")
                continue
            samples = epoch.path.r[first * model.m:(first + count) * model.m]
            if "carriers" in measure:
                self.report_spurs(label, samples, epoch, measure, meta)
                continue
            result = self.tone(samples, frequency, measure)
            floating = self.yardstick(epoch, measure, meta)
            yardstick = f", floating-point yardstick {floating:.2f} dB" if floating is not None else ""
            spur = result.get("worst_skew_spur_dbc")
            self.notes.append(f"{label}: model SNDR {result['sndr_db']:.2f} dB SFDR {result['sfdr_db']:.2f} dB"
                              + (f" worst skew spur {spur:.2f} dBc" if spur is not None else "")
                              + f" over {count * model.m} samples{yardstick}")
            self.metrics[f"SNDR[{label}]"] = f"{result['sndr_db']:.2f}"
            self.sndr[label] = result["sndr_db"]


# ============================================================================
# Properties stated by a case
# ============================================================================

class Expectations:
    """Properties in the meta file's expect.properties, judged on the reads seen, or on the model's predictions."""

    def __init__(self, checker, meta):
        self.checker = checker
        self.m = checker.model.m
        self.properties = meta.get("expect", {}).get("properties", [])
        self.formats = {name: (width, signed)
                        for name, _, width, signed in list(ARRAYS.values()) + list(THIRD_ORDER_ARRAYS.values())}

    def run(self):
        # A failed property counts under its own category, expect_<index>, so the known-issues list names each one.
        # A property with nothing to judge counts under unjudged, which is never listed.
        for number, entry in enumerate(self.properties):
            label = entry.get("label", f"property {number}")
            handler = getattr(self, "judge_" + entry["kind"], None)
            if handler is None:
                self.checker.fail(UNJUDGED, f"{label}: no rule for property kind {entry['kind']!r}")
                continue
            passed, text = handler(entry)
            if passed is None:
                self.checker.notes.append(f"expect {label}: UNJUDGED, {text}")
                self.checker.fail(UNJUDGED, f"{label}: {text}")
                continue
            self.checker.notes.append(f"expect {label}: {'pass' if passed else 'FAIL'}, {text}")
            if not passed:
                self.checker.fail(f"expect_{number}", f"{label}: {text}")

    # ------------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------------

    def reads(self, register, first, last, mask=0xFFFFFFFF, index=None):
        # end clock, index and value of every read of a register, or of one entry of an array, that ends in
        # [first, last] with the masked bits known
        result = []
        for op, data, known in self.checker.observations:
            if op.write or op.target is None or op.target[0] != register or not first <= op.end <= last:
                continue
            if index is not None and op.target[1] != index:
                continue
            if known & mask != mask:
                continue
            width, signed = self.formats.get(register, (32, False))
            value = to_signed(data, width) if signed else data & ((1 << width) - 1)
            result.append((op.end, op.target[1], value))
        return result

    def sets(self, register, first, last):
        # complete runs of reads of entries 0 to M-1, each as its last end clock and the values
        result, current = [], {}
        for end, index, value in self.reads(register, first, last):
            if index == 0:
                current = {}
            current[index] = value
            if index == self.m - 1 and sorted(current) == list(range(self.m)):
                result.append((end, [current[i] for i in range(self.m)]))
                current = {}
        return result

    @staticmethod
    def span(entry, low="from", high="to"):
        return entry.get(low, 0), entry.get(high, 2**62)

    # ------------------------------------------------------------------------
    # Property kinds
    # ------------------------------------------------------------------------

    # Each judge returns its verdict and text. The verdict is None where the reads or figures leave nothing to judge.

    def judge_still(self, entry):
        first, last = self.span(entry)
        worst, where, pairs = 0, "", 0
        for register in entry["registers"]:
            by_index = {}
            for _, index, value in self.reads(register, first, last):
                by_index.setdefault(index, []).append(value)
            for index, values in by_index.items():
                pairs += len(values) - 1
                spread = max(values) - min(values)
                if spread > worst or not where:
                    worst, where = spread, register if index is None else f"{register}[{index}]"
        if pairs == 0:
            return None, f"fewer than two reads of {', '.join(entry['registers'])} in clocks {first} to {last}"
        return worst <= entry["tolerance"], f"largest move {worst} LSB ({where}), limit {entry['tolerance']}"

    def judge_sum(self, entry):
        first, last = self.span(entry)
        sums = [sum(values) for _, values in self.sets(entry["register"], first, last)]
        wanted = entry.get("value")
        tolerance = entry.get("tolerance", 0)
        if not sums or (wanted is None and len(sums) < 2):
            return None, f"{len(sums)} complete sets of {entry['register']} reads in clocks {first} to {last}"
        reference = sums[0] if wanted is None else wanted
        wrong = [total for total in sums if abs(total - reference) > tolerance]
        return not wrong, (f"{len(sums)} sets of {entry['register']}, sums {sorted(set(sums))}, expected {reference}"
                           + (f" within {tolerance}" if tolerance else ""))

    def judge_match(self, entry):
        references = self.sets(entry["reference"], *self.span(entry, "reference_from", "reference_to"))
        checked = self.sets(entry["register"], *self.span(entry))
        if not references or not checked:
            return None, (f"{len(references)} sets of {entry['reference']} and {len(checked)} of "
                          f"{entry['register']} reads")
        wanted = references[-1][1]
        wrong = [end for end, values in checked if values != wanted]
        text = f"{len(checked)} sets of {entry['register']} against {entry['reference']} read by {references[-1][0]}"
        if wrong:
            text += f", the set ending in clock {wrong[0]} differs"
        return not wrong, text

    def judge_field(self, entry):
        first, last = self.span(entry)
        mask, minimum = entry["mask"], entry.get("min_reads", 1)
        reads = self.reads(entry["register"], first, last, mask, entry.get("index"))
        if len(reads) < minimum:
            return None, f"{len(reads)} reads of {entry['register']} in clocks {first} to {last}, {minimum} needed"
        if entry.get("any"):
            wrong = [(end, value) for end, _, value in reads if not value & mask]
            text = f"{len(reads)} reads of {entry['register']} with one of bits {mask:x} set"
        else:
            wrong = [(end, value) for end, _, value in reads if value & mask != entry["value"]]
            text = f"{len(reads)} reads of {entry['register']} with bits {mask:x} at {entry['value']:x}"
        if wrong:
            text += f", the read ending in clock {wrong[0][0]} holds {wrong[0][1]:08x}"
        return not wrong, text

    def judge_counter(self, entry):
        # a whole register, or the field of width bits from shift
        first, last = self.span(entry)
        shift, width = entry.get("shift", 0), entry.get("width", 32)
        mask = ((1 << width) - 1) << shift
        values = [(value & mask) >> shift
                  for _, _, value in self.reads(entry["register"], first, last, mask, entry.get("index"))]
        low, high = entry.get("min", 0), entry.get("max", 2**32 - 1)
        name = entry.get("field", entry["register"] if entry.get("index") is None
                         else f"{entry['register']}[{entry['index']}]")
        if not values:
            return None, f"no read of {name} in clocks {first} to {last}"
        outside = [value for value in values if not low <= value <= high]
        return not outside, f"{name} read {values}, allowed {low} to {high}"

    def judge_monotonic(self, entry):
        first, last = self.span(entry)
        mask = ((1 << entry["width"]) - 1) << entry["shift"]
        values = [(value & mask) >> entry["shift"] for _, _, value in self.reads(entry["register"], first, last, mask)]
        if len(values) < 2:
            return None, f"{len(values)} reads of {entry['register']} in clocks {first} to {last}"
        falls = [i for i in range(1, len(values)) if values[i] < values[i - 1]]
        return not falls, f"{entry.get('field', entry['register'])} over {len(values)} reads: {values}"

    def judge_converges(self, entry):
        truth = np.asarray(entry["truth"], float)
        early = self.sets(entry["register"], *self.span(entry["first"]))
        late = self.sets(entry["register"], *self.span(entry["last"]))
        if not early or not late:
            return None, f"{len(early)} early and {len(late)} late sets of {entry['register']} reads"
        before = float(np.sqrt(np.mean((np.asarray(early[0][1]) - truth) ** 2)))
        after = float(np.sqrt(np.mean((np.asarray(late[-1][1]) - truth) ** 2)))
        text = (f"rms error of {entry['register']} from {before:.1f} to {after:.1f} LSB, at most {entry['ratio']} "
                "of the first allowed")
        return after <= entry["ratio"] * before, text

    def judge_equals(self, entry):
        checked = self.sets(entry["register"], *self.span(entry))
        if not checked:
            return None, f"no complete set of {entry['register']} reads"
        wrong = [end for end, values in checked if values != list(entry["values"])]
        text = f"{len(checked)} sets of {entry['register']} against the {entry.get('what', 'given values')}"
        if wrong:
            text += f", the set ending in clock {wrong[0]} differs"
        return not wrong, text

    def judge_words(self, entry):
        # every read of the register's entries against the whole word, sign extension and reserved bits included
        first, last = self.span(entry)
        wanted = [word & 0xFFFFFFFF for word in entry["words"]]
        seen, wrong = {}, None
        for op, data, known in self.checker.observations:
            if op.write or op.target is None or op.target[0] != entry["register"] or not first <= op.end <= last:
                continue
            if known != 0xFFFFFFFF:
                continue
            index = op.target[1] or 0
            seen[index] = seen.get(index, 0) + 1
            if wrong is None and data != wanted[index]:
                wrong = (op.end, index, data)
        text = f"{sum(seen.values())} reads of {entry['register']} against the {entry.get('what', 'given words')}"
        missing = [index for index in range(len(wanted)) if index not in seen]
        if missing:
            return None, f"{text}, entries {missing} not read in clocks {first} to {last}"
        if wrong is not None:
            end, index, data = wrong
            return False, f"{text}, entry {index} read {data:08x} ending in clock {end}, {wanted[index]:08x} expected"
        return True, text

    def judge_rises(self, entry):
        early = [value for _, _, value in self.reads(entry["register"], *self.span(entry["first"]))]
        late = [value for _, _, value in self.reads(entry["register"], *self.span(entry["last"]))]
        if not early or not late:
            return None, f"{len(early)} early and {len(late)} late reads of {entry['register']}"
        return max(late) >= entry["factor"] * max(early), (f"{entry['register']} from at most {max(early)} to "
                                                           f"{max(late)}, a factor {entry['factor']} required")

    def judge_rollback(self, entry):
        # windows as spans between swap clocks; a window whose ROLLBACK_CNT read rose shows the snapshot read in
        # the window before as its active bank
        swaps = list(entry["swaps"]) + [2**62]
        windows = []
        for first, last in zip(swaps[:-1], swaps[1:]):
            counts = [value for _, _, value in self.reads("ROLLBACK_CNT", first, last - 1)]
            pairs = {name: self.sets(name, first, last - 1) for pair in entry["pairs"] for name in pair}
            windows.append((counts[-1] if counts else None, pairs))
        rollbacks, wrong = 0, []
        for number in range(1, len(windows)):
            count, pairs = windows[number]
            previous, earlier = windows[number - 1]
            if count is None or previous is None:
                return None, f"no ROLLBACK_CNT read after swap {number - 1} or {number}"
            if count == previous:
                continue
            rollbacks += count - previous
            for active, snapshot in entry["pairs"]:
                if not pairs[active] or not earlier[snapshot] or pairs[active][0][1] != earlier[snapshot][-1][1]:
                    wrong.append(f"{active} after swap {number}")
        text = f"{rollbacks} rollbacks, at least {entry['min_rollbacks']} required"
        if wrong:
            text += ", snapshot not restored in " + ", ".join(wrong)
        return rollbacks >= entry["min_rollbacks"] and not wrong, text

    def window_reads(self, swaps, names):
        # windows as spans between swap clocks, each with the last read of every named register in it, or None
        swaps = list(swaps) + [2**62]
        windows = []
        for first, last in zip(swaps[:-1], swaps[1:]):
            window = {}
            for name in names:
                values = [value for _, _, value in self.reads(name, first, last - 1)]
                window[name] = values[-1] if values else None
            snapshots = self.sets("SNAP_SKEW", first, last - 1)
            window["SNAP_SKEW"] = snapshots[-1][1] if snapshots else None
            windows.append(window)
        return windows

    def judge_resnapshot(self, entry):
        # the window whose ROLLBACK_CNT read rose last before the snapshot, or the window start, starts the count,
        # and the first later window whose SNAP_SKEW set differs from that window's took the snapshot. A window whose
        # DIAG_CAUSE shows no reject cause and no skew hold applied its skew update.
        windows = [(window["ROLLBACK_CNT"], window["DIAG_CAUSE"], window["SNAP_SKEW"])
                   for window in self.window_reads(entry["swaps"], ("ROLLBACK_CNT", "DIAG_CAUSE"))]
        if any(None in window for window in windows):
            return None, "a window without its ROLLBACK_CNT, DIAG_CAUSE or SNAP_SKEW reads"
        start = held = None
        applied = 0
        first = entry.get("start", 1)
        if "start" in entry:
            start, held = first, windows[first][2]
        for number in range(first + 1 if "start" in entry else 1, len(windows)):
            count, cause, snapshot = windows[number]
            if count != windows[number - 1][0]:
                start, held, applied = number, snapshot, 0
                continue
            if start is None:
                continue
            applied += cause & 0x7F == 0
            if snapshot != held:
                text = (f"count from window {start}, snapshot in window {number} after {applied} applied windows, "
                        f"at most {entry['applied']} allowed")
                return applied <= entry["applied"], text
        if start is None:
            return None, "no rollback"
        return False, f"count from window {start}, no snapshot in the {applied} applied windows after it"

    @staticmethod
    def residue_outcomes(entry, reference, good, residue):
        # every (REF, good run) that the residue watch can leave after an applied window with the snapshot guard
        # off, since the sign of the direction product is not read out
        scaled = residue << REF_FRAC
        rounding = (1 << entry["ref_shift"]) - 1 if scaled > reference else 0
        followed = reference + ((scaled - reference + rounding) >> entry["ref_shift"])
        if scaled > reference << entry["growth_shift"]:
            return {(followed, 0), (scaled, 0)}
        good_next = good + 1 if scaled <= reference << 1 else 0
        if scaled > reference + (reference >> 3):
            return {(followed, good_next), (followed, 0)}
        return {(followed, good_next)}

    def judge_load_snapshot(self, entry):
        # A carried-out load in window start makes REF invalid, clears the good run and ends the snapshot guard.
        # Applied windows are then followed from their DIAG_RESIDUE with every outcome that the unread direction
        # product allows. The snapshot must come in a window where some outcome completes a good run, and no later
        # than the window where every outcome has.
        names = ("ROLLBACK_CNT", "DIAG_CAUSE", "DIAG_RESIDUE", "STATUS")
        windows = self.window_reads(entry["swaps"], names)
        start = entry["start"]
        held = windows[start]["SNAP_SKEW"]
        states = None
        applied = 0
        for number in range(start + 1, len(windows)):
            window = windows[number]
            if any(value is None for value in window.values()) or held is None:
                return None, f"window {number} or {start} without its {', '.join(names)} or SNAP_SKEW reads"
            if window["ROLLBACK_CNT"] != windows[start]["ROLLBACK_CNT"]:
                return None, f"a rollback in window {number}, which the residue watch here does not follow"
            if window["STATUS"] & SATURATE:
                return None, f"a saturated update by window {number}, which the residue watch here does not follow"
            taken = window["SNAP_SKEW"] != held
            if window["DIAG_CAUSE"] & 0x7F:
                if taken:
                    return False, f"snapshot in window {number}, which applied no skew update"
                continue
            applied += 1
            residue = window["DIAG_RESIDUE"]
            if states is None:
                states = {(residue << REF_FRAC, 0)}
                if taken:
                    return False, f"snapshot in window {number}, the first applied window, which only sets REF"
                continue
            outcomes = [state for reference, good in states
                        for state in self.residue_outcomes(entry, reference, good, residue)]
            done = [good >= entry["snap_run"] for _, good in outcomes]
            text = (f"load in window {start}, snapshot in window {number} after {applied} applied windows, where the "
                    f"read residues {'allow a' if any(done) else 'allow no'} completed good run")
            if taken:
                return any(done), text
            if all(done):
                return False, (f"load in window {start}, every outcome completes a good run in window {number} "
                               f"after {applied} applied windows, and no snapshot came")
            states = {state for state, complete in zip(outcomes, done) if not complete}
        return False, f"load in window {start}, no snapshot in the {applied} applied windows after it"

    def judge_sndr(self, entry):
        figure = self.checker.sndr.get(entry["measure"])
        if figure is None:
            return None, f"no SNDR figure for {entry['measure']}"
        return figure >= entry["min_db"], f"SNDR {figure:.2f} dB, at least {entry['min_db']} dB required"

    def judge_sndr_second_order(self, entry):
        # the same scenario through the model of the build without the third-order term, at the same latency
        checker = self.checker
        model = checker.model
        if not model.third_order:
            return None, "the model of this build has no third-order term to leave out"
        latency = checker.metrics.get("LAT")
        if latency is None:
            return None, "no stream latency to place the beats of the build without the term"
        second = Model(model.scenario, package=model.package, estimator=model.estimator, third_order=False)
        second.set_latency(latency)
        epoch = second.epochs[entry.get("epoch", 0)]
        first, count = entry["first_frame"], entry["frames"]
        if epoch.lock is None or first + count > epoch.frames:
            return None, f"frames {first}+{count} outside the stream of the build without the term"
        samples = epoch.path.r[first * model.m:(first + count) * model.m]
        figure = checker.tone(samples, entry["signal_freq"], entry)["sndr_db"]
        with_term = checker.sndr.get(entry["measure"])
        text = f"SNDR {figure:.2f} dB without the term, at most {entry['max_db']} dB required"
        if with_term is not None:
            text += f", {with_term:.2f} dB with it"
        return figure <= entry["max_db"], text

    def judge_spur_max(self, entry):
        figure = self.checker.spur_levels.get(entry["measure"])
        if figure is None:
            return None, f"no interleaving spur figure for {entry['measure']}"
        return figure <= entry["max_dbc"], f"worst interleaving spur {figure:.2f} dBc, at most {entry['max_dbc']} dBc"

    def judge_spur_rise(self, entry):
        # against the worst of one or more earlier measures
        names = entry["before"] if isinstance(entry["before"], list) else [entry["before"]]
        levels = [self.checker.spur_levels.get(name) for name in names]
        after = self.checker.spur_levels.get(entry["after"])
        if None in levels or after is None:
            return None, f"no interleaving spur figure for one of {', '.join(names)} or {entry['after']}"
        before = max(levels)
        return after - before <= entry["max_db"], (f"worst interleaving spur from {before:.2f} to {after:.2f} dBc, "
                                                   f"a rise of at most {entry['max_db']} dB allowed")

    def judge_sndr_rise(self, entry):
        before, after = self.checker.sndr.get(entry["before"]), self.checker.sndr.get(entry["after"])
        if before is None or after is None:
            return None, f"no SNDR figure for {entry['before']} or {entry['after']}"
        return after - before >= entry["min_db"], (f"SNDR from {before:.2f} to {after:.2f} dB, a rise of at least "
                                                    f"{entry['min_db']} dB required")

    def judge_member(self, entry):
        # every checked set equals one of the reference sets, as a snapshot equals a bank that was in effect
        references = self.sets(entry["reference"], *self.span(entry, "reference_from", "reference_to"))
        checked = self.sets(entry["register"], *self.span(entry))
        if not references or not checked:
            return None, (f"{len(references)} sets of {entry['reference']} and {len(checked)} of "
                          f"{entry['register']} reads")
        known = [values for _, values in references]
        wrong = [end for end, values in checked if values not in known]
        text = (f"{len(checked)} sets of {entry['register']} against {len(known)} sets of {entry['reference']} "
                f"read in clocks {references[0][0]} to {references[-1][0]}")
        if wrong:
            text += f", the set ending in clock {wrong[0]} matches none"
        return not wrong, text

    def judge_slverr(self, entry):
        # the response of every write to an address ending in the span
        first, last = self.span(entry)
        wanted = bool(entry.get("value", True))
        responses = [(op.end, slverr) for op, slverr in self.checker.responses
                     if op.address == entry["address"] and first <= op.end <= last]
        if not responses:
            return None, f"no write to {entry['address']:03x} ending in clocks {first} to {last}"
        wrong = [end for end, slverr in responses if slverr != wanted]
        text = f"{len(responses)} writes to {entry['address']:03x}, PSLVERR {int(wanted)} expected"
        if wrong:
            text += f", the write ending in clock {wrong[0]} answered otherwise"
        return not wrong, text

    def judge_toward(self, entry):
        # every move between successive sets points toward the truth: (next - this) . (truth - this) > 0
        truth = np.asarray(entry["truth"], float)
        checked = self.sets(entry["register"], *self.span(entry))
        minimum = entry.get("min_moves", 1)
        if len(checked) <= minimum:
            return None, f"{len(checked)} sets of {entry['register']} reads, {minimum + 1} needed for {minimum} moves"
        moves, away = 0, []
        for (_, before), (end, after) in zip(checked[:-1], checked[1:]):
            step = np.asarray(after, float) - np.asarray(before, float)
            if not step.any():
                continue
            moves += 1
            gap = truth - np.asarray(before, float)
            cosine = float(step @ gap / (np.linalg.norm(step) * max(np.linalg.norm(gap), 1e-300)))
            if cosine <= 0:
                away.append((end, cosine))
        text = (f"{moves} moves of {entry['register']} over {len(checked)} sets, {len(away)} away from the truth, "
                f"at least {minimum} moves required")
        if away:
            text += f"; the set ending in clock {away[0][0]} moved at cosine {away[0][1]:.3f}"
        return moves >= minimum and not away, text

    def judge_spread(self, entry):
        # mean rms distance from the truth over the sets of the last span, against that of the first span
        truth = np.asarray(entry["truth"], float)
        spans = {}
        for name in ("first", "last"):
            sets = self.sets(entry["register"], *self.span(entry[name]))
            spans[name] = [float(np.sqrt(np.mean((np.asarray(values) - truth) ** 2))) for _, values in sets]
        if len(spans["first"]) < entry.get("min_sets", 1) or len(spans["last"]) < entry.get("min_sets", 1):
            return None, (f"{len(spans['first'])} first and {len(spans['last'])} last sets of "
                          f"{entry['register']} reads, {entry.get('min_sets', 1)} each needed")
        # the mean over each span, or with statistic "max" the furthest set of each
        largest = entry.get("statistic") == "max"
        statistic = np.max if largest else np.mean
        early, late = statistic(spans["first"]), statistic(spans["last"])
        factor = entry.get("factor", 1.0)
        listed = " ".join(f"{value:.0f}" for value in spans["first"] + spans["last"])
        text = (f"{'largest ' if largest else ''}rms spread of {entry['register']} from {early:.1f} to {late:.1f} "
                f"LSB, at most {factor} of the first allowed (per set: {listed})")
        return late <= factor * early, text

    def judge_field_rises(self, entry):
        # the field's last read in the last span exceeds its first read in the first span
        mask = ((1 << entry["width"]) - 1) << entry["shift"]
        early = [(value & mask) >> entry["shift"]
                 for _, _, value in self.reads(entry["register"], *self.span(entry["first"]), mask)]
        late = [(value & mask) >> entry["shift"]
                for _, _, value in self.reads(entry["register"], *self.span(entry["last"]), mask)]
        name = entry.get("field", entry["register"])
        if not early or not late:
            return None, f"{len(early)} early and {len(late)} late reads of {name}"
        return late[-1] > early[0], f"{name} from {early[0]} to {late[-1]} (early {early}, late {late})"


def main():
    parser = argparse.ArgumentParser(description="Compare a simulation log with the transaction model.")
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--log", help="simulation log; without it the model runs alone and the case's properties "
                                      "are judged on its predictions")
    parser.add_argument("--meta")
    parser.add_argument("--name")
    parser.add_argument("--package", help="filter package, rtl/skw_filter_pkg.sv by default")
    parser.add_argument("--no-estimator", action="store_true",
                        help="treat window acceptance (WIN_REJECT, REJECT_CNT, DIAG) as open, as does "
                             "\"expect\": {\"estimator\": false} in the meta file")
    parser.add_argument("--decisions", action="store_true", help="print every decision of the model")
    arguments = parser.parse_args()
    name = arguments.name or Path(arguments.scenario).stem

    try:
        meta = json.loads(Path(arguments.meta).read_text()) if arguments.meta else None
        estimator = not arguments.no_estimator and (meta or {}).get("expect", {}).get("estimator", True)
        scenario = parse_scenario(arguments.scenario)
        model = Model(scenario, package=arguments.package, estimator=estimator)
        if arguments.log is None:
            checker = ModelChecker(model, name)
        else:
            checker = Checker(model, Log(arguments.log, scenario.m), name)
        checker.run(meta)
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL {name} check could not run: {type(error).__name__}: {error}")
        return 1

    for case in checker.cases:
        print(case)
    for note in checker.notes:
        print(note)
    if arguments.decisions:
        print("\n".join(checker.decisions))
    metrics = checker.metrics
    skipped = ", ".join(f"{k} {v}" for k, v in sorted(getattr(checker, "skipped_names", {}).items()))
    if metrics.get("skipped"):
        print(f"reads skipped as ambiguous (event within 8 clocks or value left open): {metrics['skipped']} "
              f"({skipped})")
    summary = " ".join(f"{k}={v}" for k, v in metrics.items())
    if checker.failures:
        reason = ", ".join(f"{category} {count}" for category, count in checker.failures.items())
        print(f"FAIL {name} failures: {reason} ({summary})")
        return 1
    print(f"PASS {name} {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
