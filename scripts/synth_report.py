#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cell count and slack of a flow run
# ============================================================================
import json
import pathlib
import sys

work = pathlib.Path(sys.argv[1])
metrics = sorted(work.glob("logs/**/2_1_floorplan.json")) + sorted(work.glob("logs/**/1_2_yosys.json"))
stat = sorted(work.glob("reports/**/synth_stat.txt"))
if not stat:
    print(f"synth: no synthesis report under {work}")
    sys.exit(1)

cells = None
for line in stat[0].read_text().splitlines():
    words = line.split()
    if len(words) >= 2 and words[-1] == "cells" and words[0].isdigit():
        cells = int(words[0])
    elif "Number of cells" in line:
        cells = int(words[-1])
print(f"synth: {stat[0].parent.name} cells {cells}")

found = False
for path in metrics:
    data = json.loads(path.read_text())
    for key, value in sorted(data.items()):
        if "ws" in key or "slack" in key:
            print(f"synth: {path.name} {key} = {value}")
            found = True
if not found:
    print("synth: no slack figure found in the flow metrics")
    sys.exit(1)
