#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge coverage data, check lines, branches and points
# ============================================================================
import argparse
import collections
import json
import pathlib
import subprocess
import sys

TARGET_PERCENT = 90.0
HEADER = "# SystemC::Coverage-3"
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT_TYPES = {"user", "covergroup"}
DESIGN_PREFIX = "rtl/"


class CoverageError(Exception):
    pass


def read_data(path):
    """Points of one coverage data file as a dict of field tuples to counts."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: not a Verilator coverage data file")
    points = {}
    for number, line in enumerate(lines[1:], start=2):
        if not line.startswith("C '"):
            raise CoverageError(f"{path}:{number}: line not understood")
        key, separator, count = line[3:].rpartition("' ")
        if not separator or not count.isdigit():
            raise CoverageError(f"{path}:{number}: line not understood")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError(f"{path}:{number}: field not understood")
            fields[name] = value
        if "t" not in fields or "f" not in fields:
            raise CoverageError(f"{path}:{number}: point without type or file")
        points[tuple(sorted(fields.items()))] = int(count)
    return points


def line_set(text):
    numbers = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for number in numbers + [None]:
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(str(start) if start == previous else f"{start}-{previous}")
        start = previous = number
    return ",".join(parts)


# ============================================================================
# Merge
# ============================================================================

def merge(arguments):
    out = arguments.out
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    inputs = []
    for config in arguments.configs.split():
        for case in arguments.cases.split():
            path = arguments.build / f"top_{config}" / f"{case}.dat"
            if path.is_file():
                inputs.append(path)
            else:
                problems.append(f"no coverage data from top_{config}_{case}")
    for unit in arguments.units.split():
        path = arguments.build / f"unit_{unit}" / "coverage.dat"
        if path.is_file():
            inputs.append(path)
        else:
            problems.append(f"no coverage data from unit_{unit}")
    for path in inputs:
        try:
            read_data(path)
        except CoverageError as error:
            problems.append(str(error))

    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if inputs:
        run = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in inputs],
                             capture_output=True, text=True)
        if run.returncode != 0 or not merged.is_file():
            problems.append(f"verilator_coverage --write failed: {run.stderr.strip()[:300]}")
        else:
            subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                            str(merged)], capture_output=True, text=True)
    else:
        problems.append("no coverage data at all")

    (out / "merge.json").write_text(json.dumps({"inputs": len(inputs), "problems": problems}, indent=1) + "\n")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: merged {len(inputs)} data files into {merged}")
    return 1 if problems else 0


# ============================================================================
# Exclusions
# ============================================================================

def read_exclusions(path):
    """Entries of file | kind | source text | reason."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or not all(parts):
            raise CoverageError(f"{path}:{number}: expected file | kind | source text | reason")
        file_name, kind, text, reason = parts
        entries.append({"line": number, "file": file_name, "kind": kind, "text": text, "reason": reason})
    return entries


def function_span(lines, text):
    """Line numbers from a function header with the given text to its endfunction."""
    for start, line in enumerate(lines, start=1):
        if line.strip() == text and text.startswith("function"):
            for end in range(start, len(lines) + 1):
                if lines[end - 1].strip().startswith("endfunction"):
                    return range(start, end + 1)
    return range(0)


def excluded(point, entries, sources, spans, used):
    lines = sources.get(point["f"], [])
    number = int(point["l"])
    for entry in entries:
        if entry["file"] != point["f"]:
            continue
        if entry["kind"] == "function":
            if entry["line"] not in spans:
                spans[entry["line"]] = function_span(lines, entry["text"])
            hit = number in spans[entry["line"]]
        else:
            hit = (entry["kind"] in ("*", point["o"]) and 0 < number <= len(lines)
                   and lines[number - 1].strip() == entry["text"])
        if hit:
            used.add(entry["line"])
            return True
    return False


# ============================================================================
# Checks
# ============================================================================

def design_points(data, entries, root):
    """Design points merged over instances and configurations, with exclusions applied."""
    sources = {}
    merged = collections.defaultdict(int)
    info = {}
    used = set()
    for key, count in data.items():
        point = dict(key)
        if point["t"] not in ("line", "branch") or not point["f"].startswith(DESIGN_PREFIX):
            continue
        if point["f"] not in sources:
            path = root / point["f"]
            sources[point["f"]] = path.read_text().splitlines() if path.is_file() else []
        identity = (point["f"], int(point["l"]), int(point.get("n", 0)), point["t"], point["o"])
        merged[identity] += count
        info[identity] = point
    kept, dropped, spans = {}, {}, {}
    for identity, count in merged.items():
        target = dropped if excluded(info[identity], entries, sources, spans, used) else kept
        target[identity] = (count, info[identity])
    stale = [entry for entry in entries if entry["line"] not in used]
    return kept, dropped, stale


def tally(points):
    """Per-file line and branch-arm figures of a point set."""
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    for identity, (count, point) in points.items():
        file_name, number, column, point_type, kind = identity
        for line in line_set(point.get("S", "")):
            lines[file_name][line] = lines[file_name].get(line, True) and count > 0
        if point_type == "branch" or kind in ARM_KINDS:
            arms[file_name][(number, column, kind)] = count > 0
    return lines, arms


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def check(arguments):
    out = arguments.out
    status_file = out / "merge.json"
    if not status_file.is_file():
        print(f"FAIL coverage_{arguments.measure}: no merge result in {out}")
        return 1
    status = json.loads(status_file.read_text())
    if status["problems"]:
        print(f"FAIL coverage_{arguments.measure}: coverage data incomplete, {status['problems'][0]}")
        return 1
    try:
        data = read_data(out / "merged.dat")
        entries = read_exclusions(arguments.exclusions)
    except (CoverageError, OSError) as error:
        print(f"FAIL coverage_{arguments.measure}: {error}")
        return 1

    if arguments.measure == "points":
        return check_points(data)

    root = pathlib.Path(__file__).resolve().parents[1]
    kept, dropped, stale = design_points(data, entries, root)
    if not kept:
        print(f"FAIL coverage_{arguments.measure}: no design points in the data")
        return 1
    lines, arms = tally(kept)
    all_lines, all_arms = tally({**kept, **dropped})
    figures = lines if arguments.measure == "lines" else arms
    before = all_lines if arguments.measure == "lines" else all_arms
    noun = "lines" if arguments.measure == "lines" else "branch arms"

    hit = sum(sum(values.values()) for values in figures.values())
    total = sum(len(values) for values in figures.values())
    hit_before = sum(sum(values.values()) for values in before.values())
    total_before = sum(len(values) for values in before.values())
    share = percent(hit, total)
    verdict = "PASS" if share >= TARGET_PERCENT and not stale else "FAIL"
    stale_text = f", {len(stale)} exclusions match no point" if stale else ""
    print(f"{verdict} coverage_{arguments.measure} {share:.1f}% of {noun} after exclusions ({hit} of {total}), "
          f"target {TARGET_PERCENT:.0f}%{stale_text}, {percent(hit_before, total_before):.1f}% before exclusions "
          f"({hit_before} of {total_before})")
    for entry in stale:
        print(f"coverage: exclusion at line {entry['line']} matches no point: {entry['file']} | {entry['text']}")

    print(f"\n{'file':32s} {'hit':>6s} {'total':>6s} {'share':>7s}")
    for file_name in sorted(figures):
        values = figures[file_name]
        print(f"{file_name:32s} {sum(values.values()):6d} {len(values):6d} {percent(sum(values.values()), len(values)):6.1f}%")
    print(f"{'total':32s} {hit:6d} {total:6d} {share:6.1f}%")

    print(f"\n{noun} not hit")
    for file_name in sorted(figures):
        missed = [key for key, value in figures[file_name].items() if not value]
        if not missed:
            continue
        if arguments.measure == "lines":
            print(f"{file_name}: {ranges(missed)}")
        else:
            print(f"{file_name}: " + ", ".join(f"{number}:{kind}" for number, _, kind in sorted(missed)))
    return 0 if verdict == "PASS" else 1


def check_points(data):
    points = {}
    for key, count in data.items():
        point = dict(key)
        if point["t"] in POINT_TYPES:
            # a cover property is named by its label, a covergroup bin by its path
            name = point["h"] if point["t"] == "covergroup" else point.get("o", point.get("h", ""))
            points[name] = points.get(name, 0) + count
    if not points:
        print("FAIL coverage_points: no cover points in the data")
        return 1
    missed = sorted(name for name, count in points.items() if count == 0)
    verdict = "FAIL" if missed else "PASS"
    print(f"{verdict} coverage_points {len(points) - len(missed)} of {len(points)} cover points hit")
    for name in sorted(points):
        print(f"{name:48s} {points[name]:10d}")
    if missed:
        print("\ncover points not hit: " + ", ".join(missed))
    return 0 if verdict == "PASS" else 1


def main():
    parser = argparse.ArgumentParser(description="Merge and check the coverage of the top-level cases and unit tests.")
    commands = parser.add_subparsers(dest="command", required=True)
    merge_parser = commands.add_parser("merge")
    merge_parser.add_argument("--build", type=pathlib.Path, required=True)
    merge_parser.add_argument("--configs", required=True)
    merge_parser.add_argument("--cases", required=True)
    merge_parser.add_argument("--units", default="", help="unit test runs whose data is merged, as name_M_N")
    merge_parser.add_argument("--out", type=pathlib.Path, required=True)
    check_parser = commands.add_parser("check")
    check_parser.add_argument("measure", choices=("lines", "branches", "points"))
    check_parser.add_argument("--out", type=pathlib.Path, required=True)
    check_parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    arguments = parser.parse_args()
    return merge(arguments) if arguments.command == "merge" else check(arguments)


if __name__ == "__main__":
    sys.exit(main())
