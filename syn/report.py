#!/usr/bin/env python3
# Synthesis results summary

import re
import sys
from pathlib import Path

MACRO = re.compile(r"fake(ram|regfile)")
PIN = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+ [v^] (\S+)/\S+ \((\S+)\)$")


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


def read(folder, name):
    path = folder / name
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


# Read the whole-design table, which follows the design hierarchy when modules are kept
def cell_counts(lines):
    modules = [number for number, line in enumerate(lines) if re.match(r"^=== .* ===$", line)]
    hierarchy = [number for number in modules if lines[number] == "=== design hierarchy ==="]
    if hierarchy:
        first = hierarchy[0]
    elif len(modules) == 1:
        first = modules[0]
    else:
        fail("synth_stat.txt has several modules and no design hierarchy")
    total = None
    types = {}
    for number, line in enumerate(lines[first:], first + 1):
        if total is None:
            match = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
            if match:
                total = int(match.group(1))
            continue
        if not line.strip() or re.match(r"^\s*\d+\s+\S+\s+submodules$", line):
            break
        match = re.match(r"^\s*(\d+)\s+[\d.E+-]+\s+(\S+)$", line)
        if not match:
            fail(f"synth_stat.txt line {number} can't be parsed: {line.strip()}")
        types[match.group(2)] = int(match.group(1))
    if total is None or not types:
        fail("synth_stat.txt has no cell table")
    if sum(types.values()) != total:
        fail(f"synth_stat.txt cell types add up to {sum(types.values())}, not {total}")
    return total, types


def worst_slack(lines):
    for line in lines:
        match = re.match(r"^worst slack max (-?\d+(?:\.\d+)?)$", line)
        if match:
            return float(match.group(1))
        if line.startswith("worst slack max"):
            fail(f"sta_summary.txt worst setup slack can't be parsed: {line.strip()}")
    fail("sta_summary.txt has no worst setup slack")


RESET_CHECK = re.compile(r"^(recovery|removal) (\S+) (-?\d+(?:\.\d+)?) (\S+) (\S+)$")


# Read the reset tree budget and its recovery and removal slack per corner
def reset_checks(lines):
    if lines == ["reset none"]:
        return None
    reset = {"checks": {}}
    for number, line in enumerate(lines, 1):
        match = RESET_CHECK.match(line)
        if match:
            check, corner, slack, start, end = match.groups()
            reset["checks"][(check, corner)] = (float(slack), start, end)
            continue
        match = re.match(r"^(recovery|removal) (\S+) none$", line)
        if match:
            fail(f"sta_reset.txt has no {match.group(1)} path at {match.group(2)}")
        match = re.match(r"^reset source (.+)$", line)
        if match:
            reset["source"] = match.group(1)
            continue
        match = re.match(r"^reset tree (\d+) sinks (\d+)$", line)
        if match:
            reset["tree"], reset["sinks"] = int(match.group(1)), int(match.group(2))
            continue
        match = re.match(r"^reset budget (-?[\d.]+) (-?[\d.]+) slew (-?[\d.]+)$", line)
        if match:
            reset["budget"] = tuple(float(value) for value in match.groups())
            continue
        match = re.match(r"^reset pins checked (\d+)$", line)
        if match:
            reset["pins"] = int(match.group(1))
            continue
        fail(f"sta_reset.txt line {number} can't be parsed: {line.strip()}")
    for key in ("source", "tree", "budget", "pins"):
        if key not in reset:
            fail(f"sta_reset.txt has no reset {key}")
    if reset["pins"] == 0:
        fail("sta_reset.txt lists no reset pin with a recovery or removal check")
    corners = sorted({corner for _, corner in reset["checks"]})
    for corner in corners:
        for check in ("recovery", "removal"):
            if (check, corner) not in reset["checks"]:
                fail(f"sta_reset.txt has no {check} slack at {corner}")
    if not corners:
        fail("sta_reset.txt has no recovery or removal slack")
    return reset


UNIT = re.compile(r"^(\S+) cells (\d+) flops (\d+) macros (\d+) slack (-?[\d.]+|none)$")


# Read the unit table, which must have a row for the top and for every kept instance
def unit_table(lines, hierarchy):
    units = {}
    for number, line in enumerate(lines, 1):
        match = UNIT.match(line)
        if not match:
            fail(f"sta_units.txt line {number} can't be parsed: {line.strip()}")
        name, cells, flops, macros, slack = match.groups()
        units[name] = {
            "cells": int(cells),
            "flops": int(flops),
            "macros": int(macros),
            "slack": None if slack == "none" else float(slack),
        }
    # A kept instance inside a unit (u_victim_sel.u_bm) counts towards its unit
    kept = [re.split(r"[/.]", line.strip())[0] for line in hierarchy if line.strip()]
    expected = ["top"] + sorted(set(kept))
    missing = [name for name in expected if name not in units]
    if missing:
        fail(f"sta_units.txt has no row for {', '.join(missing)}")
    for name, row in units.items():
        if row["slack"] is None and row["flops"] + row["macros"] > 0:
            fail(f"sta_units.txt gives {name} registers but no timed endpoint")
    return units


# Drop bit indices and the flop suffix so a bus reads as one register
def register(name):
    name = name.split("$")[0]
    return re.sub(r"\[\d+\]", "", name)


# Name the unit of a pin or instance, and count the rest as top level
def unit(name, units):
    first = re.split(r"[/.]", name)[0]
    return first if first in units and first != name else "top"


def paths(lines, name="sta_paths.txt"):
    result = []
    path = None
    for number, line in enumerate(lines, 1):
        if line.startswith("Startpoint: "):
            path = {"start": line.split()[1], "cells": [], "arrived": False}
        elif path is None:
            continue
        elif line.startswith("Endpoint: "):
            path["end"] = line.split()[1]
        elif "data arrival time" in line:
            path["arrived"] = True
        elif not path["arrived"] and PIN.match(line):
            path["cells"].append(PIN.match(line).group(1))
        elif line.strip().endswith("slack (MET)") or line.strip().endswith("slack (VIOLATED)"):
            try:
                path["slack"] = float(line.split()[0])
            except ValueError:
                fail(f"{name} line {number} can't be parsed: {line.strip()}")
            if "end" not in path or not path["arrived"]:
                fail(f"{name} path ending at line {number} is incomplete")
            result.append(path)
            path = None
    if not result and name == "sta_paths.txt":
        fail("sta_paths.txt has no paths")
    return result


# Name the module instance that holds a path's endpoint
def owner(instance):
    return "/".join(instance.split("/")[:-1]) or "top"


# Count the cells between the launching register or port and the capturing pin
def depth(path):
    return len([cell for cell in path["cells"] if cell not in (path["start"], path["end"])])


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    total, types = cell_counts(read(folder, "synth_stat.txt"))
    slack = worst_slack(read(folder, "sta_summary.txt"))
    problems = [line for line in read(folder, "sta_check.txt") if line.strip()]
    worst = paths(read(folder, "sta_paths.txt"))
    failing = [line for line in read(folder, "sta_endpoints.txt") if "VIOLATED" in line]
    units = unit_table(read(folder, "sta_units.txt"), read(folder, "sta_hierarchy.txt"))
    reset = reset_checks(read(folder, "sta_reset.txt"))
    modules = paths(read(folder, "sta_modules.txt"), "sta_modules.txt")
    if slack < 0 and not failing:
        fail("sta_endpoints.txt lists no failing endpoint, but the worst slack is negative")
    if failing and not modules:
        fail("sta_modules.txt has no paths, but some endpoints fail")
    if sum(row["cells"] for row in units.values()) != total:
        fail(f"sta_units.txt counts {sum(row['cells'] for row in units.values())} cells, "
             f"synth_stat.txt {total}")

    # Print cells and macros
    macros = {name: count for name, count in types.items() if MACRO.match(name)}
    print(f"cells: {total}")
    print(f"macros: {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name}: {count}")

    # Print the unit table
    print("units (cells, flip-flops, macros, worst setup slack ps):")
    for name, row in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        unit_slack = "no endpoint" if row["slack"] is None else f"{row['slack']:.1f}"
        print(f"  {name:<16} {row['cells']:>9} {row['flops']:>8} {row['macros']:>5}  {unit_slack}")

    # Print setup slack
    print(f"worst setup slack: {slack:.1f} ps")
    print(f"failing endpoints: {len(failing)}")
    by_unit = {}
    for line in failing:
        name = unit(line.split()[0], units)
        by_unit[name] = by_unit.get(name, 0) + 1
    for name, count in sorted(by_unit.items(), key=lambda item: -item[1]):
        print(f"  {name}: {count}")

    # Print the worst path of each register pair
    print("worst paths (slack ps, depth, start, end):")
    seen = set()
    for path in worst:
        key = (register(path["start"]), register(path["end"]))
        if key in seen:
            continue
        seen.add(key)
        print(f"  {path['slack']:8.1f} {depth(path):3d}  {path['start']}  ->  {path['end']}")
        if len(seen) == 10:
            break

    # Print the worst path into each failing module
    if modules:
        print("worst path of each failing module (slack ps, depth, module, start, end):")
        for path in sorted(modules, key=lambda path: path["slack"]):
            print(f"  {path['slack']:8.1f} {depth(path):3d}  {owner(path['end'])}  "
                  f"{path['start']}  ->  {path['end']}")

    # Print recovery and removal of the reset tree
    failures = []
    if reset is None:
        print("reset recovery and removal: not checked, the design has no reset synchronizer")
    else:
        low, high, slew = reset["budget"]
        print(f"reset tree from {reset['source']}: {reset['tree']} buffers and inverters, "
              f"{reset['sinks']} pins at its ends, {reset['pins']} with recovery and removal "
              f"checks, budget {low:.1f} to {high:.1f} ps at a slew of {slew:.1f} ps")
        for (check, corner), (check_slack, start, end) in sorted(reset["checks"].items()):
            print(f"  {check} {corner}: {check_slack:.1f} ps  {start}  ->  {end}")
            if check_slack < 0:
                failures.append(f"{check} slack {check_slack:.1f} ps at {corner}")

    # Fail on negative slack and missing constraints
    if problems:
        print("constraint problems:")
        for line in problems:
            print(f"  {line}")
        failures.append("constraint problems")
    if slack < 0:
        failures.append(f"worst setup slack {slack:.1f} ps")
    if failures:
        print(f"report: FAIL, {', '.join(failures)}")
        sys.exit(1)
    print("report: PASS")


if __name__ == "__main__":
    main()
