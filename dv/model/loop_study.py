#!/usr/bin/env python3
# ============================================================================
# loop_study.py : loop target runs of the floating-point model
# ============================================================================

import argparse
import copy
import dataclasses
import sys
from multiprocessing import Pool

import numpy as np

import float_model as fm
from stimulus import LowpassNoise, SkewDrift, Tone

SINE_AMPLITUDE = 0.891
NOISE_RMS      = 0.2
NOISE_BAND     = 0.88
NOISE_BLOCK    = 50
BURST_FREQ     = 0.1234
BURST_WINDOWS  = 15
CHANGE_FREQ    = 0.2871
C2_AMPLITUDE   = 0.1
C2_WINDOWS     = 50
C2_UNITS       = np.linspace(-2, 2, 17)
CLASS_LEAD     = 150
CLASS_WINDOWS  = 30
GROWTH_LEAD    = 150
GROWTH_SIZE    = 2e-3
GROWTH_WINDOWS = 40
GROWTH_FACTORS = (1.02, 1.05, 1.1, 1.2)

# plain gear steps, narrow offset and gain stores, no phase dither, for comparison runs
BASELINE = {"skew_shift_max": 9, "gear_run": 8, "ref_shift": 3, "store_extra_bits": 0, "shared_gear": 0,
            "doubling_gear": 0, "consistent_growth": 0, "rollback_drops_gear": 0, "phase_dither": 0,
            "hold_limit": 0, "ref_fraction_bits": 0, "ref_round_up": 0, "steady_rise": 0, "climb_margin": 0,
            "saturation_rollback": 0}

# rules before the bounded agreement hold, REF fraction bits, climb windows and the saturation run
PREVIOUS = {"hold_limit": 0, "ref_fraction_bits": 0, "ref_round_up": 0, "steady_rise": 0, "climb_margin": 0,
            "saturation_rollback": 0}

# two skip rates with a gear raise on a jump, for comparison; the C2 sweep fails with it
TWO_RATES = {"rate_count": 2, "jump_gear": 4, "hold_limit": 2, "ref_fraction_bits": 8, "steady_rise": 1}


def band_tones(count):
    """Tones evenly spread up to 0.88 Nyquist, the top one at 0.44 fs."""
    return [0.44 * (index + 1) / count for index in range(count)]


def noise_source(m, seed):
    """Fresh low-passed noise every window, each realization longer than one window's record."""
    period = 1 << (m * ((1 << 13) + 1024)).bit_length()
    return lambda window: LowpassNoise(rms=NOISE_RMS, band=NOISE_BAND, seed=[seed, window], period=period)


def stationary_frequency(m, log2_period, k, rate=0):
    """Tone near k fs/M whose phase on every sub-ADC is constant on average at the given rate."""
    period = 1 << (log2_period - rate)
    return k / m + k / (m * m * period)


def block_settling(history, block=NOISE_BLOCK, margin_db=1.0):
    """Noise SNDR averaged over blocks of windows; first block start from which every block is within margin of
    the last block."""
    values = [(entry["window"], 10 ** (-entry["sndr_db"] / 10)) for entry in history if "sndr_db" in entry]
    starts = sorted({window // block * block for window, _ in values})
    averages = [-10 * np.log10(np.mean([error for window, error in values if window // block * block == start]))
                for start in starts]
    final = averages[-1]
    for index, start in enumerate(starts):
        if min(averages[index:]) >= final - margin_db:
            return start, final, list(zip(starts, averages))
    return starts[-1] + block, final, list(zip(starts, averages))


# ============================================================================
# Runs
# ============================================================================

def sine_run(job):
    m, freq, seed, windows, fields, filters = job
    loop = fm.run_loop(m, 12, Tone(freq, SINE_AMPLITUDE, 0.2 + seed), windows, seed=seed, filters=filters, **fields)
    history = loop.records
    settled, final = fm.settled_window(history)
    last = history[-1]
    return {"m": m, "freq": freq, "seed": seed, "sndr_db": last["sndr_db"], "final_db": final, "settled": settled,
            "gear": last["gear"], "skew_rms": last["skew_rms"], "offset_rms": last["offset_rms"],
            "gain_rms": last["gain_rms"], "rollbacks": sum(entry["rollback"] for entry in history)}


def noise_run(job):
    m, seed, windows, fields = job
    loop = fm.run_loop(m, 12, noise_source(m, seed), windows, seed=seed, measure_every=5, **fields)
    keys = ("window", "gear", "skew_rms", "offset_rms", "gain_rms", "rollback", "sndr_db")
    return {"m": m, "seed": seed,
            "history": [{key: entry[key] for key in keys if key in entry} for entry in loop.records]}


def burst_run(job):
    """C1: converged on noise, a tone burst, then noise again; the gear must hold and nothing roll back."""
    m, seed, lead, fields = job
    loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(**fields), seed=seed)
    noise = noise_source(m, seed)
    loop.run(noise, lead, measure_every=lead)
    before = loop.gear
    loop.run(Tone(BURST_FREQ, SINE_AMPLITUDE, 0.4), BURST_WINDOWS, measure_every=BURST_WINDOWS)
    after = loop.run(noise, 30, measure_every=30)
    burst = loop.records[lead:]
    return {"m": m, "seed": seed, "gear_before": before, "gear_min": min(entry["gear"] for entry in burst),
            "gear_after": after[-1]["gear"], "rollbacks": sum(entry["rollback"] for entry in burst),
            "growth": sum(entry["growth"] for entry in burst)}


def stationary_run(job):
    """C3: a tone stationary at one rate from reset, then a sinusoid that must converge within 40 windows."""
    m, seed, k, lead, windows, fields = job
    settings = fm.LoopSettings(**fields)
    loop = fm.CalibrationLoop(m, 12, settings, seed=seed)
    freq = stationary_frequency(m, loop.schedule.log2_period, k)
    loop.run(Tone(freq, SINE_AMPLITUDE, 0.7), lead, measure_every=10)
    gear, skew = loop.gear, loop.records[-1]["skew_rms"]
    loop.run(Tone(CHANGE_FREQ, SINE_AMPLITUDE, 0.3), windows)
    settled, final = fm.settled_window(loop.records[lead:])
    return {"m": m, "seed": seed, "k": k, "freq": freq, "gear_at_change": gear, "skew_at_change": skew,
            "settled": settled - lead, "final_db": final,
            "applied_before": sum("skew" in entry["applied"] for entry in loop.records[:lead])}


def converged_loop(m, seed, log2_period, windows, fields):
    """Loop converged on a sinusoid, the starting point of the C2 sweep, and its skew spread.

    The spread is the largest distance of any skew from its true value over the last 20 windows.
    """
    loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(log2_period=log2_period, **fields), seed=seed)
    truth = loop.array.skew - loop.array.skew.mean()
    spread = 0.0
    for window in range(windows):
        loop.step(Tone(CHANGE_FREQ, SINE_AMPLITUDE, 0.3), metrics=False)
        if window >= windows - 20:
            spread = max(spread, float(np.max(np.abs(loop.applied()[0] - truth))))
    return loop, spread


def c2_run(job):
    """C2: from a converged loop, a -20 dBFS tone near k fs/M for 50 windows; coefficient moves and spurs."""
    loop, k, units = job
    m = loop.m
    freq = k / m + units / (m * m * loop.schedule.period(0))
    tone = Tone(freq, C2_AMPLITUDE, 0.5)
    initial = loop.applied()
    truth = loop.array.skew - loop.array.skew.mean()
    history, skew_error = [], 0.0
    for _ in range(C2_WINDOWS):
        history.append(loop.step(tone))
        skew_error = max(skew_error, float(np.max(np.abs(loop.applied()[0] - truth))))
    final = loop.applied()
    return {"m": m, "period": int(loop.schedule.period(0)), "k": k, "units": float(units), "freq": freq,
            "offset_lsb": float(np.max(np.abs(final[1] - initial[1]))),
            "gain_lsb": float(np.max(np.abs(final[2] - initial[2]))) * 2.0 ** (loop.n - 1),
            "skew_error": skew_error,
            "spur_start_dbc": max(entry["worst_spur_dbc"] for entry in history[:fm.RATES]),
            "spur_end_dbc": max(entry["worst_spur_dbc"] for entry in history[-fm.RATES:]),
            "held": sum(bool(entry["held"]) for entry in history),
            "gear_min": min(entry["gear"] for entry in history)}


def c2_sweep(pool, m, seed, lead, fields, drifts=C2_UNITS):
    """Rows of the C2 sweep at PERIOD = L/M and L/(2M), and the converged spread of each."""
    results = []
    for log2_period in (13 - fm.clog2(m), 12 - fm.clog2(m)):
        loop, spread = converged_loop(m, seed, log2_period, lead, fields)
        jobs = [(copy.deepcopy(loop), k, units) for k in range(1, m // 2 + 1) if k / m <= 0.44 for units in drifts]
        results.append((1 << log2_period, loop.gear, spread, pool.map(c2_run, jobs)))
    return results


def c2_failed(row, spread):
    return (row["offset_lsb"] > 1 or row["gain_lsb"] > 1 or row["skew_error"] > spread
            or row["spur_end_dbc"] > row["spur_start_dbc"] + 1)


def class_change_run(job):
    """A converged loop whose input changes from a tone to wideband noise or back; largest skew throw after it.

    The throw is the largest distance of any skew from its true value in the windows after the change, beside the
    largest distance over the last 20 windows before it.
    """
    m, seed, log2_l, first, fields = job
    loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(log2_l=log2_l, **fields), seed=seed)
    truth = loop.array.skew - loop.array.skew.mean()
    tone, noise = Tone(CHANGE_FREQ, SINE_AMPLITUDE, 0.3), noise_source(m, seed)
    sources = (tone, noise) if first == "tone" else (noise, tone)

    def source(part):
        chosen = sources[part]
        return chosen if isinstance(chosen, Tone) else chosen(loop.window)

    spread = 0.0
    for window in range(CLASS_LEAD):
        loop.step(source(0), metrics=False)
        if window >= CLASS_LEAD - 20:
            spread = max(spread, float(np.max(np.abs(loop.applied()[0] - truth))))
    gear = loop.gear
    throw = 0.0
    for _ in range(CLASS_WINDOWS):
        loop.step(source(1), metrics=False)
        throw = max(throw, float(np.max(np.abs(loop.applied()[0] - truth))))
    return {"m": m, "seed": seed, "log2_l": log2_l, "first": first, "gear": gear, "spread": spread, "throw": throw,
            "gear_after": loop.gear, "rollbacks": sum(entry["rollback"] for entry in loop.records)}


def starvation_run(job):
    """Every window of one rate rejected while a sinusoid plays from reset; applied updates and skew error."""
    m, seed, rate, windows, fields = job
    loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(**fields), seed=seed)
    loop.starved_rates = {rate}
    loop.run(Tone(CHANGE_FREQ, SINE_AMPLITUDE, 0.3), windows, measure_every=windows)
    last = loop.records[-1]
    return {"m": m, "seed": seed, "rate": rate, "applied": sum("skew" in entry["applied"] for entry in loop.records),
            "skew_rms": last["skew_rms"], "offset_rms": last["offset_rms"], "sndr_db": last["sndr_db"]}


def growth_run(job):
    """From a converged loop, input skews that grow by a factor per window; rollbacks and snapshots taken.

    The snapshot error is the distance of the last snapshot's skews from the skews in effect when the growth
    started, so a snapshot taken from the growth shows as an error of the order of the grown skews.
    """
    m, seed, factor, fields = job
    loop = fm.CalibrationLoop(m, 12, fm.LoopSettings(**fields), seed=seed)
    tone = Tone(CHANGE_FREQ, SINE_AMPLITUDE, 0.3)
    loop.run(tone, GROWTH_LEAD, measure_every=GROWTH_LEAD)
    start = loop.schedule.window_start(loop.window)
    pattern = np.random.default_rng([seed, 7]).normal(0, 1, m)
    pattern = (pattern - pattern.mean()) / np.std(pattern)
    drift = SkewDrift(tone, m, start, pattern, GROWTH_SIZE, factor, loop.schedule.span)
    base = loop.applied()[0].copy()
    history = loop.run(drift, GROWTH_WINDOWS, measure_every=GROWTH_WINDOWS)
    rollbacks = [entry["window"] - history[0]["window"] for entry in history if entry["rollback"]]
    snapshots = [entry["window"] - history[0]["window"] for entry in history if entry["snapshot"]]
    error = float(np.max(np.abs(fm.store_coefficients(loop.snapshot["skew"])[0] - base)))
    return {"m": m, "seed": seed, "factor": factor, "rollbacks": rollbacks, "snapshots": snapshots,
            "snapshot_error": error, "gear_end": loop.gear}


# ============================================================================
# Reports
# ============================================================================

def report_sine(pool, args, fields):
    jobs = [(m, freq, seed, args.windows, fields, args.filters) for m in args.m for seed in args.seeds
            for freq in band_tones(args.tones)]
    rows = pool.map(sine_run, jobs)
    print(f"Sinusoids at -1 dBFS, {args.windows} windows, {args.filters} filters")
    print(f"{'M':>3} {'seed':>4} {'f/fs':>7} {'SNDR':>7} {'settled':>7} {'gear':>4} {'skew rms':>9} "
          f"{'ofs rms':>7} {'gain rms':>9} {'rollback':>8}")
    for row in rows:
        print(f"{row['m']:3d} {row['seed']:4d} {row['freq']:7.4f} {row['sndr_db']:7.2f} {row['settled']:7d} "
              f"{row['gear']:4d} {row['skew_rms']:9.1e} {row['offset_rms']:7.3f} {row['gain_rms']:9.1e} "
              f"{row['rollbacks']:8d}")
    for m in args.m:
        chosen = [row for row in rows if row["m"] == m]
        print(f"M={m}: mean SNDR {np.mean([row['sndr_db'] for row in chosen]):.2f} dB, "
              f"worst settling {max(row['settled'] for row in chosen)} windows")


def report_noise(pool, args, fields):
    runs = pool.map(noise_run, [(m, seed, args.windows, fields) for m in args.m for seed in args.seeds])
    print(f"Low-passed noise, {NOISE_RMS} rms, band {NOISE_BAND} pi, SNDR averaged over {NOISE_BLOCK} windows")
    for run in runs:
        history = run["history"]
        settled, final, blocks = block_settling(history)
        print(f"M={run['m']} seed {run['seed']}: within 1 dB of the last block's {final:.2f} dB from window "
              f"{settled}, rollbacks {sum(entry['rollback'] for entry in history)}")
        print(f"{'window':>6} {'SNDR':>7} {'gear':>4} {'skew rms':>9} {'ofs rms':>7} {'gain rms':>9}")
        for start, average in blocks:
            entry = next(entry for entry in history if entry["window"] == start)
            print(f"{start:6d} {average:7.2f} {entry['gear']:4d} {entry['skew_rms']:9.2e} "
                  f"{entry['offset_rms']:7.3f} {entry['gain_rms']:9.1e}")


def report_burst(pool, args, fields):
    rows = pool.map(burst_run, [(m, seed, args.windows, fields) for m in args.m for seed in args.seeds])
    print(f"Tone burst of {BURST_WINDOWS} windows after {args.windows} windows of noise")
    for row in rows:
        print(f"M={row['m']} seed {row['seed']}: gear {row['gear_before']} before, lowest {row['gear_min']}, "
              f"{row['gear_after']} after, growth windows {row['growth']}, rollbacks {row['rollbacks']}")


def report_stationary(pool, args, fields):
    jobs = [(m, seed, k, 100, args.windows, fields) for m in args.m for seed in args.seeds for k in (1, 3)]
    print("Tone stationary at rate 0 for 100 windows, then a sinusoid")
    for row in pool.map(stationary_run, jobs):
        print(f"M={row['m']} seed {row['seed']} k={row['k']} ({row['freq']:.6f} fs): skew applied in "
              f"{row['applied_before']} of 100 windows, gear {row['gear_at_change']} and skew rms "
              f"{row['skew_at_change']:.1e} Ts at the change, within 1 dB of {row['final_db']:.2f} dB "
              f"{row['settled']} windows after it")


def report_c2(pool, args, fields):
    print(f"Tones at k fs/M + u fs/(M^2 PERIOD), {20 * np.log10(C2_AMPLITUDE):.0f} dBFS, {C2_WINDOWS} windows, "
          f"after {args.windows} windows of a sinusoid at {CHANGE_FREQ} fs")
    print(f"{'M':>3} {'PERIOD':>6} {'k':>2} {'u':>5} {'ofs LSB':>7} {'gain LSB':>8} {'skew err':>8} {'spur 1':>7} "
          f"{'spur 50':>7} {'held':>4} {'gear':>4}")
    for m in args.m:
        units = np.linspace(-2, 2, args.c2_units)
        for period, gear, spread, rows in c2_sweep(pool, m, args.seeds[0], args.windows, fields, units):
            print(f"M={m} PERIOD={period}: gear {gear}, converged skew spread {spread:.2e} Ts, "
                  f"{sum(c2_failed(row, spread) for row in rows)} of {len(rows)} tones marked *")
            for row in rows:
                print(f"{m:3d} {row['period']:6d} {row['k']:2d} {row['units']:5.2f} {row['offset_lsb']:7.2f} "
                      f"{row['gain_lsb']:8.2f} {row['skew_error']:8.1e} {row['spur_start_dbc']:7.1f} "
                      f"{row['spur_end_dbc']:7.1f} {row['held']:4d} {row['gear_min']:4d}"
                      f"{' *' if c2_failed(row, spread) else ''}")


def report_change(pool, args, fields):
    jobs = [(m, seed, log2_l, first, fields) for m in args.m for seed in args.seeds for log2_l in (10, 13)
            for first in ("tone", "noise")]
    print(f"Input class change after {CLASS_LEAD} windows, skew throw over the {CLASS_WINDOWS} windows after it")
    print(f"{'M':>3} {'seed':>4} {'L':>3} {'change':>14} {'gear':>4} {'spread':>8} {'throw':>8} {'gear end':>8} "
          f"{'rollback':>8}")
    for row in pool.map(class_change_run, jobs):
        change = f"{row['first']} to {'noise' if row['first'] == 'tone' else 'tone'}"
        print(f"{row['m']:3d} {row['seed']:4d} {row['log2_l']:3d} {change:>14} {row['gear']:4d} {row['spread']:8.1e} "
              f"{row['throw']:8.1e} {row['gear_after']:8d} {row['rollbacks']:8d}"
              f"{' *' if row['throw'] > max(2 * row['spread'], 1e-3) else ''}")


def report_starvation(pool, args, fields):
    jobs = [(m, seed, rate, args.windows, fields) for m in args.m for seed in args.seeds for rate in (0, 1)]
    print(f"A sinusoid from reset for {args.windows} windows with every window of one rate rejected")
    for row in pool.map(starvation_run, jobs):
        print(f"M={row['m']} seed {row['seed']} rate {row['rate']} starved: skew applied in {row['applied']} windows, "
              f"skew rms {row['skew_rms']:.1e} Ts, offset rms {row['offset_rms']:.3f} LSB, SNDR {row['sndr_db']:.2f} dB")


def report_growth(pool, args, fields):
    jobs = [(m, seed, factor, fields) for m in args.m for seed in args.seeds for factor in GROWTH_FACTORS]
    print(f"Input skews growing from {GROWTH_SIZE} Ts by a factor per window after {GROWTH_LEAD} windows")
    for row in pool.map(growth_run, jobs):
        print(f"M={row['m']} seed {row['seed']} growth {row['factor']}: rollbacks at {row['rollbacks']}, snapshots at "
              f"{row['snapshots']}, last snapshot {row['snapshot_error']:.1e} Ts from the skews before the growth, "
              f"gear {row['gear_end']} at the end")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Loop target runs of the floating-point model.")
    parser.add_argument("study", choices=("sine", "noise", "burst", "stationary", "c2", "change", "starvation",
                                          "growth"))
    parser.add_argument("--m", type=int, nargs="+", default=[8, 16])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--windows", type=int, default=100)
    parser.add_argument("--tones", type=int, default=9)
    parser.add_argument("--filters", choices=("ideal", "package"), default="ideal")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--c2-units", type=int, default=len(C2_UNITS), help="drift values of the C2 sweep")
    parser.add_argument("--previous", action="store_true",
                        help="no bounded agreement hold, an integer REF, no climb rule and no saturation run")
    parser.add_argument("--two-rates", action="store_true", help="the two-rate rule set of TWO_RATES")
    parser.add_argument("--baseline", action="store_true",
                        help="SKEW_SHIFT_MAX 9, GEAR_RUN 8, REF_SHIFT 3 and every rule switch off")
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE", help="LoopSettings fields")
    args = parser.parse_args()
    known = {field.name for field in dataclasses.fields(fm.LoopSettings)}
    chosen = [rules for rules, wanted in ((BASELINE, args.baseline), (PREVIOUS, args.previous),
                                          (TWO_RATES, args.two_rates)) if wanted]
    if len(chosen) > 1:
        parser.error("--baseline, --previous and --two-rates exclude one another")
    fields = dict(chosen[0]) if chosen else {}
    for item in args.set:
        name, value = item.split("=")
        if name not in known:
            parser.error(f"no LoopSettings field {name}")
        fields[name] = int(value)
    report = {"sine": report_sine, "noise": report_noise, "burst": report_burst, "stationary": report_stationary,
              "c2": report_c2, "change": report_change, "starvation": report_starvation,
              "growth": report_growth}[args.study]
    with Pool(args.jobs) as pool:
        report(pool, args, fields)
    return 0


if __name__ == "__main__":
    sys.exit(main())
