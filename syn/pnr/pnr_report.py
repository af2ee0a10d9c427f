#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routing, DRC and slack figures of a unit or the block
# ============================================================================
import json
import pathlib
import re
import sys

work = pathlib.Path(sys.argv[1])
block = sys.argv[2:] == ["--block"]
unit = work.name
checks = {("max", "WC", ""): "setup slow", ("min", "BC", ""): "hold fast",
          ("max", "BC", ""): "setup fast", ("min", "WC", ""): "hold slow",
          ("max", "WC", " registers"): "setup slow register to register",
          ("max", "WC", " async"): "recovery slow", ("min", "BC", " async"): "removal fast",
          ("max", "BC", " async"): "recovery fast", ("min", "WC", " async"): "removal slow"}
if block:
    checks.update({("max", "WC", " inner"): "setup slow between units", ("min", "BC", " inner"): "hold fast between units",
                   ("max", "BC", " inner"): "setup fast between units", ("min", "WC", " inner"): "hold slow between units"})

# Warnings the reports are known to hold. The FF and SS libraries of ASAP7
# differ in a few timing arcs, and a unit's port clock is virtual.
known_warnings = [r"(\[WARNING STA-1111\]|Warning 1111:) cell \S+ \S+ -> \S+ timing group combinational not found in "
                  r"cell \S+\.",
                  *([] if block else [r"\[WARNING STA-0450\] virtual clock clk_port can not be propagated\."])]

# Lines of a report_checks path, and of a unit's unconstrained section
# (empty), or the block's, where rst_ni alone has no input delay because the
# block constraints set a false path from it.
number = r"-?\d+\.\d+"
path_lines = [r"", r"-+", r"No paths found\.", r"(Startpoint|Endpoint): \S+( \([^()]*\))?", r"\s+\([^()]*\)",
              r"Path Group: \S+", r"Path Type: (max|min)", r"Corner: (WC|BC)", r" Delay   Time   Description",
              rf"\s*{number}\s+{number} [v^] \S+ \(\w+\)", rf"\s+{number} [v^] \S+ \(\w+\)",
              rf"\s*{number}\s+{number}\s+([v^] )?(input|output) external delay",
              rf"\s*{number}\s+{number}\s+(clock \S+ \((rise|fall) edge\)|clock network delay \((ideal|propagated)\)|"
              r"clock reconvergence pessimism|library (setup|hold|recovery|removal) time)",
              rf"\s+{number}\s+data (arrival|required) time", rf"\s+{number}\s+slack \((MET|VIOLATED)\)"]
unconstrained_lines = ["Warning: There is 1 input port missing set_input_delay.", "  rst_ni"] if block else []

# section headers, each allowed once, and the lines their sections may hold
headers = [(r"pnr cells \d+", None), (r"pnr nets \d+ unrouted \d+ routed_check \d", None),
           (r"pnr clock latency (WC|BC)", "latency"),
           (r"pnr path (max|min) (WC|BC)( registers| async| inner)?", "path"),
           (r"pnr async pins \d+ tied \d+( synchronizer \d+)?", None),
           (r"pnr async (max|min) (WC|BC) checked \d+ untimed \d+", "pins"),
           (r"pnr unconstrained", "unconstrained"), (r"pnr end", "end"),
           (r"pnr unit \S+ \S+", None), (r"pnr inner pins \d+", None),
           (rf"pnr inner bus \S+ \d+( ({number}|none)){{4}}", None)]


def read(path):
    return path.read_text(errors="replace") if path.is_file() else ""


def flow_failures():
    status = read(work / "flow.status").strip()
    if status == "0":
        return []
    logs = sorted(work.glob("logs/*/*/*/[0-9]_*.log"))
    stage = logs[-1].stem if logs else "none"
    errors = re.findall(r"^\[ERROR .*$", read(logs[-1]) if logs else "", re.MULTILINE)
    return [f"flow stopped in stage {stage} (exit {status or 'missing'})", *errors[:3],
            "routing, DRC and timing checks not reached"]


def split(report, failures):
    """Sections of the report by header, each checked line by line."""
    sections = {}
    kind = None
    for line in report.splitlines():
        if line.startswith("pnr "):
            kind = next((kind for pattern, kind in headers if re.fullmatch(pattern, line)), "unknown")
            key = re.sub(rf"{number}|\d+|none", "#", line)
            if kind == "unknown":
                failures.append(f"section not understood: {line}")
            elif key in sections:
                failures.append(f"section repeated: {line}")
            body = []
            sections[key] = (line, kind, body)
        elif kind not in (None, "end"):
            body.append(line)

        # the unconstrained section is judged whole below
        if kind != "unconstrained" and re.match(r"\[?(WARNING|ERROR|Warning|Error)\b", line):
            if not any(re.fullmatch(pattern, line) for pattern in known_warnings):
                failures.append(f"message not understood: {line}")

    for header, kind, body in sections.values():
        if kind == "path":
            extra = [line for line in body if not any(re.fullmatch(pattern, line) for pattern in path_lines)]
        elif kind == "pins":
            extra = [line for line in body if not re.fullmatch(r"  \S+", line)]
        elif kind == "unconstrained":
            listed = [line.strip() for line in body if line.strip()] if body != unconstrained_lines else []
            if listed:
                failures.append("ports or endpoints without timing: " + " ".join(listed[:6]))
            extra = []
        elif kind in ("latency", "end"):
            extra = []
        else:
            extra = [line for line in body if line.strip()]
        for line in extra[:3]:
            failures.append(f"line not understood in section '{header}': {line}")
    return {header: body for header, _, body in sections.values()}


def route_figures(figures, failures):
    drc = None
    for path in work.glob("logs/*/*/*/5_2_route.json"):
        drc = json.loads(path.read_text()).get("detailedroute__route__drc_errors")
    figures["router DRC"] = drc
    if drc != 0:
        failures.append("router DRC count missing" if drc is None else f"{drc} router DRC violations")

    report = read(work / "report.log")
    cells = re.search(r"^pnr cells (\d+)$", report, re.MULTILINE)
    nets = re.search(r"^pnr nets (\d+) unrouted (\d+) routed_check (\d)$", report, re.MULTILINE)
    if not (cells and nets and "\npnr end" in report):
        failures.append("routed design report missing or incomplete")
        return report
    figures["cells"] = int(cells.group(1))
    figures["unrouted nets"] = int(nets.group(2))
    if nets.group(2) != "0" or nets.group(3) != "1":
        failures.append(f"{nets.group(2)} of {nets.group(1)} nets unrouted")
    return report


def unit_figures(figures, failures):
    """The block passes only with every unit it is built from passing."""
    report = read(work / "report.log")
    cells = re.search(r"^pnr cells (\d+)$", report, re.MULTILINE)
    units = re.findall(r"^pnr unit (\S+) \S+$", report, re.MULTILINE)
    if not (cells and units and "\npnr end" in report):
        failures.append("block timing report missing or incomplete")
        return report
    figures["cells"] = int(cells.group(1))
    for name in units:
        if name != "skw_reset_sync" and not read(work.parent / name / "result.txt").startswith(f"pnr {name}: PASS"):
            failures.append(f"unit {name} has not passed")
    return report


def timing_figures(report, figures, failures):
    sections = split(report, failures)
    for (delay, scene, scope), name in checks.items():
        section = sections.get(f"pnr path {delay} {scene}{scope}")
        if section is None:
            figures[name] = None
            failures.append(f"{name} section missing")
            continue
        paths = re.split(r"^Startpoint: ", "\n".join(section), flags=re.MULTILINE)[1:]
        slacks = []
        for path in paths:
            slack = re.search(r"(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", path)
            if not slack:
                failures.append(f"{name} path from {path.split()[0]} without a slack")
                continue
            slacks.append((float(slack.group(1)), path))

        # a unit may have no register-to-register path, but never no path at all
        if not slacks:
            figures[name] = None
            if scope != " registers":
                failures.append(f"{name} slack missing")
            continue
        slack, path = min(slacks)
        figures[name] = slack
        kind = {"max": "recovery", "min": "removal"}[delay] if scope == " async" else None
        if kind and f"({kind} check against" not in path:
            failures.append(f"{name} path is not a {kind} check")
        if slack < 0:
            start = path.split()[0]
            end = re.search(r"^Endpoint: (\S+)", path, re.MULTILINE).group(1)
            arrival = path.split("data arrival time")[0]
            logic = [cell.removesuffix("_ASAP7_75t_R")
                     for cell in re.findall(r"\s\S+/\S+ \((\w+)\)$", arrival, re.MULTILINE)]
            failures.append(f"{name} slack {slack} ps from {start} to {end} through {' '.join(logic)}")

    # every asynchronous pin that is not tied off has both checks at both corners
    synchronizer = r" synchronizer \d+" if block else ""
    pins = re.search(rf"^pnr async pins (\d+) tied (\d+){synchronizer}$", report, re.MULTILINE)
    figures["reset pins"] = int(pins.group(1)) if pins else None
    if not pins:
        failures.append("asynchronous pin count missing")
    elif pins.group(1) == "0":
        failures.append("no asynchronous reset pin found")
    for (delay, scene, scope), name in checks.items():
        if scope != " async":
            continue
        count = re.search(rf"^pnr async {delay} {scene} checked (\d+) untimed (\d+)\n((?:  \S+\n)*)", report,
                          re.MULTILINE)
        if not count:
            failures.append(f"{name} endpoint count missing")
        elif count.group(2) != "0":
            failures.append(f"{name}: {count.group(2)} reset pins without a check: {' '.join(count.group(3).split())}")

    insertion_figures(sections, figures, failures)
    if block:
        bus_figures(report, figures, failures)
    if "pnr unconstrained" not in sections:
        failures.append("unconstrained section missing")


def port_envelope(failures):
    """Early and late source latency of the port clock, as the final SDC applies them."""
    sdcs = list(work.glob("results/*/*/*/6_final.sdc"))
    lines = re.findall(r"^set_clock_latency .*clk_port.*$", read(sdcs[0]) if len(sdcs) == 1 else "", re.MULTILINE)
    envelope = {}
    for line in lines:
        value = re.fullmatch(r"set_clock_latency -source -(early|late) (\d+(?:\.\d+)?) \[get_clocks \{clk_port\}\]",
                             line.strip())
        if not value or value.group(1) in envelope:
            failures.append(f"port clock latency not understood: {line.strip()}")
            return None
        envelope[value.group(1)] = float(value.group(2))
    if set(envelope) != {"early", "late"}:
        failures.append("early and late port clock latency missing from the final SDC")
        return None
    return envelope["early"], envelope["late"]


def insertion_figures(sections, figures, failures):
    """Routed insertion delay of clk per corner, checked against the port clock envelope of a unit."""
    envelope = None if block else port_envelope(failures)
    if envelope:
        figures["port latency"] = f"{envelope[0]:g}-{envelope[1]:g}"
    for scene, name in (("WC", "insertion slow"), ("BC", "insertion fast")):
        lines = [line.strip() for line in sections.get(f"pnr clock latency {scene}", []) if line.strip()]
        latencies = []
        understood = lines[:1] == ["Clock clk"]
        for line in lines[1:]:
            latency = re.fullmatch(r"(-?\d+\.\d+)\s+(-?\d+\.\d+) latency", line)
            if latency:
                latencies.append((float(latency.group(1)), float(latency.group(2))))
            elif not re.fullmatch(r"(rise|fall) -> (rise|fall)|min\s+max|-+|-?\d+\.\d+\s+-?\d+\.\d+ source latency|"
                                  r"(-?\d+\.\d+\s+)?-?\d+\.\d+\s+network latency \S+|-?\d+\.\d+ skew", line):
                understood = False
        if not (understood and latencies):
            figures[name] = None
            failures.append(f"{name} section missing or not understood")
            continue
        low = min(latency[0] for latency in latencies)
        high = max(latency[1] for latency in latencies)
        figures[name] = f"{low:g}-{high:g}"
        if envelope and (low < envelope[0] or high > envelope[1]):
            failures.append(f"{name} {low:g} to {high:g} ps outside the port clock latency "
                            f"{envelope[0]:g} to {envelope[1]:g} ps")


def bus_figures(report, figures, failures):
    """Worst setup and hold slack into each bus of a unit from another unit."""
    buses = re.findall(rf"^pnr inner bus (\S+) (\d+) (\S+) (\S+) (\S+) (\S+)$", report, re.MULTILINE)
    pins = re.search(r"^pnr inner pins (\d+)$", report, re.MULTILINE)
    if not (pins and buses and sum(int(bus[1]) for bus in buses) == int(pins.group(1))):
        failures.append("bus slacks missing or incomplete")
    timed = [bus for bus in buses if "none" not in bus[2:]]
    untimed = [bus[0] for bus in buses if bus not in timed]
    figures["buses timed"] = f"{len(timed)} of {len(buses)}"
    for bus in timed:
        if min(float(slack) for slack in bus[2:]) < 0:
            failures.append(f"bus {bus[0]} slack {min(float(slack) for slack in bus[2:])} ps")
    if untimed:
        figures["buses without a path"] = " ".join(untimed)


figures = {}
if block:
    failures = []
    report = unit_figures(figures, failures)
else:
    failures = flow_failures()
    report = route_figures(figures, failures) if not failures else ""
if "\npnr end" in report:
    timing_figures(report, figures, failures)

names = ["cells", "reset pins", "unrouted nets", "router DRC", *checks.values(), "port latency", "insertion slow",
         "insertion fast"]
if block:
    names = ["cells", "reset pins", *checks.values(), "insertion slow", "insertion fast", "buses timed",
             "buses without a path"]
values = ", ".join(f"{name} {'n/a' if figures.get(name) is None else figures[name]}" for name in names)
print(f"pnr {unit}: {'FAIL' if failures else 'PASS'} {values} (slacks and latencies in ps)")
for reason in failures:
    print(f"pnr {unit}:   {reason}")
sys.exit(1 if failures else 0)
