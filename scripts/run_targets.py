#!/usr/bin/env python3
# ============================================================================
# run_targets.py : loop target runs on the RTL or the model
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

import loop_study
from loop_study import band_tones
from stimulus import loop_clocks

N                   = 12
LOG2_L              = 13
SINE_WINDOWS        = 100
NOISE_WINDOWS       = 600
MODEL_NOISE_WINDOWS = 800
AM_WINDOWS          = 40
PARTS               = (1, 2)

# windows of loop_still_long, for the memory and time estimates only
STILL_WINDOWS       = 110

# the floating-point model's nine tones up to 0.44 fs; the RTL runs every second from the third, 0.34 and 0.44
# included
MODEL_TONES         = band_tones(9)
TONES               = MODEL_TONES[2::2]

# peak memory of a check per sample (clocks times M), from measured runs with a margin
CHECK_BYTES         = 110
FLOAT_MEMORY        = 1 << 30

# time limit of a step, from about a tenth of the rates seen on a loaded machine
STEP_TIME           = 300
SAMPLE_RATE         = 50e3
CLOCK_RATE          = 2e3

TARGET_SNDR         = 64.5
SINE_SETTLE         = 40
NOISE_SETTLE        = 400
SPUR_DBC            = -25
STILL_LSB           = 1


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
        return FLOAT_MEMORY if self.floating else self.samples * CHECK_BYTES

    @property
    def floating(self):
        return self.kind.startswith("float_")


def plan(model=False):
    """The RTL subset, or with model the transaction model's breadth and the floating-point runs beside it."""
    tones = MODEL_TONES if model else TONES
    noise_windows = MODEL_NOISE_WINDOWS if model else NOISE_WINDOWS
    jobs = []
    for m in (8, 16):
        for seed in PARTS:
            for freq in tones:
                jobs.append(Job("sine", m, seed, {"freq": round(freq, 6), "windows": SINE_WINDOWS},
                                f"{seed}_{freq:.4f}", SINE_WINDOWS))
        jobs.append(Job("noise", m, 1, {"windows": noise_windows}, "1", noise_windows))
        jobs.append(Job("still", m, 1, {}, "1", STILL_WINDOWS))
    if model:
        jobs += [Job("float_" + job.kind, job.m, job.seed, job.options, job.label, job.windows) for job in jobs
                 if job.kind in ("sine", "noise")]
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
    if job.floating:
        run = [arguments.python, "scripts/run_targets.py", "--model", "--float-run", job.name, "--out", out]
        with open(text, "w") as log:
            status = stage("floating-point run", run, STEP_TIME + job.samples / SAMPLE_RATE, log)
        return finish(job, arguments, status, text, work, start)
    generate = [arguments.python, "dv/model/gen_long.py", "--case", f"targets/{job.kind}", "--m", job.m, "--n", N,
                "--seed", job.seed, "--out", work, "--name", job.name,
                "--option", *[f"{key}={value}" for key, value in job.options.items()]]
    simulate = [simulator, f"+scenario={files['.scn']}", f"+log={files['.log']}", "+verilator+rand+reset+2",
                "+verilator+seed+7"]
    check = [arguments.python, "dv/model/check_long.py", "--scenario", files[".scn"], "--log", files[".log"],
             "--meta", files[".json"], "--figures", figures, "--name", job.name]
    if arguments.model:
        check = [part for part in check if part not in ("--log", files[".log"])]
    with open(text, "w") as log:
        status = stage("generation", generate, STEP_TIME + job.samples / SAMPLE_RATE, log)
        if status == 0 and arguments.model:
            status = stage("model", check, STEP_TIME + job.samples / SAMPLE_RATE, log)
        elif status == 0:
            simulated = stage("simulation", simulate, STEP_TIME + job.clocks / CLOCK_RATE, log, work)
            status = stage("check", check, STEP_TIME + job.samples / SAMPLE_RATE, log) or simulated
    return finish(job, arguments, status, text, work, start)


def finish(job, arguments, status, text, work, start):
    out = arguments.out
    line = subprocess.run(["scripts/result.sh", str(status), job.name, str(text)], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip()
    (out / f"{job.name}.res").write_text(line + "\n")
    if status == 0 and not arguments.keep and work.exists():
        shutil.rmtree(work)
    print(f"{line} ({time.time() - start:.0f} s)", flush=True)
    return status


def float_run(job, out):
    """One floating-point loop run with ideal filters, as the floating-point model's own target runs take it."""
    if job.kind == "float_sine":
        row = loop_study.sine_run((job.m, job.options["freq"], job.seed, job.windows, {}, "ideal"))
        record = {"kind": "sine", **row}
    else:
        run = loop_study.noise_run((job.m, job.seed, job.windows, {}))
        settled, final, blocks = loop_study.block_settling(run["history"])
        history = run["history"]
        record = {"kind": "noise", "settled": settled, "final_db": final, "blocks": blocks,
                  "gear": history[-1]["gear"], "rollback_cnt": sum(entry["rollback"] for entry in history)}
    record.update(name=job.name, options=job.options, seed=job.seed, m=job.m)
    (out / f"{job.name}.json").write_text(json.dumps(record, indent=1, default=lambda value: value.item()) + "\n")
    print(f"PASS {job.name} {record['kind']} run of {job.windows} windows")
    return 0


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


def causes(met, failed=0):
    """Failure categories of a figure: a run of it failed, its target missed."""
    return (["run"] if failed else []) + ([] if met else ["target"])


def verdict(judged):
    return "-" if judged is None else "missed" if judged else "met"


def floating_twin(job, figures):
    return figures.get(f"target_{job.m}_{N}_float_{job.kind}_{job.label}")


def run_table(jobs, figures, model):
    beside = f" {'float (dB)':>10} {'settled':>8}" if model else ""
    lines = [f"{'Run':<36} {'SNDR (dB)':>10} {'settled':>8} {'final (dB)':>10} {'gear':>4} {'rejected':>8} "
             f"{'rollbacks':>9}" + beside]
    for job in jobs:
        if job.floating:
            continue
        record = figures.get(job.name)
        if record is None:
            lines.append(f"{job.name:<36} run failed, no figures")
            continue
        sndr = f"{record['sndr_db']:.2f}" if "sndr_db" in record else "-"
        final = f"{record['final_db']:.2f}" if "final_db" in record else "-"
        line = (f"{job.name:<36} {sndr:>10} {record.get('settled', '-'):>8} {final:>10} "
                f"{record.get('gear', '-'):>4} {record.get('reject_cnt', '-'):>8} {record.get('rollback_cnt', '-'):>9}")
        if model and job.kind in ("sine", "noise"):
            twin = floating_twin(job, figures)
            if twin is None:
                line += f" {'failed':>10}"
            else:
                key = "sndr_db" if job.kind == "sine" else "final_db"
                line += f" {twin[key]:>10.2f} {twin['settled']:>8}"
        lines.append(line)
    return lines


def sine_figures(records):
    """Mean and lowest SNDR with the lowest run's tone, and the slowest settling with its tone."""
    mean = sum(record["sndr_db"] for record in records) / len(records)
    lowest = min(records, key=lambda record: record["sndr_db"])
    slowest = max(records, key=lambda record: record["settled"])
    return {"mean": mean, "lowest": lowest["sndr_db"], "lowest_tone": lowest["options"]["freq"],
            "lowest_part": lowest["seed"], "settled": slowest["settled"], "slowest_tone": slowest["options"]["freq"],
            "slowest_part": slowest["seed"], "slow": sum(record["settled"] > SINE_SETTLE for record in records)}


def sine_table(jobs, figures, model):
    lines = [f"{'M':>3} {'runs':>4} {'mean (dB)':>9} {'lowest (dB)':>11} {'lowest tone':>11} {'worst settled':>13} "
             f"{'at tone':>7}" + (f" {'float mean':>10} {'lowest':>7} {'at tone':>7} {'settled':>7}" if model else "")]
    for m in (8, 16):
        records = [figures[job.name] for job in jobs if job.kind == "sine" and job.m == m and job.name in figures]
        twins = [figures[f"target_{m}_{N}_float_sine_{job.label}"] for job in jobs
                 if job.kind == "sine" and job.m == m and f"target_{m}_{N}_float_sine_{job.label}" in figures]
        if not records:
            lines.append(f"{m:>3} no run passed")
            continue
        own = sine_figures(records)
        line = (f"{m:>3} {len(records):>4} {own['mean']:>9.2f} {own['lowest']:>11.2f} {own['lowest_tone']:>11.4f} "
                f"{own['settled']:>13} {own['slowest_tone']:>7.4f}")
        if model and twins:
            floating = sine_figures(twins)
            line += (f" {floating['mean']:>10.2f} {floating['lowest']:>7.2f} {floating['lowest_tone']:>7.4f} "
                     f"{floating['settled']:>7}")
        lines.append(line)
    return lines


def tone_table(jobs, figures):
    lines = [f"{'M':>3} {'tone (fs)':>9} " + " ".join(f"{f'part {seed} (dB)':>13} {'settled':>7} {'float (dB)':>10} "
                                                     f"{'settled':>7}" for seed in PARTS)]
    planned = {(job.m, job.options["freq"]) for job in jobs if job.kind == "sine"}
    for m in (8, 16):
        for freq in MODEL_TONES:
            if (m, round(freq, 6)) not in planned:
                continue
            line = f"{m:>3} {freq:>9.4f}"
            for seed in PARTS:
                label = f"{seed}_{freq:.4f}"
                own = figures.get(f"target_{m}_{N}_sine_{label}")
                twin = figures.get(f"target_{m}_{N}_float_sine_{label}")
                line += (f" {own['sndr_db']:>13.2f} {own['settled']:>7}" if own else f" {'failed':>13} {'-':>7}")
                line += (f" {twin['sndr_db']:>10.2f} {twin['settled']:>7}" if twin else f" {'failed':>10} {'-':>7}")
            lines.append(line)
    return lines


def sine_rows(jobs, figures, m):
    chosen = [job for job in jobs if job.kind == "sine" and job.m == m]
    records = [figures[job.name] for job in chosen if job.name in figures]
    twins = [floating_twin(job, figures) for job in chosen if floating_twin(job, figures) is not None]
    if not records:
        return [(f"sine_mean_{m}", f"Sinusoids, M = {m}", "", ["run"], "no run passed", "")] if chosen else []
    failed = len(chosen) - len(records)
    note = f", {failed} runs failed" if failed else ""
    own = sine_figures(records)
    mean_beside = settle_beside = ""
    if twins:
        floating = sine_figures(twins)
        mean_beside = (f"{floating['mean']:.2f} dB, lowest {floating['lowest']:.2f} dB at "
                       f"{floating['lowest_tone']:.4f} fs")
        settle_beside = f"{floating['settled']} ({floating['slowest_tone']:.4f} fs), {floating['slow']} slower"
    return [(f"sine_mean_{m}", f"Mean SNDR after 100 cycles, {len(records)} sinusoids, M = {m}",
             f">= {TARGET_SNDR} dB", causes(own["mean"] >= TARGET_SNDR, failed),
             f"{own['mean']:.2f} dB, lowest {own['lowest']:.2f} dB at {own['lowest_tone']:.4f} fs "
             f"(part {own['lowest_part']}){note}", mean_beside),
            (f"sine_settling_{m}", f"Worst cycle within 1 dB of final SNDR, sinusoids, M = {m}", f"<= {SINE_SETTLE}",
             causes(own["slow"] == 0, failed),
             f"{own['settled']} ({own['slowest_tone']:.4f} fs, part {own['slowest_part']}), {own['slow']} of "
             f"{len(records)} slower{note}", settle_beside)]


def single_rows(job, record, twin):
    if record is None:
        return [(f"{job.kind}_{job.m}", f"{job.name}", "", ["run"], "run failed", "")]
    if job.kind == "noise":
        beside = f"{twin['settled']} (final {twin['final_db']:.2f} dB)" if twin else "run failed"
        return [(f"noise_settling_{job.m}", f"Cycle within 1 dB of final SNDR, low-passed noise, M = {job.m}",
                 f"<= {NOISE_SETTLE}", causes(record["settled"] <= NOISE_SETTLE),
                 f"{record['settled']} (final {record['final_db']:.2f} dB, {job.windows} windows)", beside)]
    if job.kind == "still":
        rows = []
        for kind, move in record["moves"].items():
            where = f" ({move['where']})" if move["where"] else ""
            rows.append((f"still_{kind}_{job.m}", f"Largest coefficient move over the {kind} windows, M = {job.m}",
                         f"<= {STILL_LSB} LSB", causes(move["largest_move"] <= STILL_LSB),
                         f"{move['largest_move']} LSB{where} in {move['reads']} reads, "
                         f"{record.get('reject_cnt', '-')} windows rejected", "not run"))
        return rows
    spur = next(iter(record["spurs"].values()))
    label = f"Worst skew spur, three AM carriers, M = {job.m}, intervention {job.label}"
    measured = f"{spur['after_dbc']:.2f} dBc ({spur['before_dbc']:.2f} dBc before)"
    if job.options["intervention"]:
        return [(f"am_spurs_{job.m}", label, f"<= {SPUR_DBC} dBc", causes(spur["after_dbc"] <= SPUR_DBC), measured,
                 "not run")]
    return [(None, label, "none", None, measured, "not run")]


def figure_rows(jobs, figures):
    rows = []
    for m in (8, 16):
        rows += sine_rows(jobs, figures, m)
        rows += [row for job in jobs if job.m == m and job.kind in ("noise", "still")
                 for row in single_rows(job, figures.get(job.name), floating_twin(job, figures))]
    rows += [row for job in jobs if job.kind == "am_carriers"
             for row in single_rows(job, figures.get(job.name), None)]
    return rows


def summary(jobs, figures, rows, model):
    where = ("on the transaction model alone, with the floating-point model (ideal filters) beside it" if model else
             "on the RTL, every beat and read compared with the transaction model")
    lines = [f"Loop targets {where}, L = 2^{LOG2_L}, N = {N}", ""]
    lines += run_table(jobs, figures, model)
    lines += ["", "Sinusoids after 100 cycles"] + sine_table(jobs, figures, model)
    if model:
        lines += ["", "Sinusoids by tone"] + tone_table(jobs, figures)
    heading = f"{'Measured':<56} Floating-point model" if model else "Measured"
    lines += ["", f"{'Figure':<66} {'Target':<12} {'Verdict':<7} {heading}"]
    lines += [f"{label:<66} {target:<12} {verdict(judged):<7} " + (f"{measured:<56} {floating}" if model else measured)
              for _, label, target, judged, measured, floating in rows]
    return "\n".join(lines)


def write_results(rows, out, model):
    # one result line a target, which fails with its categories when the target is missed or a run failed
    prefix = "targets_model" if model else "targets_rtl"
    for key, label, target, judged, measured, _ in rows:
        if key is None:
            continue
        name = f"{prefix}_{key}"
        text = f"{label}: {measured} against {target}"
        if judged:
            line = f"FAIL {name} failures: {', '.join(f'{category} 1' for category in judged)} ({text})"
        else:
            line = f"PASS {name} {text}"
        (out / f"{name}.res").write_text(line + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the loop target cases on the RTL or the model and report the "
                                                 "figures.")
    parser.add_argument("--build", type=Path, default=ROOT / "build", help="folder holding tb_M_N/Vskw_tb")
    parser.add_argument("--out", type=Path, help="results folder, BUILD/targets/rtl or BUILD/targets/model by "
                                                 "default")
    parser.add_argument("--model", action="store_true",
                        help="the transaction model alone over the wider breadth, with the floating-point runs")
    parser.add_argument("--float-run", metavar="NAME", help="carry out one floating-point run of the plan")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--only", default="*", help="run only the runs whose name matches this pattern")
    parser.add_argument("--keep", action="store_true", help="keep the scenario and log files of passing runs")
    parser.add_argument("--list", action="store_true", help="print the run names")
    arguments = parser.parse_args()
    arguments.build = arguments.build.resolve()
    folder = "model" if arguments.model else "rtl"
    arguments.out = (arguments.out or arguments.build / "targets" / folder).resolve()
    if arguments.float_run:
        return float_run(next(job for job in plan(True) if job.name == arguments.float_run), arguments.out)

    jobs = [job for job in plan(arguments.model) if fnmatch.fnmatch(job.name, arguments.only)]
    if arguments.list:
        print("\n".join(job.name for job in jobs))
        return 0
    arguments.out.mkdir(parents=True, exist_ok=True)
    arguments.jobs = max(arguments.jobs, 1)
    for stale in [*arguments.out.glob("target_*.res"), *arguments.out.glob("targets_*.res")]:
        stale.unlink()
    start = time.time()
    run_all(jobs, arguments)

    figures = load_figures(arguments.out, jobs)
    rows = figure_rows(jobs, figures)
    write_results(rows, arguments.out, arguments.model)
    report = summary(jobs, figures, rows, arguments.model)
    report += f"\n\n{len(jobs)} runs in {(time.time() - start) / 60:.1f} minutes with {arguments.jobs} jobs\n"
    (arguments.out / "figures.txt").write_text(report)
    print(report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
