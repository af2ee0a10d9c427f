#!/usr/bin/env python3
# ============================================================================
# candidate_study.py : short probes of the schedule and guard candidates
# ============================================================================

import argparse
import copy
import json
import sys
from multiprocessing import Pool

from fractions import Fraction

import numpy as np

import float_model as fm
import loop_study as ls
from stimulus import LowpassNoise, Tone

PROBE_AMPLITUDE = 0.1
PROBE_WINDOWS   = 50
LEAD_WINDOWS    = 100
EDGE_FREQ       = 0.44
NEAR_WINDOWS    = 60
NOISE_LSB       = 200
SIDE_LSB        = 1500
LOWPASS_WINDOWS = 24


def band_edge(job):
    m, seed, windows, fields = job
    loop = fm.run_loop(m, 12, Tone(EDGE_FREQ, ls.SINE_AMPLITUDE, 0.2 + seed), windows, seed=seed,
                       measure_every=windows, **fields)
    settled, _ = fm.settled_window([entry for entry in loop.records if "sndr_db" in entry] or loop.records)
    last = loop.records[-1]
    return {"probe": "edge", "m": m, "seed": seed, "sndr_db": last["sndr_db"], "gear": last["gear"],
            "skew_rms": last["skew_rms"], "offset_rms": last["offset_rms"]}


def edge_settling(job):
    m, seed, windows, fields = job
    loop = fm.run_loop(m, 12, Tone(EDGE_FREQ, ls.SINE_AMPLITUDE, 0.2 + seed), windows, seed=seed, **fields)
    settled, final = fm.settled_window(loop.records)
    return {"probe": "settle", "m": m, "seed": seed, "settled": settled, "final_db": final}


def aligned(job):
    """From a loop converged on a sinusoid, a -20 dBFS tone at k fs/M + units fs/(M^2 PERIOD) for 50 windows."""
    m, seed, k, units, fields = job
    loop, spread = ls.converged_loop(m, seed, 13 - fm.clog2(m), LEAD_WINDOWS, fields)
    row = ls.c2_run((loop, k, units))
    row.update(probe="aligned", seed=seed, spread=spread, failed=ls.c2_failed(row, spread))
    return row


def stillness(job):
    """As aligned, without spectrum figures, so a tone near fs/2 at M = 2 can be run."""
    m, seed, k, units, fields = job
    loop, spread = ls.converged_loop(m, seed, 13 - fm.clog2(m), LEAD_WINDOWS, fields)
    freq = k / m + units / (m * m * loop.schedule.period(0))
    freq = 1 - freq if freq > 0.5 else freq
    tone = Tone(freq, ls.C2_AMPLITUDE, 0.5)
    initial = loop.applied()
    truth = loop.array.skew - loop.array.skew.mean()
    held, skew_error = 0, 0.0
    for _ in range(PROBE_WINDOWS):
        held += bool(loop.step(tone, metrics=False)["held"])
        skew_error = max(skew_error, float(np.max(np.abs(loop.applied()[0] - truth))))
    final = loop.applied()
    offset = float(np.max(np.abs(final[1] - initial[1])))
    gain = float(np.max(np.abs(final[2] - initial[2]))) * 2.0 ** (loop.n - 1)
    return {"probe": "still", "m": m, "seed": seed, "k": k, "units": units, "freq": freq, "offset_lsb": offset,
            "gain_lsb": gain, "skew_error": skew_error, "spread": spread, "held": held,
            "failed": offset > 1 or gain > 1 or skew_error > spread}


def near_aligned(job):
    """From reset, a full-scale tone near k fs/2M or k fs/M: SNDR, settling and windows held."""
    m, seed, freq, fields = job
    loop = fm.run_loop(m, 12, Tone(freq, ls.SINE_AMPLITUDE, 0.2 + seed), NEAR_WINDOWS, seed=seed, **fields)
    settled, final = fm.settled_window(loop.records)
    held = sum(bool(entry["held"]) for entry in loop.records)
    return {"probe": "near", "m": m, "seed": seed, "freq": freq, "sndr_db": loop.records[-1]["sndr_db"],
            "settled": settled, "final_db": final, "held": held}


def still_run(loop, spread, source_of, windows=PROBE_WINDOWS):
    """Coefficient moves of a converged loop over a number of windows of source_of(window)."""
    initial = loop.applied()
    truth = loop.array.skew - loop.array.skew.mean()
    held, skew_error = 0, 0.0
    applied = dict.fromkeys(fm.LOOPS, 0)
    for _ in range(windows):
        figures = loop.step(source_of(loop.window), metrics=False)
        held += bool(figures["held"])
        for name in figures["applied"]:
            applied[name] += 1
        skew_error = max(skew_error, float(np.max(np.abs(loop.applied()[0] - truth))))
    final = loop.applied()
    offset = float(np.max(np.abs(final[1] - initial[1])))
    gain = float(np.max(np.abs(final[2] - initial[2]))) * 2.0 ** (loop.n - 1)
    return {"offset_lsb": offset, "gain_lsb": gain, "skew_error": skew_error, "spread": spread, "held": held,
            "applied": applied, "failed": offset > 1 or gain > 1 or skew_error > spread}


def fresh_noise(m, rms, band, seed):
    period = 1 << (m * ((1 << 13) + 1024)).bit_length()
    return lambda window: LowpassNoise(rms=rms, band=band, seed=[seed, window], period=period)


def noisy_tone(job):
    """A k = 1 stationary tone of amplitude LSB in fresh wideband noise of NOISE_LSB rms, from a converged loop."""
    m, seed, amplitude, fields = job
    loop, spread = ls.converged_loop(m, seed, 13 - fm.clog2(m), LEAD_WINDOWS, fields)
    full_scale = 2.0 ** (loop.n - 1)
    tone = Tone(Fraction(1, m) + Fraction(1, m * m * int(loop.schedule.period(0))), amplitude / full_scale, 0.5)
    noise = fresh_noise(m, NOISE_LSB / full_scale, 0.88, seed)
    row = still_run(loop, spread, lambda window: tone + noise(window))
    row.update(probe="noisy", m=m, seed=seed, amplitude=amplitude)
    return row


def two_tone(job):
    """A tone of amplitude LSB at fs/2M + fs/(2 M^2 PERIOD) beside one of SIDE_LSB at fs/4M, from a converged loop."""
    m, seed, amplitude, fields = job
    loop, spread = ls.converged_loop(m, seed, 13 - fm.clog2(m), LEAD_WINDOWS, fields)
    full_scale = 2.0 ** (loop.n - 1)
    first = Fraction(1, 2 * m) + Fraction(1, 2 * m * m * int(loop.schedule.period(0)))
    pair = Tone(first, amplitude / full_scale, 0.5) + Tone(Fraction(1, 4 * m), SIDE_LSB / full_scale, 0.1)
    row = still_run(loop, spread, lambda window: pair)
    row.update(probe="twotone", m=m, seed=seed, amplitude=amplitude)
    return row


def lowpass(job):
    """Fresh noise low-passed to a cutoff (fs), from a converged loop: windows applied per loop."""
    m, seed, cutoff, fields = job
    loop, spread = ls.converged_loop(m, seed, 13 - fm.clog2(m), LEAD_WINDOWS, fields)
    row = still_run(loop, spread, fresh_noise(m, ls.NOISE_RMS, 2 * cutoff, seed), LOWPASS_WINDOWS)
    row.update(probe="lowpass", m=m, seed=seed, cutoff=cutoff)
    return row


def tone_to_noise(job):
    m, seed, log2_l, fields = job
    row = ls.class_change_run((m, seed, log2_l, "tone", fields))
    row["probe"] = "change"
    return row


def parse_fields(items):
    fields = {}
    for item in items:
        name, value = item.split("=")
        fields[name] = value if value.isalpha() else int(value)
    return fields


def main():
    parser = argparse.ArgumentParser(description="Short probes of schedule and guard candidates.")
    parser.add_argument("probe", choices=("edge", "settle", "aligned", "still", "change", "near", "noisy", "twotone",
                                          "lowpass"))
    parser.add_argument("--m", type=int, nargs="+", default=[16])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--windows", type=int, default=100)
    parser.add_argument("--k", type=int, nargs="+", default=[1])
    parser.add_argument("--units", type=float, nargs="+", default=[1.0, 1.5])
    parser.add_argument("--log2-l", type=int, default=10)
    parser.add_argument("--freqs", type=float, nargs="+", default=[0.0625], help="near: tone frequencies (fs)")
    parser.add_argument("--levels", type=float, nargs="+", default=[150.0],
                        help="noisy and twotone: tone amplitudes (LSB), lowpass: cutoffs (fs)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE")
    args = parser.parse_args()
    fields = parse_fields(args.set)
    if args.probe in ("edge", "settle"):
        jobs = [(m, seed, args.windows, fields) for m in args.m for seed in args.seeds]
        work = band_edge if args.probe == "edge" else edge_settling
    elif args.probe in ("aligned", "still"):
        jobs = [(m, seed, k, units, fields) for m in args.m for seed in args.seeds for k in args.k
                for units in args.units]
        work = aligned if args.probe == "aligned" else stillness
    elif args.probe == "near":
        jobs = [(m, seed, freq, fields) for m in args.m for seed in args.seeds for freq in args.freqs]
        work = near_aligned
    elif args.probe in ("noisy", "twotone", "lowpass"):
        jobs = [(m, seed, level, fields) for m in args.m for seed in args.seeds for level in args.levels]
        work = {"noisy": noisy_tone, "twotone": two_tone, "lowpass": lowpass}[args.probe]
    else:
        jobs = [(m, seed, args.log2_l, fields) for m in args.m for seed in args.seeds]
        work = tone_to_noise
    with Pool(args.jobs) as pool:
        for row in pool.imap(work, jobs):
            print(json.dumps({"fields": fields, **row}, default=float))
    return 0


if __name__ == "__main__":
    sys.exit(main())
