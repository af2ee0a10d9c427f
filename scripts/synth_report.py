#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cell count and clock-group slack of a flow run
# ============================================================================
import os
import pathlib
import re
import subprocess
import sys

work = pathlib.Path(sys.argv[1])
script = pathlib.Path(__file__).resolve().parents[1] / "syn" / "report_timing.tcl"

stat = sorted(work.glob("reports/**/synth_stat.txt"))
odb = sorted(work.glob("results/**/2_floorplan.odb"))
sdc = sorted(work.glob("results/**/2_floorplan.sdc"))
if not (stat and odb and sdc):
    print(f"synth: flow results missing under {work}")
    sys.exit(1)

cells = None
for line in stat[0].read_text().splitlines():
    match = re.match(r"\s*(\d+)\s+\S+\s+cells\s*$", line)
    if match:
        cells = int(match.group(1))
if cells is None:
    print(f"synth: no cell count in {stat[0]}")
    sys.exit(1)

environment = dict(os.environ, SKW_ODB=str(odb[0]), SKW_SDC=str(sdc[0]))
run = subprocess.run(["openroad", "-no_init", "-exit", str(script)], env=environment,
                     capture_output=True, text=True, timeout=1800)
slacks = re.findall(r"^\S+.*\s(-?\d+\.\d+) \((?:MET|VIOLATED)\)\s*$", run.stdout, re.MULTILINE)
if run.returncode != 0 or len(slacks) != 3:
    print(f"synth: timing report could not be read (exit {run.returncode})")
    print(run.stdout[-2000:], run.stderr[-2000:])
    sys.exit(1)

print(f"synth: {odb[0].parent.parent.name} cells {cells}")
print(f"synth: worst setup slack {slacks[0]} ps, register to register {slacks[1]} ps (slow corner), "
      f"worst hold slack {slacks[2]} ps (fast corner), before placement with ideal clocks")
