#!/usr/bin/env python3
# ============================================================================
# candidate_study.py : short probes of the schedule and guard candidates
# ============================================================================

import argparse
import copy
import json
import sys
from multiprocessing import Pool

import numpy as np

import float_model as fm
import loop_study as ls
from stimulus import Tone

PROBE_AMPLITUDE = 0.1
PROBE_WINDOWS   = 50
LEAD_WINDOWS    = 100
EDGE_FREQ       = 0.44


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


def tone_to_noise(job):
    m, seed, log2_l, fields = job
    row = ls.class_change_run((m, seed, log2_l, "tone", fields))
    row["probe"] = "change"
    return row


def parse_fields(items):
    fields = {}
    for item in items:
        name, value = item.split("=")
        fields[name] = int(value)
    return fields


def main():
    parser = argparse.ArgumentParser(description="Short probes of schedule and guard candidates.")
    parser.add_argument("probe", choices=("edge", "settle", "aligned", "change"))
    parser.add_argument("--m", type=int, nargs="+", default=[16])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--windows", type=int, default=100)
    parser.add_argument("--k", type=int, nargs="+", default=[1])
    parser.add_argument("--units", type=float, nargs="+", default=[1.0, 1.5])
    parser.add_argument("--log2-l", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE")
    args = parser.parse_args()
    fields = parse_fields(args.set)
    if args.probe in ("edge", "settle"):
        jobs = [(m, seed, args.windows, fields) for m in args.m for seed in args.seeds]
        work = band_edge if args.probe == "edge" else edge_settling
    elif args.probe == "aligned":
        jobs = [(m, seed, k, units, fields) for m in args.m for seed in args.seeds for k in args.k
                for units in args.units]
        work = aligned
    else:
        jobs = [(m, seed, args.log2_l, fields) for m in args.m for seed in args.seeds]
        work = tone_to_noise
    with Pool(args.jobs) as pool:
        for row in pool.imap(work, jobs):
            print(json.dumps({"fields": fields, **row}, default=float))
    return 0


if __name__ == "__main__":
    sys.exit(main())
