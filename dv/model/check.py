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
from skw_model_metrics import tone_metrics
from skw_model_regs import decode

try:
    from float_model import spectrum_metrics
except ImportError:
    spectrum_metrics = None

LATENCY_LIMIT = 40
SHOWN_CASES   = 4


# ============================================================================
# Log reader
# ============================================================================

class Log:
    def __init__(self, path, m):
        self.beats, self.reads, self.writes, self.skips, self.irq, self.errors = {}, [], [], [], [], []
        self.end = None
        self.unparsed = []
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
                    self.writes.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4])))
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

    def operations(self):
        merged = [(setup, end, True, address, None, slverr) for setup, end, address, slverr in self.writes]
        merged += [(setup, end, False, address, data, slverr) for setup, end, address, data, slverr in self.reads]
        return sorted(merged, key=lambda op: (op[1], op[0]))


# ============================================================================
# Comparison
# ============================================================================

class Checker:
    def __init__(self, model, log, name):
        self.model, self.log, self.name = model, log, name
        self.failures = {}
        self.cases = []
        self.metrics = {}
        self.limit = min(log.end, model.scenario.clocks - 1) if log.end is not None else model.scenario.clocks - 1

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
                if bool(slverr) != expected.slverr:
                    self.fail("apb", f"{label} data {op.data:08x} strobe {op.strobe:x} ending {op.end}: "
                                     f"PSLVERR expected {int(expected.slverr)}, seen {slverr}")
                continue
            if bool(slverr) != expected.slverr:
                self.fail("apb", f"{label} ending {op.end}: PSLVERR expected {int(expected.slverr)}, seen {slverr}")
                continue
            if expected.slverr:
                counts["reads"] += 1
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

    def register_name(self, address):
        target = decode(address, self.model.m)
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
            if frequency is None:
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
            expected = epoch.path.r[first * model.m:(first + count) * model.m]
            reference = self.tone(expected, frequency, measure)
            if logged is None:
                self.notes.append(f"{label}: frames missing from the log, model SNDR "
                                  f"{reference['sndr_db']:.2f} dB SFDR {reference['sfdr_db']:.2f} dB")
                continue
            result = self.tone(np.array(logged), frequency, measure)
            floating = measure.get("yardstick", {}).get("sndr_db")
            yardstick = f", floating-point yardstick {floating:.2f} dB" if floating is not None else ""
            spur = result.get("worst_skew_spur_dbc")
            self.notes.append(f"{label}: SNDR {result['sndr_db']:.2f} dB SFDR {result['sfdr_db']:.2f} dB"
                              + (f" worst skew spur {spur:.2f} dBc" if spur is not None else "")
                              + f" over {len(logged)} samples ({result['window']} window); "
                              f"model {reference['sndr_db']:.2f} dB" + yardstick)
            self.metrics[f"SNDR[{label}]"] = f"{result['sndr_db']:.2f}"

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
        for clock, text in log.errors:
            self.fail("testbench", f"clock {clock}: {text}")
        if meta:
            for number, entry in enumerate(meta.get("epochs", [])):
                if number < len(self.model.epochs) and entry.get("lock") != self.model.epochs[number].lock:
                    self.notes.append(f"note: epoch {number} locks in clock {self.model.epochs[number].lock} "
                                      f"in the model, {entry.get('lock')} in the meta file")
        self.check_stream()
        self.check_apb()
        self.check_skips()
        self.check_interrupt()
        if meta:
            self.check_metrics(meta)


def main():
    parser = argparse.ArgumentParser(description="Compare a simulation log with the transaction model.")
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--meta")
    parser.add_argument("--name")
    parser.add_argument("--package", help="filter package, rtl/skw_filter_pkg.sv by default")
    parser.add_argument("--no-estimator", action="store_true",
                        help="treat window acceptance (WIN_REJECT, REJECT_CNT, DIAG) as open, as does "
                             "\"expect\": {\"estimator\": false} in the meta file")
    arguments = parser.parse_args()
    name = arguments.name or Path(arguments.scenario).stem

    try:
        meta = json.loads(Path(arguments.meta).read_text()) if arguments.meta else None
        estimator = not arguments.no_estimator and (meta or {}).get("expect", {}).get("estimator", True)
        scenario = parse_scenario(arguments.scenario)
        model = Model(scenario, package=arguments.package, estimator=estimator)
        log = Log(arguments.log, scenario.m)
        checker = Checker(model, log, name)
        checker.run(meta)
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL {name} check could not run: {type(error).__name__}: {error}")
        return 1

    for case in checker.cases:
        print(case)
    for note in checker.notes:
        print(note)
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
