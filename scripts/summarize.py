#!/usr/bin/env python3
# ============================================================================
# summarize.py : collect result lines and apply the known-issues list
# ============================================================================
import argparse
import fnmatch
import pathlib
import re
import sys

# A failure counts as known only through the checker's own summary line, "FAIL name failures: cat n, cat n (...)",
# which result.sh places after its own "FAIL name". Any other failure line carries no categories and fails.
CATEGORY = r"[A-Za-z0-9_]+"
SUMMARY = re.compile(rf"^FAIL (?P<name>\S+) (?:FAIL (?P<inner>\S+) )?failures: "
                     rf"(?P<categories>{CATEGORY} \d+(?:, {CATEGORY} \d+)*) \(")


def read_known(path):
    known = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(maxsplit=2)
        if len(fields) < 3 or not all(re.fullmatch(CATEGORY, item) for item in fields[1].split(",")):
            raise ValueError(f"{path}:{number}: not a line of glob, categories and reason")
        known.append((fields[0], set(fields[1].split(",")), fields[2]))
    return known


def categories_of(name, text):
    """Failure categories and counts of a result line, or None where the line is not a checker summary."""
    match = SUMMARY.match(text)
    if not match or match["name"] != name or match["inner"] not in (None, name):
        return None
    counts = {}
    for item in match["categories"].split(", "):
        category, count = item.split()
        counts[category] = counts.get(category, 0) + int(count)
    return counts


def main():
    parser = argparse.ArgumentParser(description="Collect result lines and apply the known-issues list.")
    parser.add_argument("results", type=pathlib.Path)
    parser.add_argument("known", type=pathlib.Path)
    parser.add_argument("--expect", nargs="*", default=[], help="result names that must be present")
    arguments = parser.parse_args()

    try:
        known = read_known(arguments.known)
    except (OSError, ValueError) as error:
        print(f"FAIL known-issues list: {error}")
        return 1

    passed, failed, expected = [], [], []
    files = sorted(arguments.results.glob("*.res"))
    if not files:
        print("test: no results found")
        return 1
    present = {path.stem for path in files}
    for name in sorted(set(arguments.expect) - present):
        failed.append((name, "no result file"))

    for path in files:
        name = path.stem
        lines = path.read_text().splitlines()
        if len(lines) > 1:
            failed.append((name, f"{len(lines)} lines where one result line is written: {lines[0]}"))
            continue
        text = lines[0].strip() if lines else ""
        if text.split()[:2] == ["PASS", name]:
            passed.append(name)
            continue
        entries = [(categories, reason) for pattern, categories, reason in known if fnmatch.fnmatch(name, pattern)]
        if not entries:
            failed.append((name, text or "no result line"))
            continue
        counts = categories_of(name, text)
        if counts is None:
            failed.append((name, f"listed, but the line names no failure categories: {text or 'no result line'}"))
            continue
        seen = ", ".join(f"{category} {count}" for category, count in counts.items())
        covering = [reason for categories, reason in entries if set(counts) <= categories]
        if covering:
            expected.append((name, seen, covering[0]))
        else:
            listed = " or ".join(",".join(sorted(categories)) for categories, _ in entries)
            failed.append((name, f"listed for {listed}, but fails in {seen}: {text}"))

    for name, text in failed:
        print(f"FAILED   {name}: {text}")
    for name, seen, reason in expected:
        print(f"KNOWN    {name} ({seen}): {reason}")
    print(f"known issues: {len(expected)} tests fail as listed in {arguments.known}")
    print(f"test: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
