#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cells per unit and slack by path class
# ============================================================================
import os
import pathlib
import re
import subprocess
import sys

ENDPOINTS = 10

work = pathlib.Path(sys.argv[1])
script = pathlib.Path(__file__).resolve().parents[1] / "syn" / "report_timing.tcl"


def fail(message, detail=""):
    print(f"synth: {message}")
    if detail:
        print(detail)
    sys.exit(1)


stat = sorted(work.glob("reports/**/synth_stat.txt"))
odb = sorted(work.glob("results/**/2_floorplan.odb"))
sdc = sorted(work.glob("results/**/2_floorplan.sdc"))
if not (stat and odb and sdc):
    fail(f"flow results missing under {work}")

# The hierarchy block of the statistic lists the top with everything below it,
# then each unit, as count, area and module name.
parts = stat[0].read_text().partition("=== design hierarchy ===")[2].split("Count including submodules")
rows = re.findall(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", parts[1], re.MULTILINE) if len(parts) > 2 else []
if len(rows) < 2:
    fail(f"no cell count per unit in {stat[0]}")
total = int(rows[0][0])
units = [(name.split(".")[-1], name.split("$")[0], int(count)) for count, name in rows[1:]]
top_cells = total - sum(count for _, _, count in units)
if top_cells < 0:
    fail("unit cell counts exceed the total")

environment = dict(os.environ, SKW_ODB=str(odb[0]), SKW_SDC=str(sdc[0]), SKW_ENDPOINTS=str(ENDPOINTS))
run = subprocess.run(["openroad", "-no_init", "-exit", str(script)], env=environment,
                     capture_output=True, text=True, timeout=3600)
sections = dict(re.findall(r"^section (\w+)\n(.*?)(?=^section )", run.stdout, re.MULTILINE | re.DOTALL))
slacks = {name: re.findall(r"^(\S+) .*\s(-?\d+\.\d+) \((?:MET|VIOLATED)\)\s*$", body, re.MULTILINE)
          for name, body in sections.items()}
# a design may have no path from an input straight to an output
expected = ["setup", "register_to_register", "input_to_register", "register_to_output", "hold"]
if run.returncode != 0 or "section end" not in run.stdout or any(not slacks.get(name) for name in expected):
    fail(f"timing report could not be read (exit {run.returncode})", run.stdout[-2000:] + run.stderr[-2000:])


def worst(name):
    found = slacks.get(name)
    return f"{found[0][1]} ps" if found else "no path"


print(f"synth: {odb[0].parent.parent.name} cells {total}")
for instance, module, count in sorted(units, key=lambda unit: -unit[2]):
    print(f"synth:   {instance:<16} {module:<18} {count:>8}  {100 * count / total:5.1f} %")
print(f"synth:   {'top level':<35} {top_cells:>8}  {100 * top_cells / total:5.1f} %")
print(f"synth: worst setup slack {worst('setup')} (slow corner), register to register "
      f"{worst('register_to_register')}, input to register {worst('input_to_register')}, "
      f"register to output {worst('register_to_output')}, input to output {worst('input_to_output')}")
print(f"synth: worst hold slack {worst('hold')} (fast corner), before placement with ideal clocks")
print(f"synth: {ENDPOINTS} worst setup end points")
for endpoint, slack in slacks["setup"][:ENDPOINTS]:
    print(f"synth:   {slack:>9} ps  {endpoint}")
