#!/usr/bin/env python3
# ============================================================================
# run_targets.py : loop target runs on the RTL, in parallel
# ============================================================================

import argparse
import fnmatch
import json
import os
import shutil
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from loop_study import band_tones
from stimulus import loop_clocks

N             = 12
LOG2_L        = 13
SINE_WINDOWS  = 100
NOISE_WINDOWS = 600
AM_WINDOWS    = 40
PARTS         = (1, 2)

# windows of loop_still_long, for the memory and time estimates only
STILL_WINDOWS = 110

# the floating-point model's nine tones up to 0.44 fs, of which every second from the third, 0.34 and 0.44 included
TONES         = band_tones(9)[2::2]

# peak memory of a check per sample (clocks times M), from measured runs with a margin
CHECK_BYTES   = 110

# time limit of a step, from about a tenth of the rates seen on a loaded machine
STEP_TIME     = 300
SAMPLE_RATE   = 50e3
CLOCK_RATE    = 2e3

TARGET_SNDR   = 64.5
SINE_SETTLE   = 40
NOISE_SETTLE  = 400
SPUR_DBC      = -25
STILL_LSB     = 1


@dataclass
class Job:
    kind:    str
    m:       int
    seed:    int
    options: dict = field(default_factory=dict)
    label:   str = ""
    windows: int = 0

    @property
    def name(self):
        return f"target_{self.m}_{N}_{self.kind}_{self.label}"

    @property
    def clocks(self):
        return loop_clocks(self.windows, log2_l=LOG2_L)

    @property
    def samples(self):
        return self.clocks * self.m

    @property
    def memory(self):
        return self.samples * CHECK_BYTES


def plan():
    jobs = []
    for m in (8, 16):
        for seed in PARTS:
            for freq in TONES:
                jobs.append(Job("sine", m, seed, {"freq": round(freq, 6), "windows": SINE_WINDOWS},
                                f"{seed}_{freq:.4f}", SINE_WINDOWS))
        jobs.append(Job("noise", m, 1, {"windows": NOISE_WINDOWS}, "1", NOISE_WINDOWS))
        jobs.append(Job("still", m, 1, {}, "1", STILL_WINDOWS))
    for intervention, label in ((1, "on"), (0, "off")):
        jobs.append(Job("am_carriers", 2, 1, {"intervention": intervention, "windows": AM_WINDOWS}, label,
                        AM_WINDOWS))
    return jobs


# ============================================================================
# Running
# ============================================================================

def available_memory():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024
    return 8 << 30


def stage(step, command, limit, log, folder=ROOT):
    """Runs one step under timeout in folder; returns the exit status, 124 after a time-out."""
    log.write(f"$ {' '.join(str(part) for part in command)}\n")
    log.flush()
    start = time.time()
    status = subprocess.run(["timeout", str(int(limit)), *map(str, command)], stdout=log, stderr=subprocess.STDOUT,
                            cwd=folder).returncode
    log.write(f"step took {time.time() - start:.0f} s of {int(limit)} s allowed\n")
    if status == 124:
        log.write(f"FAIL {step} timed out after {int(limit)} s\n")
    elif status != 0:
        log.write(f"FAIL {step} exit status {status}\n")
    return status


def run_job(job, arguments):
    out = arguments.out
    work = out / "work" / job.name
    work.mkdir(parents=True, exist_ok=True)
    text = out / f"{job.name}.txt"
    figures = out / f"{job.name}.json"
    figures.unlink(missing_ok=True)
    files = {suffix: work / f"{job.name}{suffix}" for suffix in (".scn", ".log", ".json", ".lanes.npy")}
    simulator = arguments.build / f"tb_{job.m}_{N}" / "Vskw_tb"
    start = time.time()
    generate = [arguments.python, "dv/model/gen_long.py", "--case", f"targets/{job.kind}", "--m", job.m, "--n", N,
                "--seed", job.seed, "--out", work, "--name", job.name,
                "--option", *[f"{key}={value}" for key, value in job.options.items()]]
    simulate = [simulator, f"+scenario={files['.scn']}", f"+log={files['.log']}", "+verilator+rand+reset+2",
                "+verilator+seed+7"]
    check = [arguments.python, "dv/model/check_long.py", "--scenario", files[".scn"], "--log", files[".log"],
             "--meta", files[".json"], "--figures", figures, "--name", job.name]
    with open(text, "w") as log:
        status = stage("generation", generate, STEP_TIME + job.samples / SAMPLE_RATE, log)
        if status == 0:
            simulated = stage("simulation", simulate, STEP_TIME + job.clocks / CLOCK_RATE, log, work)
            status = stage("check", check, STEP_TIME + job.samples / SAMPLE_RATE, log) or simulated
    line = subprocess.run(["scripts/result.sh", str(status), job.name, str(text)], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip()
    (out / f"{job.name}.res").write_text(line + "\n")
    if status == 0 and not arguments.keep:
        shutil.rmtree(work)
    print(f"{line} ({time.time() - start:.0f} s)", flush=True)
    return status


def run_all(jobs, arguments):
    """Starts the largest pending run whose estimated memory fits beside the running ones, up to the job count;
    a run alone always starts."""
    limit = available_memory() * 0.7
    pending = sorted(jobs, key=lambda job: -job.samples)
    running = {}
    condition = threading.Condition()

    def worker(job):
        try:
            run_job(job, arguments)
        except Exception as error:  # a run that cannot be carried out fails
            (arguments.out / f"{job.name}.res").write_text(f"FAIL {job.name} not run: {error}\n")
        finally:
            with condition:
                del running[job.name]
                condition.notify()

    with condition:
        while pending or running:
            used = sum(job.memory for job in running.values())
            fitting = [job for job in pending if not running or used + job.memory <= limit]
            if fitting and len(running) < arguments.jobs:
                job = fitting[0]
                pending.remove(job)
                running[job.name] = job
                threading.Thread(target=worker, args=(job,)).start()
            else:
                condition.wait()


# ============================================================================
# Summary
# ============================================================================

def load_figures(out, jobs):
    loaded = {}
    for job in jobs:
        path = out / f"{job.name}.json"
        result = (out / f"{job.name}.res").read_text() if (out / f"{job.name}.res").exists() else ""
        if result.startswith("PASS") and path.exists():
            loaded[job.name] = json.loads(path.read_text())
    return loaded


def verdict(met):
    return "met" if met else "missed"


def run_table(jobs, figures):
    lines = [f"{'Run':<36} {'SNDR (dB)':>10} {'settled':>8} {'final (dB)':>10} {'gear':>4} {'rejected':>8} "
             f"{'rollbacks':>9}"]
    for job in jobs:
        record = figures.get(job.name)
        if record is None:
            lines.append(f"{job.name:<36} run failed, no figures")
            continue
        sndr = f"{record['sndr_db']:.2f}" if "sndr_db" in record else "-"
        final = f"{record['final_db']:.2f}" if "final_db" in record else "-"
        lines.append(f"{job.name:<36} {sndr:>10} {record.get('settled', '-'):>8} {final:>10} "
                     f"{record.get('gear', '-'):>4} {record.get('reject_cnt', '-'):>8} "
                     f"{record.get('rollback_cnt', '-'):>9}")
    return lines


def sine_rows(jobs, figures, m):
    chosen = [job for job in jobs if job.kind == "sine" and job.m == m]
    records = [figures[job.name] for job in chosen if job.name in figures]
    if not records:
        return [(f"Sinusoids, M = {m}", "", "-", "no run passed")] if chosen else []
    failed = len(chosen) - len(records)
    note = f", {failed} runs failed" if failed else ""
    mean = sum(record["sndr_db"] for record in records) / len(records)
    worst = max(records, key=lambda record: record["settled"])
    slow = sum(record["settled"] > SINE_SETTLE for record in records)
    return [(f"Mean SNDR after 100 cycles, {len(records)} sinusoids, M = {m}", f">= {TARGET_SNDR} dB",
             verdict(mean >= TARGET_SNDR), f"{mean:.2f} dB{note}"),
            (f"Worst cycle within 1 dB of final SNDR, sinusoids, M = {m}", f"<= {SINE_SETTLE}", verdict(slow == 0),
             f"{worst['settled']} ({worst['options']['freq']:.4f} fs, part {worst['seed']}), {slow} of "
             f"{len(records)} slower{note}")]


def single_rows(job, record):
    if record is None:
        return [(f"{job.name}", "", "-", "run failed")]
    if job.kind == "noise":
        return [(f"Cycle within 1 dB of final SNDR, low-passed noise, M = {job.m}", f"<= {NOISE_SETTLE}",
                 verdict(record["settled"] <= NOISE_SETTLE),
                 f"{record['settled']} (final {record['final_db']:.2f} dB, {job.windows} windows)")]
    if job.kind == "still":
        rows = []
        for kind, move in record["moves"].items():
            where = f" ({move['where']})" if move["where"] else ""
            rows.append((f"Largest coefficient move over the {kind} windows, M = {job.m}", f"<= {STILL_LSB} LSB",
                         verdict(move["largest_move"] <= STILL_LSB),
                         f"{move['largest_move']} LSB{where} in {move['reads']} reads, "
                         f"{record.get('reject_cnt', '-')} windows rejected"))
        return rows
    spur = next(iter(record["spurs"].values()))
    label = f"Worst skew spur, three AM carriers, M = {job.m}, intervention {job.label}"
    measured = f"{spur['after_dbc']:.2f} dBc ({spur['before_dbc']:.2f} dBc before)"
    if job.options["intervention"]:
        return [(label, f"<= {SPUR_DBC} dBc", verdict(spur["after_dbc"] <= SPUR_DBC), measured)]
    return [(label, "none", "-", measured)]


def summary(jobs, figures):
    lines = [f"Loop targets on the RTL, L = 2^{LOG2_L}, N = {N}, every beat and read compared with the transaction "
             "model", ""]
    lines += run_table(jobs, figures)
    rows = []
    for m in (8, 16):
        rows += sine_rows(jobs, figures, m)
        rows += [row for job in jobs if job.m == m and job.kind in ("noise", "still")
                 for row in single_rows(job, figures.get(job.name))]
    rows += [row for job in jobs if job.kind == "am_carriers" for row in single_rows(job, figures.get(job.name))]
    lines += ["", f"{'Figure':<66} {'Target':<12} {'Verdict':<7} Measured"]
    lines += [f"{label:<66} {target:<12} {judged:<7} {measured}" for label, target, judged, measured in rows]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Run the loop target cases on the RTL and report the figures.")
    parser.add_argument("--build", type=Path, default=ROOT / "build", help="folder holding tb_M_N/Vskw_tb")
    parser.add_argument("--out", type=Path, help="results folder, BUILD/targets/rtl by default")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--only", default="*", help="run only the runs whose name matches this pattern")
    parser.add_argument("--keep", action="store_true", help="keep the scenario and log files of passing runs")
    parser.add_argument("--list", action="store_true", help="print the run names")
    arguments = parser.parse_args()
    arguments.build = arguments.build.resolve()
    arguments.out = (arguments.out or arguments.build / "targets" / "rtl").resolve()

    jobs = [job for job in plan() if fnmatch.fnmatch(job.name, arguments.only)]
    if arguments.list:
        print("\n".join(job.name for job in jobs))
        return 0
    arguments.out.mkdir(parents=True, exist_ok=True)
    arguments.jobs = max(arguments.jobs, 1)
    for job in jobs:
        (arguments.out / f"{job.name}.res").unlink(missing_ok=True)
    start = time.time()
    run_all(jobs, arguments)

    report = summary(jobs, load_figures(arguments.out, jobs))
    report += f"\n\n{len(jobs)} runs in {(time.time() - start) / 60:.1f} minutes with {arguments.jobs} jobs\n"
    (arguments.out / "figures.txt").write_text(report)
    print(report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
