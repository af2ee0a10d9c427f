#!/usr/bin/env python3
# ============================================================================
# summarize.py : collect result lines and apply the known-issues list
# ============================================================================
import fnmatch
import pathlib
import sys

results_dir = pathlib.Path(sys.argv[1])
known_file = pathlib.Path(sys.argv[2])

known = []
for line in known_file.read_text().splitlines():
    line = line.strip()
    if line and not line.startswith("#"):
        pattern, _, reason = line.partition(" ")
        known.append((pattern, reason.strip()))

passed, failed, expected = [], [], []
files = sorted(results_dir.glob("*.res"))
if not files:
    print("test: no results found")
    sys.exit(1)

for path in files:
    text = path.read_text().strip()
    if text.startswith("PASS"):
        passed.append(path.stem)
        continue
    match = [reason for pattern, reason in known if fnmatch.fnmatch(path.stem, pattern)]
    if text.startswith("FAIL") and match:
        expected.append((path.stem, match[0]))
    else:
        failed.append((path.stem, text or "no result line"))

for name, text in failed:
    print(f"FAILED   {name}: {text}")
for name, reason in expected:
    print(f"KNOWN    {name}: {reason}")
print(f"known issues: {len(expected)} tests fail as listed in {known_file}")
print(f"test: {len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)
