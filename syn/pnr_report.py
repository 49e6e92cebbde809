#!/usr/bin/env python3
# Unit layout results summary

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIZES = {"": "64 sets", "sb32": "64 sets, 32 lines"}


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def metric(path, key):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


# Read slack, unrouted nets and port bits written by pnr_final.tcl
def summary(path):
    slacks = {}
    unrouted = None
    ports = {"input": [], "output": []}
    for number, line in enumerate(read_lines(path), 1):
        match = re.match(r"^slack (\S+) (setup|hold) (-?[\d.]+)$", line)
        if match:
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.match(r"^unrouted nets (\d+)$", line)
        if match:
            unrouted = int(match.group(1))
            continue
        match = re.match(r"^port (input|output|inout) (\S+)$", line)
        if match and match.group(1) in ports:
            ports[match.group(1)].append(match.group(2))
            continue
        raise ReportError(f"{path} line {number} can't be parsed: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted net count")
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{path} lists no ports")
    return slacks, unrouted, ports


# Read the port clock latencies set by pnr_cts.tcl
def port_latency(path):
    pattern = (r"^pnr: clk_in latency (-?[\d.]+) ps early, (-?[\d.]+) ps late, "
               r"clk_out latency (-?[\d.]+) ps")
    for line in read_lines(path):
        match = re.match(pattern, line)
        if match:
            return tuple(float(value) for value in match.groups())
    raise ReportError(f"{path} gives no port clock latency")


# Find port bits that lack a minimum or maximum port delay
def unconstrained_ports(path, ports):
    clocks = set()
    delays = set()
    for line in read_lines(path):
        match = re.match(r"^create_clock .*\[get_ports \{(.*)\}\]$", line)
        if match:
            clocks.update(match.group(1).split())
            continue
        match = re.match(r"^set_(input|output)_delay (.*)\[get_ports \{(.*)\}\]$", line)
        if match:
            flags = re.findall(r" -(min|max)\b", match.group(2)) or ["min", "max"]
            for port in match.group(3).split():
                for min_max in flags:
                    delays.add((match.group(1), min_max, port))
    missing = []
    for direction, names in ports.items():
        for name in names:
            if name in clocks:
                continue
            for min_max in ("min", "max"):
                if (direction, min_max, name) not in delays:
                    missing.append(f"{name} ({direction} {min_max})")
    return missing


# Read start, end and slack of each failing worst path
def failing_paths(path):
    paths = []
    start = end = corner = kind = None
    for line in read_lines(path):
        match = re.match(r"^(Startpoint|Endpoint|Corner|Path Type): (\S+)", line)
        if match:
            value = match.group(2)
            if match.group(1) == "Startpoint":
                start = value
            elif match.group(1) == "Endpoint":
                end = value
            elif match.group(1) == "Corner":
                corner = value
            else:
                kind = "setup" if value == "max" else "hold"
            continue
        match = re.match(r"^\s*(-?[\d.]+)\s+slack \((VIOLATED|MET)\)", line)
        if match and match.group(2) == "VIOLATED":
            paths.append(f"{corner} {kind} {start} -> {end} {float(match.group(1)):.1f} ps")
    return paths


def unit_result(work, spec):
    unit, _, size = spec.partition(":")
    if size not in SIZES:
        raise ReportError(f"{spec} has an unknown size")
    folder = work / spec.replace(":", "_")
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    result = {"unit": unit, "size": SIZES[size]}
    result["cells"] = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    result["area"] = metric(logs / "6_report.json", "finish__design__instance__area__stdcell")
    result["macros"] = metric(logs / "6_report.json", "finish__design__instance__count__macros")
    result["drc"] = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    result["latency"] = port_latency(logs / "4_1_cts.log")
    slacks, unrouted, ports = summary(reports / "6_plc_summary.rpt")
    result["slacks"] = slacks
    result["unrouted"] = unrouted
    result["missing"] = unconstrained_ports(reports / "6_plc_constraints.sdc", ports)
    result["paths"] = failing_paths(reports / "6_plc_paths.rpt")
    failures = []
    if result["drc"] != 0:
        failures.append(f"{result['drc']} DRC violations")
    if unrouted != 0:
        failures.append(f"{unrouted} unrouted nets")
    for (corner, check), slack in sorted(slacks.items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.1f} ps at {corner}")
    if result["missing"]:
        failures.append(f"{len(result['missing'])} port bits without a port delay")
    result["failures"] = failures
    return result


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py WORK_FOLDER UNIT[:sb32]...")
        return 1
    work = Path(sys.argv[1])
    columns = [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    print("pnr: unit, size, cells, macros, area (um2), worst slack (ps) "
          + ", ".join(columns) + ", DRC, unrouted, "
          "port clock latency (ps) clk_in early/late and clk_out")
    status = 0
    for spec in sys.argv[2:]:
        try:
            result = unit_result(work, spec)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"pnr: {spec}: FAIL, {error}")
            status = 1
            continue
        slacks = " ".join(f"{result['slacks'][(corner, check)]:.1f}"
                          for corner in CORNERS for check in CHECKS)
        latency = "{:.1f}/{:.1f} {:.1f}".format(*result["latency"])
        verdict = "PASS" if not result["failures"] else "FAIL, " + ", ".join(result["failures"])
        print(f"pnr: {result['unit']} ({result['size']}) {result['cells']} {result['macros']} "
              f"{result['area']:.1f} {slacks} {result['drc']} {result['unrouted']} "
              f"{latency}: {verdict}")
        for port in result["missing"][:10]:
            print(f"pnr:   no port delay on {port}")
        for path in result["paths"]:
            print(f"pnr:   failing path {path}")
        if result["failures"]:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
