#!/usr/bin/env python3
# ============================================================================
# check_long.py : compare a long run with the model, window figures
# ============================================================================

import argparse
import itertools
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import float_model as fm
import loop_study
from check import LATENCY, LATENCY_LIMIT, SHOWN_CASES, Checker, Expectations, Log
from gen_long import build_case
from skw_model import FIRST_PRESENTED, Model, Readback, Scenario
from skw_model_regs import Operation
from stimulus import ANALOG_FRACTION, json_default, lane_checksum

BLOCK     = 1 << 16
LOG_BLOCK = 1 << 14

# A failed case property (expect_<index>) is a figure of the case rather than a broken run. A property with nothing
# to judge (unjudged) breaks the run.
FIGURE_PREFIX = "expect_"


# ============================================================================
# Scenario and log readers
# ============================================================================

def read_scenario(path, lanes_path):
    """Reset, TREADY, APB and skip records from the scenario file and the lane words from the lane values file,
    whose checksums must equal the scenario's, clock by clock."""
    lanes = np.load(lanes_path)
    m = n = None
    flags, checksums, operations, skips = [], [], [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("c "):
                fields = line.split(" ", 3)
                flags.append(int(fields[1] == "1") | int(fields[2] == "1") << 1)
                checksums.append(int(line.rsplit(" ", 1)[1], 16))
                continue
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "cfg":
                m, n = int(fields[1]), int(fields[2])
                if len(fields) != 4 or int(fields[3]) != ANALOG_FRACTION:
                    raise ValueError(f"{path}:{number}: cfg record without {ANALOG_FRACTION} input fraction bits")
            elif fields[0] == "a":
                operation = Operation(order=len(operations), clock=int(fields[1]), write=fields[2] == "w",
                                      address=int(fields[3], 16))
                if operation.write:
                    operation.data, operation.strobe = int(fields[4], 16), int(fields[5], 16)
                operations.append(operation)
            elif fields[0] == "k":
                skips.append(int(fields[1]))
            else:
                raise ValueError(f"{path}:{number}: record {fields[0]!r} outside a plain long scenario")
    if m is None:
        raise ValueError(f"{path}: no cfg record")
    if lanes.shape != (len(flags), m):
        raise ValueError(f"{lanes_path}: {lanes.shape} lane values for {len(flags)} clocks of {m} lanes")

    flags = np.array(flags, np.uint8)
    checksums = np.array(checksums, np.uint64)
    valid = (lanes >> 15).astype(bool)
    early = ((lanes >> 14) & 1).astype(bool)
    words = (lanes & ((1 << n) - 1)).astype(np.int64)
    words -= (words >> (n - 1)) << n
    for first in range(0, len(flags), BLOCK):
        block = slice(first, first + BLOCK)
        differ = np.flatnonzero(lane_checksum(valid[block], early[block], words[block], n) != checksums[block])
        if len(differ):
            raise ValueError(f"{path}: lane checksum of clock {first + differ[0]} differs from the lane values")
    operations.sort(key=lambda op: (op.clock, op.order))
    return Scenario(m, n, reset=(flags & 1).astype(bool), ready=(flags >> 1).astype(bool), valid=valid, early=early,
                    words=words, operations=operations, skips=sorted(skips))


class BeatLog(Log):
    """The simulation log with the stream beats in arrays; every other record is read by Log."""

    def __init__(self, path, m):
        path = Path(path)
        records = path.with_name(path.name + ".records")
        parts, bad, block = [], [], []
        with open(path) as source, open(records, "w") as rest:
            for number, line in enumerate(source, 1):
                if line.startswith("b "):
                    block.append((number, line))
                    if len(block) == LOG_BLOCK:
                        parts.append(self.parse_beats(block, m, bad))
                        block = []
                else:
                    rest.write(line)
        parts.append(self.parse_beats(block, m, bad))
        super().__init__(records, m)
        records.unlink()

        self.beat_clock = np.concatenate([part[0] for part in parts])
        self.beat_ready = np.concatenate([part[1] for part in parts])
        self.beat_user = np.concatenate([part[2] for part in parts])
        self.beat_lanes = np.concatenate([part[3] for part in parts])
        self.unparsed += bad
        if len(self.beat_clock) > 1 and np.any(np.diff(self.beat_clock) <= 0):
            self.unparsed.append("beat clocks not in increasing order")

    @staticmethod
    def parse_beats(block, m, bad):
        rows = []
        for number, line in block:
            fields = line.split()
            if len(fields) != 4 + m:
                bad.append(f"line {number}: lane count: {line[:80]}")
            else:
                rows.append(fields)
        table = np.array(rows, dtype=str).reshape(len(rows), 4 + m)
        try:
            clock = table[:, 1].astype(np.int64)
            ready = table[:, 2].astype(np.int64)
            user = np.fromiter(map(int, table[:, 3], itertools.repeat(16)), np.int64, count=len(rows))
            lanes = np.fromiter(map(int, table[:, 4:].ravel(), itertools.repeat(16)), np.int64,
                                count=len(rows) * m).reshape(len(rows), m)
        except ValueError as error:
            bad.append(f"beat block from line {block[0][0]}: {error}")
            return (np.zeros(0, np.int64), np.zeros(0, bool), np.zeros(0, np.int64), np.zeros((0, m), np.uint16))
        if np.any((lanes < 0) | (lanes > 0xFFFF)):
            bad.append(f"beat block from line {block[0][0]}: a lane wider than 16 bits")
        return clock, ready != 0, user, (lanes & 0xFFFF).astype(np.uint16)


# ============================================================================
# Comparison
# ============================================================================

class LongChecker(Checker):
    """Checker with the stream compared in arrays and the figures of a loop target taken from the logged beats."""

    def __init__(self, model, log, name):
        super().__init__(model, log, name)
        self.figures = {}

    def fail_count(self, category, texts, count):
        for text in texts[:SHOWN_CASES]:
            self.fail(category, text)
        if count > len(texts[:SHOWN_CASES]):
            self.failures[category] += count - len(texts[:SHOWN_CASES])

    def infer_latency(self):
        if not len(self.log.beat_clock):
            return None
        first = int(self.log.beat_clock[0])
        epoch_index = self.model.epoch_of[first] if first < len(self.model.epoch_of) else -1
        if epoch_index < 0 or self.model.epochs[epoch_index].lock is None:
            return None
        return first - (self.model.epochs[epoch_index].lock + FIRST_PRESENTED)

    # ------------------------------------------------------------------------
    # Stream
    # ------------------------------------------------------------------------

    def expected_beats(self, epoch):
        if epoch.beats is None:
            return np.zeros(0, np.int64), np.zeros(0, np.int64)
        clocks = epoch.beats["first"] + np.arange(len(epoch.beats["frame"]))
        keep = clocks <= self.limit
        return clocks[keep], epoch.beats["frame"][keep]

    def expected_words(self, epoch, frames):
        m, n = self.model.m, self.model.n
        sample = frames[:, None] * m + np.arange(m)[None, :]
        words = (epoch.path.r[sample] << (16 - n)) & 0xFFFF
        users = epoch.path.over[sample].astype(np.int64) @ (1 << np.arange(m, dtype=np.int64))
        return words, users

    def check_stream(self):
        model, log = self.model, self.log
        latency = self.infer_latency()
        if latency is None or latency < 1:
            model.set_latency(LATENCY_LIMIT)
            if len(log.beat_clock):
                self.fail("stream", f"first beat in clock {log.beat_clock[0]} comes before frame 16 of its lock "
                                    "can be presented")
            else:
                firsts = [self.expected_beats(epoch)[0][:1] for epoch in model.epochs]
                expected = np.concatenate(firsts)
                if len(expected):
                    self.fail("stream", f"no beat logged, expected one by clock {expected.min()} at the latency "
                                        "limit")
            return
        self.metrics["LAT"] = latency
        if latency > LATENCY_LIMIT:
            self.fail("latency", f"latency {latency} clocks exceeds the specification's {LATENCY_LIMIT}")
        model.set_latency(latency)

        seen = log.beat_clock <= self.limit
        logged = log.beat_clock[seen]
        claimed = np.zeros(len(logged), bool)
        checked = 0
        for epoch in model.epochs:
            clocks, frames = self.expected_beats(epoch)
            where = np.searchsorted(logged, clocks)
            found = where < len(logged)
            found[found] = logged[where[found]] == clocks[found]
            missing = clocks[~found]
            self.fail_count("stream", [f"clock {c}: beat expected (frame {f}), TVALID low"
                                       for c, f in zip(missing[:SHOWN_CASES], frames[~found][:SHOWN_CASES])],
                            len(missing))
            where, clocks, frames = where[found], clocks[found], frames[found]
            claimed[where] = True

            ready_wrong = clocks[log.beat_ready[where] != model.scenario.ready[clocks]]
            self.fail_count("stream", [f"clock {c}: logged tready differs from the scenario"
                                       for c in ready_wrong[:SHOWN_CASES]], len(ready_wrong))
            wrong_count, cases = 0, []
            for first in range(0, len(clocks), BLOCK):
                part = slice(first, first + BLOCK)
                words, users = self.expected_words(epoch, frames[part])
                lanes = log.beat_lanes[where[part]].astype(np.int64)
                user = log.beat_user[where[part]]
                wrong = np.flatnonzero(np.any(words != lanes, axis=1) | (users != user))
                wrong_count += len(wrong)
                for row in wrong[:SHOWN_CASES - len(cases)]:
                    cases.append(self.beat_case(epoch, int(frames[part][row]), int(clocks[part][row]),
                                                words[row].tolist(), int(users[row]), lanes[row].tolist(),
                                                int(user[row])))
            self.fail_count("data", cases, wrong_count)
            checked += len(clocks)

        extra = logged[~claimed]
        self.fail_count("stream", [f"clock {c}: beat presented where none is expected" for c in extra[:SHOWN_CASES]],
                        len(extra))
        self.metrics["beats"] = checked

    def logged(self, epoch, first_frame, count):
        """N-bit output samples of a frame range from the logged beats, or None where a beat is missing."""
        clocks = epoch.lock + np.arange(first_frame, first_frame + count) + self.metrics["LAT"]
        where = np.searchsorted(self.log.beat_clock, clocks)
        if np.any(where >= len(self.log.beat_clock)) or np.any(self.log.beat_clock[where] != clocks):
            return None
        offsets = clocks - epoch.beats["first"]
        if np.any(offsets < 0) or np.any(offsets >= len(epoch.beats["frame"])):
            return None
        if np.any(epoch.beats["frame"][offsets] != np.arange(first_frame, first_frame + count)):
            return None
        return (self.log.beat_lanes[where].view(np.int16) >> (16 - self.model.n)).astype(np.int64).ravel()

    # ------------------------------------------------------------------------
    # Measures and figures
    # ------------------------------------------------------------------------

    def check_metrics(self, meta):
        model = self.model
        if "LAT" not in self.metrics:
            self.fail("metrics", "no stream latency, so no figure can be taken")
            return
        for measure in meta.get("measures", []):
            frequency = measure.get("signal_freq")
            if frequency is None and "carriers" not in measure:
                continue
            epoch = model.epochs[measure.get("epoch", 0)]
            label = measure.get("name", f"frames {measure['first_frame']}+{measure['frames']}")
            samples = self.logged(epoch, measure["first_frame"], measure["frames"]) if epoch.lock is not None else None
            if samples is None:
                self.fail("metrics", f"{label}: frames missing from the log")
                continue
            if "carriers" in measure:
                after, before = self.spurs(samples, epoch, measure, meta)
                self.notes.append(f"{label}: worst interleaving spur {after:.2f} dBc, {before:.2f} dBc before "
                                  "calibration")
                self.metrics[f"SPUR[{label}]"] = f"{after:.2f}"
                self.spur_levels[label] = after
                self.figures.setdefault("spurs", {})[label] = {"after_dbc": after, "before_dbc": before}
                continue
            result = self.tone(samples, frequency, measure)
            self.notes.append(f"{label}: SNDR {result['sndr_db']:.2f} dB SFDR {result['sfdr_db']:.2f} dB")
            self.metrics[f"SNDR[{label}]"] = f"{result['sndr_db']:.2f}"
            self.sndr[label] = result["sndr_db"]

        target = meta.get("expect", {}).get("target")
        if target:
            kind = target["kind"]
            figures = {"sine": self.sine_figures, "noise": self.noise_figures, "still": self.still_figures,
                       "spurs": lambda *_: {}}[kind](meta, target)
            if figures is not None:
                self.figures.update(kind=kind, **figures, **self.counter_figures(meta))

    def window_samples(self, meta, target):
        # logged output of each window's measured frames, in window order
        epoch = self.model.epochs[0]
        for window in meta["epochs"][0]["windows"][:target["windows"]]:
            samples = self.logged(epoch, window["start"], window["length"])
            if samples is None:
                self.fail("metrics", f"window {window['index']}: frames missing from the log")
                return
            yield window, samples

    def sine_figures(self, meta, target):
        # SNDR of each window's output as the floating-point model takes it: Blackman-Harris, the tone's own bin
        history = []
        for window, samples in self.window_samples(meta, target):
            spectrum = fm.spectrum_metrics(samples.astype(float), self.model.m, target["freq"] * len(samples),
                                           coherent=False)
            history.append({"window": window["index"], "sndr_db": spectrum["sndr_db"]})
        if len(history) < target["windows"]:
            return None
        settled, final = fm.settled_window(history)
        return {"sndr_db": history[-1]["sndr_db"], "settled": settled, "final_db": final, "history": history}

    def noise_figures(self, meta, target):
        # SNDR against the exact input at the mean skew, every target["every"] windows and the last, averaged over
        # blocks of windows as the floating-point model does
        scenario = build_case(meta["case"], meta["m"], meta["n"], meta["seed"], meta.get("options", {}))
        lock, m = self.model.epochs[0].lock, self.model.m
        mean_skew = scenario.array.skew.mean()
        history = []
        for window, samples in self.window_samples(meta, target):
            if window["index"] % target["every"] and window["index"] != target["windows"] - 1:
                continue
            index = (lock + window["start"]) * m + np.arange(len(samples))
            exact = scenario.signal.evaluate(index, np.full(len(index), mean_skew), 0)
            history.append({"window": window["index"], "sndr_db": fm.reference_sndr(samples.astype(float), exact)})
        if not history or history[-1]["window"] != target["windows"] - 1:
            return None
        settled, final, blocks = loop_study.block_settling(history)
        return {"settled": settled, "final_db": final, "blocks": blocks, "history": history}

    def still_figures(self, meta, target):
        # largest move of any entry of the named banks over each span, in LSB of the register
        expectations = Expectations(self, meta)
        figures = {}
        for kind, span in target["spans"].items():
            largest, where, reads = 0, "", 0
            for register in target["registers"]:
                values = {}
                for _, index, value in expectations.reads(register, span["from"], span["to"]):
                    values.setdefault(index, []).append(value)
                for index, seen in values.items():
                    reads += len(seen)
                    if max(seen) - min(seen) > largest:
                        largest, where = max(seen) - min(seen), f"{register}[{index}]"
            if reads == 0:
                self.fail("metrics", f"no read of {', '.join(target['registers'])} over the {kind} span")
                return None
            figures[kind] = {"largest_move": largest, "where": where, "reads": reads}
        return {"moves": figures}

    def counter_figures(self, meta):
        # the last read of each counter and of the gear
        expectations = Expectations(self, meta)
        figures = {}
        for name in ("REJECT_CNT", "ROLLBACK_CNT"):
            reads = expectations.reads(name, 0, 2**62)
            if reads:
                figures[name.lower()] = reads[-1][2]
        gears = expectations.reads("STATE", 0, 2**62, 0xF00)
        if gears:
            figures["gear"] = (gears[-1][2] >> 8) & 0xF
        return figures


class ModelLongChecker(LongChecker):
    """The figures of a long case taken from the model's own output and register reads, with no simulation log."""

    def __init__(self, model, name):
        Checker.__init__(self, model, Log.empty(), name)
        self.figures = {}

    def run(self, meta):
        self.notes = []
        model = self.model
        latency = LATENCY[(model.m, model.n)]
        model.set_latency(latency)
        self.metrics["LAT"] = latency
        readback = Readback(model)
        for op in model.operations:
            if not op.write:
                expected = readback.expected(op)
                self.observations.append((op, expected.value, expected.mask))
        self.metrics["reads"] = len(self.observations)
        self.metrics["windows"] = sum(len(epoch.decisions) for epoch in model.epochs)
        self.check_metrics(meta)
        Expectations(self, meta).run()

    def logged(self, epoch, first_frame, count):
        if first_frame < FIRST_PRESENTED or first_frame + count > epoch.frames:
            return None
        m = self.model.m
        return epoch.path.r[first_frame * m:(first_frame + count) * m].astype(np.int64)


def main():
    parser = argparse.ArgumentParser(description="Compare a long simulation log with the transaction model.")
    parser.add_argument("--scenario", required=True, type=Path)
    parser.add_argument("--lanes", type=Path, help="lane values file, NAME.lanes.npy beside the scenario by default")
    parser.add_argument("--log", type=Path, help="simulation log; without it the figures are the model's own")
    parser.add_argument("--meta", required=True, type=Path)
    parser.add_argument("--figures", type=Path, help="write the run's figures here as JSON")
    parser.add_argument("--name")
    arguments = parser.parse_args()
    name = arguments.name or arguments.scenario.stem
    lanes = arguments.lanes or arguments.scenario.with_suffix(".lanes.npy")

    try:
        meta = json.loads(arguments.meta.read_text())
        scenario = read_scenario(arguments.scenario, lanes)
        model = Model(scenario, estimator=meta.get("expect", {}).get("estimator", True))
        if arguments.log is None:
            checker = ModelLongChecker(model, name)
        else:
            checker = LongChecker(model, BeatLog(arguments.log, scenario.m), name)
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
    broken = {category: count for category, count in checker.failures.items()
              if not category.startswith(FIGURE_PREFIX)}
    properties = {category: count for category, count in checker.failures.items()
                  if category.startswith(FIGURE_PREFIX)}
    if arguments.figures:
        record = {"name": name, "case": meta.get("case"), "options": meta.get("options", {}), "m": scenario.m,
                  "n": scenario.n, "seed": meta.get("seed"),
                  "bit_exact": None if arguments.log is None else not broken,
                  "properties_failed": sum(properties.values()), "metrics": metrics, **checker.figures}
        arguments.figures.write_text(json.dumps(record, indent=1, default=json_default) + "\n")
    summary = " ".join(f"{k}={v}" for k, v in metrics.items())
    if broken:
        reason = ", ".join(f"{category} {count}" for category, count in broken.items())
        print(f"FAIL {name} failures: {reason} ({summary})")
        return 1
    print(f"PASS {name} {summary}" + (f" (case properties failed: {sum(properties.values())})" if properties else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
