#!/usr/bin/env python3
# ============================================================================
# gen.py : writes the scenario and meta files of a top-level case
# ============================================================================

import argparse
import json
import sys
import time
from pathlib import Path


sys.path.insert(0, str(Path(__file__).resolve().parent))

import float_model
from stimulus import CASES, check_scenario, json_default, load_case
from float_model import store_coefficients


def case_names():
    return sorted(path.stem for path in CASES.glob("*.py") if not path.stem.startswith("_"))


# ============================================================================
# Yardstick figures of the measured frame ranges
# ============================================================================

def yardstick(scenario, meta):
    """Float-model SNDR of each measured range, from the capture values the block receives."""
    try:
        filters = float_model.filters_for(scenario.m, scenario.n, "package")
    except (OSError, ValueError, KeyError):
        filters = float_model.filters_for(scenario.m, scenario.n, "ideal")
    loads = [load for load in meta["host_loads"] if load.get("taken") and load.get("accepted")]
    pad = 8
    for record in meta["measures"]:
        x, tags = scenario.capture(record["epoch"], record["first_frame"] - pad, record["frames"] + 2 * pad)
        x, tags = x.ravel().astype(float), tags.ravel()
        if record["coefficients"] == "host_load":
            load = loads[0]
            skew, offset, gain = store_coefficients(load["projected_skew"], load["offset"], load["gain"])
            output, _ = float_model.correct(x, tags, skew, offset, gain, filters)
            output = float_model.output_round(output, scenario.n)
        else:
            output = x
        output = output[pad * scenario.m:(pad + record["frames"]) * scenario.m]
        figures = float_model.spectrum_metrics(output, scenario.m, record.get("signal_bin"),
                                               full_scale=2.0 ** (scenario.n - 1))
        record["yardstick"] = {"filters": filters["name"], **{key: figures[key] for key in (
            "sndr_db", "sfdr_db", "signal_dbfs", "worst_skew_spur_dbc", "window")}}


def main():
    parser = argparse.ArgumentParser(description="Write the scenario and meta files of a top-level case.")
    parser.add_argument("--case")
    parser.add_argument("--m", type=int, default=16)
    parser.add_argument("--n", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--list", action="store_true", help="print the case names")
    arguments = parser.parse_args()

    if arguments.list:
        print("\n".join(case_names()))
        return 0
    if not arguments.case:
        parser.error("--case or --list is required")

    start = time.time()
    scenario = load_case(arguments.case).build(arguments.m, arguments.n, arguments.seed)
    # a case below a folder, such as targets/sine, writes below the same folder
    (arguments.out / arguments.case).parent.mkdir(parents=True, exist_ok=True)
    meta = scenario.write_files(arguments.out, arguments.case)
    yardstick(scenario, meta)
    problems, derived = check_scenario(scenario, arguments.out / f"{arguments.case}.scn")
    meta["stimulus_check"] = {"problems": problems, "epochs": derived}
    (arguments.out / f"{arguments.case}.json").write_text(json.dumps(meta, indent=1, default=json_default) + "\n")

    for problem in problems:
        print(f"gen: {arguments.case}: {problem}", file=sys.stderr)
    print(f"gen: {arguments.case} M={arguments.m} N={arguments.n} {scenario.clocks} clocks "
          f"{time.time() - start:.2f} s {'FAILED' if problems else 'ok'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
