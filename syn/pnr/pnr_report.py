#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routing, DRC and slack figures of one unit
# ============================================================================
import json
import pathlib
import re
import sys

work = pathlib.Path(sys.argv[1])
unit = work.name
checks = {("max", "WC", ""): "setup slow", ("min", "BC", ""): "hold fast",
          ("max", "BC", ""): "setup fast", ("min", "WC", ""): "hold slow",
          ("max", "WC", " registers"): "setup slow register to register",
          ("max", "WC", " async"): "recovery slow", ("min", "BC", " async"): "removal fast",
          ("max", "BC", " async"): "recovery fast", ("min", "WC", " async"): "removal slow"}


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


def timing_figures(report, figures, failures):
    for (delay, scene, scope), name in checks.items():
        section = re.search(rf"^pnr path {delay} {scene}{scope}\n(.*?)(?=^pnr )", report,
                            re.MULTILINE | re.DOTALL)
        if not section:
            figures[name] = None
            failures.append(f"{name} section missing")
            continue
        paths = re.split(r"^Startpoint: ", section.group(1), flags=re.MULTILINE)[1:]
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
    pins = re.search(r"^pnr async pins (\d+) tied (\d+)$", report, re.MULTILINE)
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

    insertion_figures(report, figures, failures)

    section = re.search(r"^pnr unconstrained\n(.*?)^pnr end", report, re.MULTILINE | re.DOTALL)
    listed = re.findall(r"^  (\S+)$", section.group(1), re.MULTILINE)
    if listed:
        failures.append("ports or endpoints without timing: " + " ".join(listed[:6]))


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


def insertion_figures(report, figures, failures):
    """Routed insertion delay of clk per corner, checked against the port clock envelope."""
    envelope = port_envelope(failures)
    if envelope:
        figures["port latency"] = f"{envelope[0]:g}-{envelope[1]:g}"
    for scene, name in (("WC", "insertion slow"), ("BC", "insertion fast")):
        section = re.search(rf"^pnr clock latency {scene}\n(.*?)(?=^pnr )", report, re.MULTILINE | re.DOTALL)
        lines = [line.strip() for line in section.group(1).splitlines() if line.strip()] if section else []
        latencies = []
        understood = lines[:1] == ["Clock clk"]
        for line in lines[1:]:
            latency = re.fullmatch(r"(-?\d+\.\d+)\s+(-?\d+\.\d+) latency", line)
            if latency:
                latencies.append((float(latency.group(1)), float(latency.group(2))))
            elif not re.fullmatch(r"(rise|fall) -> (rise|fall)|min\s+max|-+|-?\d+\.\d+\s+-?\d+\.\d+ source latency|"
                                  r"-?\d+\.\d+\s+network latency \S+|-?\d+\.\d+ skew", line):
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


figures = {}
failures = flow_failures()
if not failures:
    report = route_figures(figures, failures)
    if "\npnr end" in report:
        timing_figures(report, figures, failures)

names = ["cells", "reset pins", "unrouted nets", "router DRC", *checks.values(), "port latency", "insertion slow",
         "insertion fast"]
values = ", ".join(f"{name} {'n/a' if figures.get(name) is None else figures[name]}" for name in names)
print(f"pnr {unit}: {'FAIL' if failures else 'PASS'} {values} (slacks and latencies in ps)")
for reason in failures:
    print(f"pnr {unit}:   {reason}")
sys.exit(1 if failures else 0)
