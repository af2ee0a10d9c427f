#!/usr/bin/env python3
# ============================================================================
# gen_long.py : writes long scenarios block by block
# ============================================================================

import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gen import load_case
from stimulus import (ANALOG_FRACTION, FIRST_OUTPUT_FRAME, REQUEST_LEAD, json_default, lane_checksum, quantize,
                      terminate_early)

BLOCK = 1 << 14


def parse_options(items):
    """NAME=VALUE pairs for the case's build function, as int or float where they parse."""
    options = {}
    for item in items:
        name, _, text = item.partition("=")
        for kind in (int, float, str):
            try:
                options[name] = kind(text)
                break
            except ValueError:
                continue
    return options


def build_case(name, m, n, seed, options):
    return load_case(name).build(m, n, seed, **options)


# ============================================================================
# Lane words of a plain scenario
# ============================================================================

def check_plain(scenario):
    """The block writer follows one reset at clock 0 with no faults, delays, divider directives or TREADY patterns."""
    problems = []
    if len(scenario.resets) != 1 or scenario.resets[0][0] != 0:
        problems.append("more than the first reset")
    if scenario.faults or scenario.spontaneous or scenario.divider_holds:
        problems.append("lane or divider faults")
    if scenario.array_delays:
        problems.append("a delayed array start")
    if scenario.tready_patterns:
        problems.append("TREADY patterns")
    if scenario.lock_clock(0) is None:
        problems.append("no lock")
    if problems:
        raise ValueError("gen_long: the case has " + ", ".join(problems))


def lane_blocks(scenario):
    """Yields, block by block, the clock records' fields and the lane words that the array presents.

    The divider turns each request into a skip of the frame REQUEST_LEAD clocks later, terminates the frame before
    it early on every position but 0, and advances the rotation by one at each skip. Group 0 lanes carry a frame's
    words in its own clock and group 1 lanes one clock later, as the array model places them."""
    m, n, clocks = scenario.m, scenario.n, scenario.clocks
    release = scenario.resets[0][1]
    lock = scenario.lock_clock(0)
    skips = np.array([lock + frame for frame in scenario.skip_frames(0)], np.int64)
    rng = np.random.default_rng([scenario.seed, 0, 29])
    positions = np.arange(m)
    late = positions >= m // 2
    unresolved = math.ceil(n / m)
    previous = {"word": np.zeros(m, np.int64), "early": np.zeros(m, bool), "sampled": False}

    for first in range(0, clocks, BLOCK):
        clock = np.arange(first, min(first + BLOCK, clocks), dtype=np.int64)
        rst_n = clock >= release
        sampled = rst_n
        rotation = np.where(sampled, np.searchsorted(skips, clock, side="right") % m, -1)
        values = np.zeros((len(clock), m), np.int64)
        if sampled.any():
            values[sampled], _ = scenario.array.analog(scenario.signal, clock[sampled], rotation[sampled], rng)

        # quantize, terminate early, place each position on its sub-ADC's lane
        terminated = np.isin(clock + 1, skips) & sampled
        code = quantize(values, n)
        marked = terminated[:, None] & (positions[None, :] != 0)
        code = np.where(marked, terminate_early(code, unresolved), code)
        position_of = (positions[None, :] - np.maximum(rotation, 0)[:, None]) % m
        frame_word = np.take_along_axis(code, position_of, axis=1)
        frame_early = np.take_along_axis(marked, position_of, axis=1)

        # group 1 lanes carry the previous clock's frame
        valid = np.zeros((len(clock), m), bool)
        valid[:, ~late] = sampled[:, None]
        valid[:, late] = (np.r_[previous["sampled"], sampled[:-1]] & rst_n)[:, None]
        word = frame_word.copy()
        early = frame_early.copy()
        word[:, late] = np.vstack([previous["word"][late], frame_word[:-1, late]])
        early[:, late] = np.vstack([previous["early"][late], frame_early[:-1, late]])
        early &= valid
        word = np.where(valid, word, 0)
        previous = {"word": frame_word[-1], "early": frame_early[-1], "sampled": bool(sampled[-1])}
        yield clock, rst_n, rotation, values, valid, early, word


def lane_values(valid, early, word, n):
    """One 16-bit value a lane, as the checksum takes it: valid, flag and the N-bit word."""
    return ((valid.astype(np.uint16) << 15) | (early.astype(np.uint16) << 14)
            | (word & ((1 << n) - 1)).astype(np.uint16))


# ============================================================================
# Files
# ============================================================================

def write_scenario(scenario, directory, name):
    """Writes the scenario file and the lane values of every clock; returns the skip request clocks."""
    m, n = scenario.m, scenario.n
    lanes = np.zeros((scenario.clocks, m), np.uint16)
    value_format = " ".join(["{:x}"] * m)
    with open(directory / f"{name}.scn", "w") as handle:
        handle.write(f"cfg {m} {n} {ANALOG_FRACTION}\n")
        for clock, rst_n, rotation, values, valid, early, word in lane_blocks(scenario):
            checksum = lane_checksum(valid, early, word, n).tolist()
            lanes[clock] = lane_values(valid, early, word, n)
            rows = zip(rst_n.tolist(), rotation.tolist(), values.tolist(), checksum)
            handle.write("".join(f"c {int(high)} 1 {'-' if turn < 0 else f'{turn:x}'} "
                                 f"{value_format.format(*row)} {digest:08x}\n"
                                 for high, turn, row, digest in rows))
        for op in scenario.ops:
            if op["kind"] == "w":
                handle.write(f"a {op['setup']} w {op['address']:x} {op['data']:x} {op['strobe']:x}\n")
            else:
                handle.write(f"a {op['setup']} r {op['address']:x}\n")
        lock = scenario.lock_clock(0)
        requests = [lock + frame - REQUEST_LEAD for frame in scenario.skip_frames(0)]
        handle.write("".join(f"k {clock}\n" for clock in requests))
    np.save(directory / f"{name}.lanes.npy", lanes)
    return requests


def meta(scenario, name, options, requests):
    """The meta file of gen.py, without the per-clock arrays that Scenario.meta builds."""
    m = scenario.m
    lock = scenario.lock_clock(0)
    measures = []
    for entry in scenario.measures:
        record = {key: value for key, value in entry.items() if key != "coefficients"}
        record["fft_size"] = entry["frames"] * m
        if entry["signal_freq"] is not None:
            record["signal_bin"] = int(round(float(entry["signal_freq"]) * record["fft_size"]))
            record["signal_freq"] = float(entry["signal_freq"])
        record["first_clock"] = scenario.frame_clock(entry["first_frame"], entry["epoch"])
        record["coefficients"] = entry["coefficients"]
        measures.append(record)
    release, end = scenario.epoch_bounds(0)
    return {
        "case": name, "options": options, "m": m, "n": scenario.n, "seed": scenario.seed, "clocks": scenario.clocks,
        "early_bits": scenario.u, "first_output_frame": FIRST_OUTPUT_FRAME,
        "array": scenario.array.describe(), "signal": scenario.signal.describe(),
        "epochs": [{"index": 0, "release": release, "end": end, "lock": lock, "windows": scenario.windows(0)}],
        "skip_requests": requests, "faults": [], "tready": [],
        "apb": [dict(op) for op in scenario.ops], "host_loads": scenario.host_loads(), "measures": measures,
        "expect": scenario.expect,
    }


def main():
    parser = argparse.ArgumentParser(description="Write a long scenario, its lane values and its meta file.")
    parser.add_argument("--case", required=True, help="case path under dv/tests/cases, such as targets/sine")
    parser.add_argument("--m", type=int, default=16)
    parser.add_argument("--n", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--option", nargs="*", default=[], metavar="NAME=VALUE", help="arguments of build()")
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--name", help="file stem, the case's last path part by default")
    arguments = parser.parse_args()

    start = time.time()
    name = arguments.name or Path(arguments.case).name
    options = parse_options(arguments.option)
    scenario = build_case(arguments.case, arguments.m, arguments.n, arguments.seed, options)
    check_plain(scenario)
    arguments.out.mkdir(parents=True, exist_ok=True)
    requests = write_scenario(scenario, arguments.out, name)
    record = meta(scenario, arguments.case, options, requests)
    (arguments.out / f"{name}.json").write_text(json.dumps(record, indent=1, default=json_default) + "\n")
    print(f"gen_long: {arguments.case} {options} M={arguments.m} N={arguments.n} {scenario.clocks} clocks "
          f"{time.time() - start:.1f} s ok")
    return 0


if __name__ == "__main__":
    sys.exit(main())
