#!/usr/bin/env python3
# ============================================================================
# decision_runs.py : bad-input rows on the transaction model
# ============================================================================

import argparse
import importlib.util
import json
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import float_model as fm
from gen_long import check_plain, lane_blocks
from skw_model import Model, Scenario
from skw_model_regs import Operation
from stimulus import REQUEST_LEAD, Scenario as Stimulus, Sequence, Signal, WindowSource, loop_clocks

N           = 12
SEED        = 1
LEAD        = 100
BAD_WINDOWS = 50
SPREAD_TAIL = 20
EDGE        = 3
CHANGE      = 128

inputs = None


def load_inputs(path):
    path = Path(path)
    if path.is_dir():
        path = path / "decision_inputs.py"
    spec = importlib.util.spec_from_file_location("decision_inputs", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# ============================================================================
# Scenario in memory
# ============================================================================

def stimulus(m, log2_l, name, c2, shift):
    """LEAD windows of the settling tone, then the named input from the gap before window LEAD on, at PERIOD = L/M
    halved shift times."""
    windows = LEAD + BAD_WINDOWS
    scenario = Stimulus(m, N, SEED, clocks=loop_clocks(windows, log2_l=log2_l))
    log2_period = inputs.default_log2_period(m, log2_l) - shift
    scenario.configure(log2_l=log2_l, log2_period=log2_period, intervention=True, loops=True)
    plan = scenario.windows()[:windows]
    first = scenario.frame_clock(plan[LEAD]["start"])
    switch = scenario.frame_clock(plan[LEAD]["start"] - CHANGE)
    table = inputs.c2_inputs(m, log2_period) if c2 else inputs.bad_inputs(m, log2_l, log2_period, first, SEED)
    bad = table[name]
    if not isinstance(bad, Signal):
        starts = [0] * LEAD + [switch] + [scenario.frame_clock(w["start"] - CHANGE) for w in plan[LEAD + 1:]]
        bad = WindowSource(m, starts, bad)
    scenario.play(Sequence(m, [(0, inputs.settle_tone()), (switch, bad)]))
    return scenario, plan, table[name]


def model_scenario(scenario):
    """The model's scenario from the lane words and the register accesses, with no file in between."""
    check_plain(scenario)
    reset, valid, early, words = [], [], [], []
    for _, rst_n, _, _, lane_valid, lane_early, word in lane_blocks(scenario):
        reset.append(rst_n)
        valid.append(lane_valid)
        early.append(lane_early)
        words.append(word)
    operations = []
    for order, op in enumerate(scenario.ops):
        operation = Operation(order=order, clock=op["setup"], write=op["kind"] == "w", address=op["address"])
        if operation.write:
            operation.data, operation.strobe = op["data"], op["strobe"]
        operations.append(operation)
    operations.sort(key=lambda op: (op.clock, op.order))
    lock = scenario.lock_clock(0)
    skips = sorted(lock + frame - REQUEST_LEAD for frame in scenario.skip_frames(0))
    reset = np.concatenate(reset)
    return Scenario(scenario.m, scenario.n, reset=reset, ready=np.ones(len(reset), bool),
                    valid=np.concatenate(valid), early=np.concatenate(early),
                    words=np.concatenate(words).astype(np.int64), operations=operations, skips=skips)


# ============================================================================
# One row
# ============================================================================

def tone_of(signal):
    if isinstance(signal, Sequence):
        return tone_of(signal.parts[-1][1])
    return getattr(signal, "freq", None)


def worst_spur(epoch, window, m, freq):
    # skew and offset spurs clear of the tone and DC, as the floating-point model takes them
    samples = epoch.path.r[window.start * m:(window.start + window.length) * m].astype(float)
    size = len(samples)
    freq = float(freq) % 1
    freq = min(freq, 1 - freq)
    spectrum = fm.spectrum_metrics(samples, m, float(freq) * size, coherent=False)
    bins = spectrum["skew_spur_bins"] + fm.offset_spur_bins(size, m)
    levels = spectrum["skew_spurs_dbc"] + spectrum["offset_spurs_dbc"]
    clear = [level for spur, level in zip(bins, levels)
             if min(abs(spur - spectrum["signal_bin"]), spur) > 2 * fm.LEAKAGE_BINS]
    return max(clear) if clear else None


def run_row(job):
    m, log2_l, name, c2, shift = job
    start = time.time()
    scenario, _, signal = stimulus(m, log2_l, name, c2, shift)
    truth = scenario.array.skew - scenario.array.skew.mean()
    model = Model(model_scenario(scenario))
    epoch = model.epochs[0]
    decisions = epoch.decisions
    if len(decisions) < LEAD + BAD_WINDOWS:
        raise RuntimeError(f"{name}: {len(decisions)} decisions of {LEAD + BAD_WINDOWS}")

    def skew_error(decision):
        return float(np.max(np.abs(np.asarray(decision.bank.skew) * 2.0**-24 - truth)))

    spread = max(skew_error(decision) for decision in decisions[LEAD - SPREAD_TAIL:LEAD])
    before = decisions[LEAD - 1].bank
    bad = decisions[LEAD:LEAD + BAD_WINDOWS]
    offset = max(float(np.max(np.abs(np.subtract(d.bank.offset, before.offset)))) for d in bad) * 2.0**-6
    gain = max(float(np.max(np.abs(np.subtract(d.bank.gain, before.gain)))) for d in bad) * 2.0**(N - 1 - 16)
    row = {"m": m, "log2_l": log2_l, "period": 1 << inputs.default_log2_period(m, log2_l) - shift, "input": name,
           "offset_lsb": offset, "gain_lsb": gain,
           "skew_error": max(skew_error(d) for d in bad), "spread": spread,
           "applied": sum(d.applied for d in bad), "rejected": sum(not d.accepted for d in bad),
           "held": sum(bool(d.holds) for d in bad), "rollbacks": sum(d.action == "rollback" for d in bad),
           "gear_before": decisions[LEAD - 1].gear, "gear_min": min(d.gear for d in bad)}
    freq = tone_of(signal)
    if freq is not None and name != "clipping":
        # the first bad window is left out, as a tone may start in its middle
        windows = epoch.windows[LEAD:LEAD + BAD_WINDOWS]
        row["freq"] = float(freq)
        first = [worst_spur(epoch, w, m, freq) for w in windows[1:1 + EDGE]]
        last = [worst_spur(epoch, w, m, freq) for w in windows[-EDGE:]]
        if None not in first + last:
            row["spur_start_dbc"], row["spur_end_dbc"] = max(first), max(last)
    row["failed"] = failures(row)
    row["seconds"] = time.time() - start
    return row


def failures(row):
    missed = []
    if row["offset_lsb"] > 1:
        missed.append("offset")
    if row["gain_lsb"] > 1:
        missed.append("gain")
    if row["skew_error"] > row["spread"]:
        missed.append("skew")
    if "spur_end_dbc" in row and row["spur_end_dbc"] > row["spur_start_dbc"] + 1:
        missed.append("spur")
    return missed


def guarded(job):
    try:
        return run_row(job)
    except Exception as error:  # a row that cannot run fails
        m, log2_l, name, _, shift = job
        return {"m": m, "log2_l": log2_l, "period": 1 << inputs.default_log2_period(m, log2_l) - shift, "input": name,
                "error": f"{type(error).__name__}: {error}", "failed": ["not run"]}


def initialize(path):
    global inputs
    inputs = load_inputs(path)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Bad-input rows of the decision table on the transaction model.")
    parser.add_argument("--inputs", required=True, help="decision_inputs.py or the folder that holds it")
    parser.add_argument("--m", type=int, nargs="+", default=[8, 16])
    parser.add_argument("--log2-l", type=int, nargs="+", default=[13])
    parser.add_argument("--no-c2", action="store_true", help="leave out the C2 sweep")
    parser.add_argument("--period-shift", type=int, default=0, help="PERIOD = L/M halved this many times")
    parser.add_argument("--only", nargs="*", help="run only these inputs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=Path, help="write the rows here as JSON")
    arguments = parser.parse_args()
    initialize(arguments.inputs)

    jobs = []
    for log2_l in arguments.log2_l:
        for m in arguments.m:
            shift = arguments.period_shift
            log2_period = inputs.default_log2_period(m, log2_l) - shift
            first = inputs.window_start(log2_l, LEAD)
            jobs += [(m, log2_l, name, False, shift) for name in inputs.bad_inputs(m, log2_l, log2_period, first)]
            if not arguments.no_c2:
                jobs += [(m, log2_l, name, True, shift) for name in inputs.c2_inputs(m, log2_period)]
    if arguments.only:
        jobs = [job for job in jobs if job[2] in arguments.only]
    start = time.time()
    rows = []
    # a fresh process for every row, because a worker's memory grows from row to row
    with ProcessPoolExecutor(arguments.jobs, initializer=initialize, initargs=(arguments.inputs,),
                             max_tasks_per_child=1) as pool:
        for row in pool.map(guarded, jobs):
            rows.append(row)
            print(line(row), flush=True)
            if arguments.out:
                arguments.out.write_text(json.dumps(rows, indent=1) + "\n")
    failed = sum(bool(row["failed"]) for row in rows)
    print(f"{len(rows)} rows, {failed} outside the criteria, {(time.time() - start) / 60:.1f} minutes")
    return 0


def line(row):
    head = f"M={row['m']:<2} L=2^{row['log2_l']:<2} PERIOD={row['period']:<4} {row['input']:<16}"
    if "error" in row:
        return f"{head} FAIL not run: {row['error']}"
    spur = (f" spur {row['spur_start_dbc']:6.1f} -> {row['spur_end_dbc']:6.1f} dBc" if "spur_end_dbc" in row
            else " spur      -")
    verdict = "FAIL " + ", ".join(row["failed"]) if row["failed"] else "pass"
    return (f"{head} offset {row['offset_lsb']:6.2f} gain {row['gain_lsb']:6.2f} LSB skew {row['skew_error']:.1e} "
            f"(spread {row['spread']:.1e}) Ts{spur} applied {row['applied']:2d} held {row['held']:2d} "
            f"rejected {row['rejected']:2d} rollbacks {row['rollbacks']} gear {row['gear_before']}->{row['gear_min']} "
            f"{verdict} ({row['seconds']:.0f} s)")


if __name__ == "__main__":
    sys.exit(main())
