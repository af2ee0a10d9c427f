#!/usr/bin/env python3
# ============================================================================
# decision_table.py : schedule and guard decision table, floating-point model
# ============================================================================

import argparse
import dataclasses
import hashlib
import json
import pickle
import sys
import time
import traceback
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import decision_inputs as di
import float_model as fm
from loop_study import block_settling
from stimulus import Signal, SubAdcArray, Tone, coherent_frequency

N = 12

CANDIDATES = {
    "three rates (today)": {},
    "single period":       {"rate_count": 1},
    "two periods":         {"rate_count": 2},
    "intervention off":    {"intervention": False},
    "skip cut":            {"skip_cut": 8},
    "split guard":         {"split_guard": 3},
    "quality step":        {"quality_step": True},
    "revised candidate":   {"rate_count": 1, "skip_cut": 32, "split_guard": 4, "taper_edges": False,
                            "split_floor": "quarter", "dexp_unweighted": True, "window_aligned": True},
    "chosen":              {"rate_count": 1, "alternate_periods": True, "window_aligned": True, "gap_skips": "dither",
                            "skip_cut": 32, "taper_edges": False, "split_guard": 4, "split_floor": "parity",
                            "hold_windows": 2, "dexp_min": 12},
}

# sizes
GOOD_M         = (8, 16)
GOOD_LOG2_L    = 13
GOOD_SEEDS     = (1, 2)
NOISE_SEEDS    = (1,)
SINE_WINDOWS   = 100
NOISE_WINDOWS  = 500
BAD_M          = (2, 4, 8, 16)
BAD_LOG2_L     = (10, 13, 16)
LONG_ROWS      = ("E1 stationary", "two-period tone", "E4 mid-window")
C2_LONG_M      = (8, 16)
CONVERGE_RUN   = 100
PRESET_RUN     = 20
SPREAD_TAIL    = 20
BAD_WINDOWS    = 50
RECOVER_RUN    = 50
HOLD_RUN       = 10
AM_WINDOWS     = 100
ALIGNED_LOG2_L = (10, 13)
SHORT_ROWS     = ("V3", "V4")
ALIGNED_ROWS   = ("V", "S3", "S5")
WEAK_SIZES     = ((16, 12), (16, 13))
WEAK_WINDOWS   = 2000
NEAR_M         = (8, 16)
NEAR_WINDOWS   = 60
NEAR_TAIL      = 20

# criteria
TARGET_SNDR    = 64.5
SINE_SETTLE    = 40
NOISE_SETTLE   = 400
MOVE_LIMIT     = 1.0
SPUR_MARGIN    = 1.0
AM_DOWN        = 25.0


# ============================================================================
# Runs
# ============================================================================

def settings(fields, log2_l=13, log2_period=None):
    return fm.LoopSettings(log2_l=log2_l, log2_period=log2_period, **fields)


def preset_truth(loop):
    """Store and snapshot at the array's truth, the start of a converged run at L = 2^16."""
    extra = loop.settings.store_extra_bits
    array = loop.array
    loop.store["skew"] = np.round((array.skew - array.skew.mean()) * 2**24).astype(np.int64)
    loop.store["offset"] = np.round((array.offset - array.offset.mean()) * 2.0 ** (6 + extra)).astype(np.int64)
    loop.store["gain"] = np.round(fm.gain_truth(array) * 2.0 ** (16 + extra)).astype(np.int64)
    loop.snapshot = {name: values.copy() for name, values in loop.store.items()}


def probe(loop, size=1 << 14):
    """SNDR and worst interleaving spur of one fixed -1 dBFS record through the array, without skips, corrected
    with the loop's coefficients; the record is the same every time, so only the coefficients change the figures."""
    m = loop.m
    freq = coherent_frequency(di.SETTLE_FREQ, size)
    if not hasattr(loop, "probe_record"):
        frames = np.arange(64 - loop.pad, 64 + size // m + loop.pad)
        code, _, tags = loop.array.convert(Tone(freq, di.SINE_AMPLITUDE, 0.3), frames,
                                           np.zeros(len(frames), np.int64), np.zeros(len(frames), bool),
                                           np.random.default_rng(9))
        loop.probe_record = code.ravel().astype(float), tags.ravel()
    corrected, _ = fm.correct(*loop.probe_record, *loop.applied())
    inner = slice(loop.pad * m, loop.pad * m + size)
    spectrum = fm.spectrum_metrics(fm.output_round(corrected, loop.n)[inner], m, float(freq) * size)
    return spectrum["sndr_db"], max(spectrum["skew_spurs_dbc"] + spectrum["offset_spurs_dbc"])


def converge(job):
    """A loop converged on the settle tone, its converged skew spread (rms) and its probe figures."""
    fields, m, log2_l, log2_period = job["fields"], job["m"], job["log2_l"], job["log2_period"]
    loop = fm.CalibrationLoop(m, N, settings(fields, log2_l, log2_period), seed=1)
    windows = CONVERGE_RUN
    if log2_l > GOOD_LOG2_L:
        preset_truth(loop)
        windows = PRESET_RUN
    history = loop.run(di.settle_tone(), windows, measure_every=windows)
    spread = max(entry["skew_rms"] for entry in history[-SPREAD_TAIL:])
    return loop, spread, probe(loop)


def safe_converge(job):
    """A converged start, from the cache when it is there; a crash is returned as text."""
    path = Path(job["cache"]) / f"start-{job_key(job)}.pickle"
    if path.exists():
        return pickle.loads(path.read_bytes())
    try:
        start = converge(job)
    except Exception:
        return traceback.format_exc(limit=3)
    path.write_bytes(pickle.dumps(start))
    return start


def source_of(signal, window):
    return signal if isinstance(signal, Signal) else signal(window)


def recovered(levels, reference, margin_db=1.0):
    """First index from which the probe SNDR stays within margin of the reference."""
    for index in range(len(levels)):
        if min(levels[index:]) >= reference - margin_db:
            return index
    return len(levels)


def bad_run(job):
    """A bad input for 50 windows from a converged loop, then the settle tone again."""
    if isinstance(job["loop"], str):
        raise RuntimeError(f"converged start failed: {job['loop']}")
    loop, spread, (sndr_before, spur_before) = job["loop"]
    m, log2_l, log2_period, row = job["m"], job["log2_l"], job["log2_period"], job["row"]
    start_frame = loop.schedule.window_start(loop.window)
    if row.startswith("C2"):
        inputs = di.c2_inputs(m, log2_period)
    else:
        inputs = dict(di.bad_inputs(m, log2_l, log2_period, start_frame), **di.aligned_inputs(m, log2_l),
                      **di.weak_tone(m, log2_l))
    signal = inputs[row]
    start = loop.applied()
    offset = gain = move = error = 0.0
    held = applied_all = 0
    for _ in range(job.get("windows", BAD_WINDOWS)):
        figures = loop.step(source_of(signal, loop.window), metrics=False)
        applied_all += len(figures["applied"]) == len(fm.LOOPS)
        now = loop.applied()
        offset = max(offset, float(np.max(np.abs(now[1] - start[1]))))
        gain = max(gain, float(np.max(np.abs(now[2] - start[2]))) * 2.0 ** (N - 1))
        move = max(move, float(np.sqrt(np.mean((now[0] - start[0]) ** 2))))
        error = max(error, figures["skew_rms"])
        held += bool(figures["held"])
    gear = loop.gear
    sndr_after, spur_after = probe(loop)

    # the settle tone until every loop has applied and the SNDR has held its level from before the bad input for
    # HOLD_RUN windows; a loop that does not get there runs RECOVER_RUN windows and is judged against the lower of
    # that level and its last HOLD_RUN windows, as a loop still improving may end below the level it had
    levels, applied = [sndr_after], []
    resumed = [None] * len(fm.LOOPS)
    while len(applied) < RECOVER_RUN:
        if None not in resumed and recovered(levels, sndr_before) <= len(levels) - HOLD_RUN:
            break
        names = loop.step(di.settle_tone(), metrics=False)["applied"]
        applied.append(names)
        resumed = [len(applied) if first is None and name in names else first
                   for first, name in zip(resumed, fm.LOOPS)]
        levels.append(probe(loop)[0])
    final = float(np.mean(levels[-HOLD_RUN:]))
    settled = recovered(levels, min(sndr_before, final))
    return {"offset_lsb": offset, "gain_lsb": gain, "skew_move": move, "skew_rms": error, "spread": spread,
            "spur_before": spur_before, "spur_after": spur_after, "sndr_before": sndr_before,
            "sndr_after": sndr_after, "held": held, "gear": gear, "settled": settled, "final_db": final,
            "resumed": None if None in resumed else max(resumed), "applied": applied_all}


def tone_run(job, windows):
    """A full-scale tone from reset: the loop, and its last SNDR, settling window and settled SNDR."""
    m, freq, seed = job["m"], job["freq"], job["seed"]
    loop = fm.run_loop(m, N, di.good_tone(freq, seed), windows, seed=seed, **job["fields"])
    settled, final = fm.settled_window(loop.records)
    return loop, {"sndr_db": loop.records[-1]["sndr_db"], "settled": settled, "final_db": final}


def sine_run(job):
    return tone_run(job, SINE_WINDOWS)[1]


def near_run(job):
    """A full-scale tone near k fs/2M from reset: settling, final SNDR and windows held."""
    loop, result = tone_run(job, NEAR_WINDOWS)
    held = [bool(entry["held"]) for entry in loop.records]
    return dict(result, held=sum(held), held_tail=sum(held[-NEAR_TAIL:]))


def noise_run(job):
    m, seed = job["m"], job["seed"]
    loop = fm.run_loop(m, N, di.noise(m, GOOD_LOG2_L, seed), NOISE_WINDOWS, seed=seed, measure_every=5,
                       **job["fields"])
    settled, final, _ = block_settling(loop.records)
    return {"settled": settled, "final_db": final, "rollbacks": sum(entry["rollback"] for entry in loop.records)}


def skew_probe(array, skew, freq=373 / 1024, size=1 << 14):
    """Worst skew spur of a tone through the array's skews alone, corrected with the given skews."""
    m = array.m
    coherent = coherent_frequency(freq, size)
    clean = SubAdcArray(m, array.n, skew=array.skew, offset=np.zeros(m), gain=np.ones(m))
    frames = np.arange(64, 64 + size // m)
    code, _, tags = clean.convert(Tone(coherent, di.SINE_AMPLITUDE, 0.3), frames, np.zeros(len(frames), np.int64),
                                  np.zeros(len(frames), bool), np.random.default_rng(9))
    corrected, _ = fm.correct(code.ravel().astype(float), tags.ravel(), skew)
    return fm.spectrum_metrics(fm.output_round(corrected, array.n), m, float(coherent) * size)["worst_skew_spur_dbc"]


def am_run(job):
    fields = dict(job["fields"], intervention=job["intervention"])
    loop = fm.run_loop(2, N, di.am_carriers(), AM_WINDOWS, seed=1, log2_l=job["log2_l"], measure_every=AM_WINDOWS,
                       **fields)
    raw = skew_probe(loop.array, np.zeros(2))
    return {"raw_dbc": raw, "spur_dbc": skew_probe(loop.array, loop.applied()[0]),
            "skew_rms": loop.records[-1]["skew_rms"]}


RUNS = {"bad": bad_run, "sine": sine_run, "noise": noise_run, "am": am_run, "near": near_run}


def run(job):
    """One job; a crash is kept as the job's result and fails its row."""
    began = time.time()
    try:
        result = RUNS[job["kind"]](job)
    except Exception:
        result = {"error": traceback.format_exc(limit=3)}
    result["seconds"] = time.time() - began
    return job["key"], result


# ============================================================================
# Plan
# ============================================================================

def job_key(job):
    kept = {name: value for name, value in job.items()
            if name not in ("loop", "candidate", "cache", "key", "fault")}
    text = json.dumps(kept, sort_keys=True)
    return hashlib.sha1(text.encode()).hexdigest()[:16]


def fault_of(job):
    """Why the candidate cannot be configured for the job's size and period, or None."""
    fields = dict(job["fields"], **({"intervention": job["intervention"]} if "intervention" in job else {}))
    return fm.schedule_fault(job["m"], settings(fields, job.get("log2_l", GOOD_LOG2_L), job.get("log2_period")))


def bad_rows(m, log2_l, long_rows):
    names = list(di.bad_inputs(m, log2_l, di.default_log2_period(m, log2_l), 0))
    return [name for name in names if name in long_rows] if log2_l > GOOD_LOG2_L else names


def plan(candidates, args):
    jobs = []
    for name, fields in candidates.items():
        def add(kind, **values):
            jobs.append({"kind": kind, "candidate": name, "fields": fields, **values})

        for m in args.good_m:
            for seed in args.sine_seeds:
                for freq in di.band_tones():
                    add("sine", m=m, freq=freq, seed=seed)
            for seed in NOISE_SEEDS if m in args.noise_m else ():
                add("noise", m=m, seed=seed)
        for log2_l in args.log2_l:
            for intervention in (True, False) if fields.get("intervention", True) else (False,):
                add("am", m=2, log2_l=log2_l, intervention=intervention)
            for m in args.bad_m if log2_l <= GOOD_LOG2_L else args.long_m:
                default = di.default_log2_period(m, log2_l)
                for row in bad_rows(m, log2_l, args.long_rows):
                    add("bad", m=m, log2_l=log2_l, log2_period=default, row=row)
                if log2_l < GOOD_LOG2_L or log2_l == GOOD_LOG2_L and m in args.c2_long_m:
                    step = 1 if log2_l < GOOD_LOG2_L else args.c2_step
                    for log2_period in (default, default - 1):
                        for row in list(di.c2_inputs(m, log2_period))[::step]:
                            add("bad", m=m, log2_l=log2_l, log2_period=log2_period, row=row)
        if not args.review:
            continue
        for log2_l in ALIGNED_LOG2_L:
            for m in args.bad_m:
                for row in di.aligned_inputs(m, log2_l):
                    if log2_l == GOOD_LOG2_L or row.startswith(SHORT_ROWS):
                        add("bad", m=m, log2_l=log2_l, log2_period=di.default_log2_period(m, log2_l), row=row)
        for m, log2_l in [size for size in WEAK_SIZES if size[1] in args.weak_log2_l] if args.weak_windows else ():
            add("bad", m=m, log2_l=log2_l, log2_period=di.default_log2_period(m, log2_l), row="V6 weak tone",
                windows=args.weak_windows)
        for m in args.near_m:
            for freq in di.near_tones(m):
                add("near", m=m, freq=freq, seed=1)
    jobs = [job for job in jobs if job["kind"] in args.kinds and
            (job["kind"] != "bad" or not args.rows or job["row"].startswith(tuple(args.rows)))]
    for job in jobs:
        job["key"] = job_key(job)
        fault = fault_of(job)
        if fault:
            job["fault"] = fault
    return jobs


def weight(job):
    """Rough run time, to start the longest jobs first."""
    size = job["m"] << job.get("log2_l", GOOD_LOG2_L)
    windows = {"bad": job.get("windows", BAD_WINDOWS) + RECOVER_RUN, "sine": SINE_WINDOWS,
               "noise": 4 * NOISE_WINDOWS, "am": AM_WINDOWS, "near": NEAR_WINDOWS}[job["kind"]]
    return size * windows


def execute(jobs, cache, workers, cached):
    planned = len(jobs)
    jobs = [job for job in jobs if "fault" not in job]
    missing = [] if cached else [job for job in jobs if not (cache / f"{job['key']}.json").exists()]
    groups = {}
    for job in missing:
        if job["kind"] == "bad":
            group = (job["candidate"], job["m"], job["log2_l"], job["log2_period"])
            groups.setdefault(group, []).append(job)
    print(f"{planned} jobs, {planned - len(jobs)} not applicable, {len(missing)} to run, {len(groups)} converged "
          f"starts", flush=True)
    began = time.time()
    with Pool(workers) as pool:
        starts = [{"fields": members[0]["fields"], "m": group[1], "log2_l": group[2], "log2_period": group[3],
                   "cache": str(cache)} for group, members in groups.items()]
        for members, start in zip(groups.values(), pool.map(safe_converge, starts, chunksize=1)):
            for job in members:
                job["loop"] = start
        missing.sort(key=weight, reverse=True)
        for count, (key, result) in enumerate(pool.imap_unordered(run, missing), 1):
            (cache / f"{key}.json").write_text(json.dumps(result))
            if count % 20 == 0 or count == len(missing):
                print(f"{count} of {len(missing)} done, {time.time() - began:.0f} s", flush=True)
    return {job["key"]: json.loads((cache / f"{job['key']}.json").read_text()) for job in jobs
            if (cache / f"{job['key']}.json").exists()}


# ============================================================================
# Verdicts
# ============================================================================

def row_group(job):
    row = job["row"]
    if ": " in row:
        return row.split(": ")[0]
    if row.startswith("C2"):
        return "C2 PERIOD" if job["log2_period"] == di.default_log2_period(job["m"], job["log2_l"]) else \
            "C2 PERIOD/2"
    if "fs/" in row:
        k, rest = row.split(" ", 1)
        return f"{'k=1' if k == '1' else 'edge'} {rest}"
    return row


def bad_misses(result, row):
    """Failed criteria of a bad row as short figures: o offset and g gain moves (LSB), s skew move over the
    converged spread, p spur rise (dB), c windows to converge again (x for a loop that never applied).

    Tone to noise and the S5 rows are a change of good input, judged on the skew move and settling alone.
    """
    change = row == "tone to noise" or row.startswith("S5")
    misses = []
    if not change:
        if result["offset_lsb"] > MOVE_LIMIT:
            misses.append(f"o{result['offset_lsb']:.1f}")
        if result["gain_lsb"] > MOVE_LIMIT:
            misses.append(f"g{result['gain_lsb']:.1f}")
    if result["skew_move"] > result["spread"]:
        misses.append(f"s{result['skew_move'] / result['spread']:.1f}")
    if not change and result["spur_after"] > result["spur_before"] + SPUR_MARGIN:
        misses.append(f"p{result['spur_after'] - result['spur_before']:.1f}")
    if result["resumed"] is None:
        misses.append("cx")
    elif max(result["settled"], result["resumed"]) > SINE_SETTLE:
        misses.append(f"c{max(result['settled'], result['resumed'])}")
    return misses


LEGEND = ("Bad-input cells: ok, or the criteria missed, o offset move over 1 LSB, g gain move over 1 LSB, s skew move\n"
          "over the converged spread, p probe spur up by more than 1 dB, c probe SNDR not back within 40 windows\n"
          "(cx: a loop never applied again); n/17 counts the C2 tones that miss; n/a marks a size and period that\n"
          "the candidate cannot be configured for, not run and given with its reason.\n")

DETAIL_HEADER = (f"{'candidate':22} {'size':11} {'LP':>2} {'input':16} {'offset':>7} {'gain':>7} {'skew mv':>8} "
                 f"{'skew err':>8} {'spread':>8} {'spur 0':>7} {'spur 1':>7} {'SNDR 0':>6} {'SNDR 1':>6} {'held':>4} "
                 f"{'gear':>4} {'back':>4} {'all':>4} {'appl':>4} {'time':>6}")


def size_name(m, log2_l):
    return f"M{m} L2^{log2_l}"


def good_lines(name, jobs, results, verdicts):
    lines = []
    for m in sorted({job["m"] for job in jobs if job["kind"] == "sine"}):
        sines = [(job, results[job["key"]]) for job in jobs if job["kind"] == "sine" and job["m"] == m]
        values = [result["sndr_db"] for _, result in sines]
        slow = [f"{job['freq']:.3f}/{job['seed']}:{result['settled']}" for job, result in sines
                if result["settled"] > SINE_SETTLE]
        mean, lowest = float(np.mean(values)), min(values)
        worst = max(result["settled"] for _, result in sines)
        lines.append(f"  sine M={m:<2} mean {mean:6.2f} dB, lowest {lowest:6.2f} dB, worst settling {worst} windows"
                     f"{'' if not slow else ', over 40 (f/fs/seed:windows): ' + ' '.join(slow)}")
        verdicts.setdefault((name, "sine mean SNDR >= 64.5 dB"), []).append(
            (mean >= TARGET_SNDR, f"M={m} {mean:.2f} dB"))
        verdicts.setdefault((name, "sine lowest SNDR"), []).append((True, f"M={m} {lowest:.2f} dB"))
        verdicts.setdefault((name, "sine settling <= 40"), []).append(
            (not slow, f"M={m} worst {worst}" + (f", {len(slow)} of {len(sines)} over" if slow else "")))
        for job in jobs:
            if job["kind"] == "noise" and job["m"] == m:
                result = results[job["key"]]
                lines.append(f"  noise M={m:<2} seed {job['seed']}: within 1 dB of {result['final_db']:.2f} dB from "
                             f"window {result['settled']}, rollbacks {result['rollbacks']}")
                verdicts.setdefault((name, "noise settling <= 400"), []).append(
                    (result["settled"] <= NOISE_SETTLE, f"M={m} {result['settled']}"))
    return lines


def near_lines(name, jobs, results, verdicts):
    """V5 tones: a tone misses when it settles after 40 windows (c) or is held in every one of the last NEAR_TAIL
    windows (h), as a loop held for good shows no settling at all."""
    lines = []
    for m in sorted({job["m"] for job in jobs if job["kind"] == "near"}):
        runs = [(job, results[job["key"]]) for job in jobs if job["kind"] == "near" and job["m"] == m]
        failed, missed_lines = [], []
        for job, result in runs:
            misses = []
            if result["settled"] > SINE_SETTLE:
                misses.append(f"c{result['settled']}")
            if result["held_tail"] == NEAR_TAIL:
                misses.append(f"h{result['held_tail']}")
            if misses:
                failed.append(misses)
                missed_lines.append(f"    V5 M={m} {job['freq']:.4f} fs: {result['final_db']:.2f} dB, settled "
                                    f"{result['settled']}, held {result['held']} ({result['held_tail']} of the last "
                                    f"{NEAR_TAIL}) {' '.join(misses)}")
        values = [result["final_db"] for _, result in runs]
        lowest = min(runs, key=lambda run: run[1]["final_db"])
        worst = max(result["settled"] for _, result in runs)
        lines.append(f"  V5 near k fs/2M M={m:<2} {len(failed)} of {len(runs)} missed, mean {np.mean(values):.2f} dB, "
                     f"lowest {lowest[1]['final_db']:.2f} dB at {lowest[0]['freq']:.4f} fs, worst settling {worst}")
        lines += missed_lines
        count = f"{len(failed)}/{len(runs)} " if failed else ""
        verdicts.setdefault((name, "V5 near k fs/2M"), []).append(
            (not failed, f"M{m} L2^{GOOD_LOG2_L} {count}{' '.join(worst_of(failed))}", failed))
    return lines


def bad_summary(name, jobs, results):
    """Bad-input runs met and runs with offsets and gains within 1 LSB, for the table's own rows and the rows
    near the aligned frequencies apart."""
    lines = []
    for title, aligned in (("table rows", False), ("aligned rows", True)):
        runs = [(job, results[job["key"]]) for job in jobs
                if job["kind"] == "bad" and job["row"].startswith(ALIGNED_ROWS) == aligned]
        if not runs:
            continue
        met = sum(not bad_misses(result, job["row"]) for job, result in runs)
        still = sum(result["offset_lsb"] <= MOVE_LIMIT and result["gain_lsb"] <= MOVE_LIMIT for _, result in runs)
        lines.append(f"  {title}: {met} of {len(runs)} runs met, offsets and gains within 1 LSB in {still}")
    return lines


def verdict_row(job):
    if job["kind"] == "bad":
        return row_group(job)
    if job["kind"] == "am":
        return f"AM carriers, intervention {'on' if job['intervention'] else 'off'}"
    return {"sine": "sine mean SNDR >= 64.5 dB", "noise": "noise settling <= 400",
            "near": "V5 near k fs/2M"}[job["kind"]]


def candidate_lines(name, jobs, results, verdicts, detail):
    lines = [f"{name}: {json.dumps(jobs[0]['fields'])}"]

    # settings the candidate cannot be configured for
    unfit = [job for job in jobs if "fault" in job]
    faults = {}
    for job in unfit:
        jobs.remove(job)
        rows = faults.setdefault((size_name(job["m"], job.get("log2_l", GOOD_LOG2_L)), job["fault"]), {})
        rows[verdict_row(job)] = rows.get(verdict_row(job), 0) + 1
    for (size, fault), rows in faults.items():
        lines.append(f"  not applicable at {size}: {fault}, {sum(rows.values())} runs not run "
                     f"({', '.join(rows)})")
        for row in rows:
            verdicts.setdefault((name, row), []).append((NOT_APPLICABLE, size, fault))

    absent = {}
    for job in [job for job in jobs if job["key"] not in results]:
        jobs.remove(job)
        absent[verdict_row(job)] = absent.get(verdict_row(job), 0) + 1
    for row, count in absent.items():
        lines.append(f"  not run: {row}, {count} runs")
        verdicts.setdefault((name, row), []).append((None, f"{count} runs not run"))
    for job in [job for job in jobs if "error" in results[job["key"]]]:
        jobs.remove(job)
        last = results[job["key"]]["error"].strip().splitlines()[-1]
        where = f"M{job['m']} L2^{job.get('log2_l', GOOD_LOG2_L)} {job.get('row', job.get('freq', ''))}"
        lines.append(f"  crashed: {verdict_row(job)}, {where}: {last}")
        verdicts.setdefault((name, verdict_row(job)), []).append((False, f"{where} crashed"))
    lines += good_lines(name, jobs, results, verdicts)
    lines += near_lines(name, jobs, results, verdicts)
    lines += bad_summary(name, jobs, results)
    for job in (job for job in jobs if job["kind"] == "am"):
        result = results[job["key"]]
        down = result["raw_dbc"] - result["spur_dbc"]
        switch = "on" if job["intervention"] else "off"
        lines.append(f"  AM carriers M=2 L=2^{job['log2_l']} intervention {switch}: skew spur {result['spur_dbc']:.1f} "
                     f"dBc against {result['raw_dbc']:.1f} uncorrected ({down:.1f} dB down), skew rms "
                     f"{result['skew_rms']:.1e}")
        verdicts.setdefault((name, f"AM carriers, intervention {switch}"), []).append(
            (down >= AM_DOWN or not job["intervention"], f"L=2^{job['log2_l']} {down:.1f} dB"))

    bad = [job for job in jobs if job["kind"] == "bad"]
    planned = bad + [job for job in unfit if job["kind"] == "bad"]
    unfit_cells = {(row_group(job), job["m"], job["log2_l"]) for job in unfit if job["kind"] == "bad"}
    sizes = sorted({(job["m"], job["log2_l"]) for job in planned}, key=lambda size: (size[1], size[0]))
    groups = list(dict.fromkeys(row_group(job) for job in sorted(planned, key=lambda job: -job["m"])))
    cells = {}
    for job in bad:
        result = results[job["key"]]
        misses = bad_misses(result, job["row"])
        cells.setdefault((row_group(job), job["m"], job["log2_l"]), []).append(misses)
        detail.append(f"{name:22} {size_name(job['m'], job['log2_l']):11} {job['log2_period']:2d} {job['row']:16} "
                      f"{result['offset_lsb']:7.2f} {result['gain_lsb']:7.2f} {result['skew_move']:8.2e} "
                      f"{result['skew_rms']:8.2e} "
                      f"{result['spread']:8.2e} {result['spur_before']:7.1f} {result['spur_after']:7.1f} "
                      f"{result['sndr_before']:6.2f} {result['sndr_after']:6.2f} "
                      f"{result['held']:4d} {result['gear']:4d} {result['settled']:4d} "
                      f"{'-' if result['resumed'] is None else result['resumed']:>4} "
                      f"{result.get('applied', -1):4d} {result['seconds']:6.1f}"
                      f"{'  ' + ' '.join(misses) if misses else ''}")
    width = 12
    lines.append("  " + f"{'bad input':16}" + "".join(f"{size_name(*size):>{width}}" for size in sizes))
    for group in groups:
        text = []
        for m, log2_l in sizes:
            runs = cells.get((group, m, log2_l))
            if runs is None:
                text.append(f"{'n/a' if (group, m, log2_l) in unfit_cells else '-':>{width}}")
                continue
            failed = [misses for misses in runs if misses]
            letters = "".join(sorted({miss[0] for misses in failed for miss in misses}, key="ogspc".index))
            count = f"{len(failed)}/{len(runs)} " if len(runs) > 1 and failed else ""
            text.append(f"{count + letters if failed else 'ok':>{width}}")
            figures = " ".join(worst_of(failed))
            verdicts.setdefault((name, group), []).append(
                (not failed, f"{size_name(m, log2_l)} {count}{figures}", failed))
        lines.append("  " + f"{group:16}" + "".join(text))
    return lines


def worst_of(failed):
    """Largest figure of each criterion over several failed runs."""
    worst = {}
    for misses in failed:
        for miss in misses:
            value = float("inf") if miss[1:] == "x" else float(miss[1:])
            if value > worst.get(miss[0], (-1, ""))[0]:
                worst[miss[0]] = (value, miss)
    return [worst[letter][1] for letter in "ogspc" if letter in worst]


NOT_APPLICABLE = "not applicable"
FIXED_ROWS = ("sine mean SNDR >= 64.5 dB", "sine lowest SNDR", "sine settling <= 40", "noise settling <= 400",
              "AM carriers, intervention on", "AM carriers, intervention off")
FIGURE_ROWS = ("sine mean SNDR >= 64.5 dB", "sine lowest SNDR", "AM carriers, intervention off")


def rst_table(candidates, verdicts):
    rows = list(dict.fromkeys(row for _, row in verdicts))
    rows.sort(key=lambda row: FIXED_ROWS.index(row) if row in FIXED_ROWS else len(FIXED_ROWS))
    lines = [".. list-table::", "   :header-rows: 1", "", "   * - Input or target"]
    lines += [f"     - {name}" for name in candidates]
    for row in rows:
        lines.append(f"   * - {row}")
        for name in candidates:
            entries = verdicts.get((name, row), [])
            unfit = [f"{entry[1]} ({entry[2]})" for entry in entries if isinstance(entry[0], str)]
            entries = [entry for entry in entries if not isinstance(entry[0], str)]
            absent = [entry[1] for entry in entries if entry[0] is None]
            misses = [entry for entry in entries if entry[0] is False]
            if row in FIGURE_ROWS:
                cell = ", ".join(entry[1] for entry in entries if entry[0] is not None)
            elif misses and len(misses[0]) > 2:
                sizes = len(entries) - len(absent)
                worst = " ".join(worst_of([miss for entry in misses for miss in entry[2]]))
                design = [f"{entry[1].split(' ', 1)[0]} {entry[1].split(' ', 2)[2] if entry[0] is False else 'ok'}"
                          for entry in entries if entry[1].split(" ")[1] == "L2^13" and entry[1][:3] in ("M8 ", "M16")]
                cell = f"missed at {len(misses)} of {sizes} sizes, worst {worst}" + \
                    (f" (L2^13 {', '.join(design)})" if design else "")
            else:
                cell = "missed " + "; ".join(entry[1] for entry in misses) if misses else \
                    ("met" if len(absent) < len(entries) else "")
            unfit = [f"{NOT_APPLICABLE} at {', '.join(unfit)}"] if unfit else []
            lines.append("     - " + ("; ".join(filter(None, [cell] + unfit + absent)) or "not run"))
    return lines


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Schedule and guard decision table of the floating-point model.")
    parser.add_argument("--out", default="build/decision")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--candidates", nargs="*", help="names of registered candidates, all by default")
    parser.add_argument("--add", default="{}", help='extra candidates as JSON, {"name": {"field": value}}')
    parser.add_argument("--log2-l", type=int, nargs="+", default=list(BAD_LOG2_L))
    parser.add_argument("--bad-m", type=int, nargs="+", default=list(BAD_M))
    parser.add_argument("--good-m", type=int, nargs="*", default=list(GOOD_M))
    parser.add_argument("--sine-seeds", type=int, nargs="+", default=list(GOOD_SEEDS))
    parser.add_argument("--c2-long-m", type=int, nargs="*", default=list(C2_LONG_M),
                        help="M of the C2 sweep at L = 2^13")
    parser.add_argument("--long-m", type=int, nargs="*", default=list(BAD_M), help="M of the rows at L = 2^16")
    parser.add_argument("--long-rows", nargs="*", default=list(LONG_ROWS), help="bad inputs run at L = 2^16")
    parser.add_argument("--c2-step", type=int, default=1, help="every n-th tone of the C2 sweep at L = 2^13")
    parser.add_argument("--noise-m", type=int, nargs="*", default=list(GOOD_M))
    parser.add_argument("--cached", action="store_true", help="report the runs in the cache, run nothing")
    parser.add_argument("--aligned", "--review", dest="review", action="store_true",
                        help="add the bad inputs near the aligned frequencies, the V5 sweep and the V6 run")
    parser.add_argument("--near-m", type=int, nargs="*", default=list(NEAR_M), help="M of the V5 sweep")
    parser.add_argument("--weak-windows", type=int, default=WEAK_WINDOWS, help="windows of the V6 run, 0 for none")
    parser.add_argument("--weak-log2-l", type=int, nargs="*", default=[size[1] for size in WEAK_SIZES],
                        help="L of the V6 run")
    parser.add_argument("--kinds", nargs="+", default=list(RUNS), help="kinds of run to plan")
    parser.add_argument("--rows", nargs="*", help="plan only the bad inputs whose names begin so")
    args = parser.parse_args()

    registry = dict(CANDIDATES, **json.loads(args.add))
    known = {field.name for field in dataclasses.fields(fm.LoopSettings)}
    chosen, skipped = {}, []
    for name in args.candidates or registry:
        fields = registry[name]
        absent = sorted(set(fields) - known)
        if absent:
            skipped.append(f"{name}: not run, LoopSettings has no field {', '.join(absent)}")
        else:
            chosen[name] = fields

    out = Path(args.out)
    cache = out / "cache"
    cache.mkdir(parents=True, exist_ok=True)
    jobs = plan(chosen, args)
    results = execute(jobs, cache, args.jobs, args.cached)

    verdicts, detail, lines = {}, [], [" ".join(sys.argv), LEGEND]
    for name in chosen:
        lines += candidate_lines(name, [job for job in jobs if job["candidate"] == name], results, verdicts, detail)
    lines += skipped
    lines += ["", "Bad inputs: offset and gain moves (LSB), skew move, largest skew error and converged spread (rms,",
              "Ts), probe worst spur (dBc) and SNDR (dB) before and after, windows held, gear at the end, windows",
              "until the probe SNDR is back and until every loop has applied, bad windows in which every loop",
              "applied, run time (s), misses", DETAIL_HEADER]
    lines += detail
    table = "\n".join(lines) + "\n"
    (out / "decision_table.txt").write_text(table)
    (out / "decision_table.rst").write_text("\n".join(rst_table(chosen, verdicts)) + "\n")
    print(table)
    total = sum(result["seconds"] for result in results.values())
    print(f"run time of the jobs, summed: {total / 60:.1f} min")
    return 1 if any("error" in result for result in results.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
