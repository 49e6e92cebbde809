#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$")


def read_points(path):
    points = []
    errors = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line: {text[:120]}")
                continue
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                key, _, value = pair.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append((number, fields))
    return points, errors


def read_exclusions(path):
    entries = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.match(text)
            if not match:
                errors.append(f"{path}:{number}: an exclusion needs a file, optional lines and a reason")
                continue
            target, first, last, reason = match.groups()
            first = int(first) if first else None
            last = int(last) if last else first
            entries.append({"where": number, "target": target, "first": first,
                            "last": last, "reason": reason, "used": 0})
    return entries, errors


def relative(name):
    if os.path.isabs(name):
        name = os.path.relpath(name)
    return os.path.normpath(name)


def point_lines(fields):
    lines = set()
    for span in (fields.get("S") or fields.get("l", "")).split(","):
        if not span:
            continue
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def excluded(entries, source, lines):
    # A point is excluded when every line it covers falls in one entry
    for entry in entries:
        if entry["target"] != source:
            continue
        if entry["first"] is None or all(entry["first"] <= line <= entry["last"] for line in lines):
            entry["used"] += 1
            return True
    return False


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data from verilator_coverage --write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    parser.add_argument("--known", help="known issue list, whose cp_ entries name cover points not reached")
    args = parser.parse_args()

    # Read the data and the exclusion list
    failures = []
    for path in (args.data, args.exclusions):
        if not os.path.isfile(path):
            print(f"coverage: {path} not found")
            print("0 passed, 1 failed")
            return 1
    points, errors = read_points(args.data)
    entries, exclusion_errors = read_exclusions(args.exclusions)
    failures += [("data", error) for error in errors]
    failures += [("exclusions", error) for error in exclusion_errors]
    if not points:
        failures.append(("data", f"{args.data}: no coverage points"))

    # Merge the instances of each code point and collect the user cover points
    line_points = defaultdict(int)
    branch_points = defaultdict(int)
    point_spans = {}
    user_points = defaultdict(int)
    prefix = args.rtl.rstrip("/") + "/"
    for number, fields in points:
        page = fields.get("page", "")
        kind = page.split("/")[0]
        if kind == "v_user":
            name = fields.get("o", "")
            label = name.split(".")[-1]
            if label.startswith("cp_"):
                user_points[label] += fields["count"]
            continue
        if kind not in ("v_line", "v_branch"):
            failures.append(("data", f"{args.data}:{number}: unknown coverage type {page}"))
            continue
        if "f" not in fields or "l" not in fields:
            failures.append(("data", f"{args.data}:{number}: point without file or line"))
            continue
        source = relative(fields["f"])
        if not source.startswith(prefix):
            continue
        key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        point_spans[key] = point_lines(fields)
        if kind == "v_line":
            line_points[key] += fields["count"]
        else:
            branch_points[key] += fields["count"]

    # Apply the exclusions
    skipped = {key for key in point_spans if excluded(entries, key[0], point_spans[key])}
    for entry in entries:
        if not entry["used"]:
            failures.append(("exclusions", f"{args.exclusions}:{entry['where']}: exclusion matches no point"))

    # Count a line as covered when every line point that spans it was hit
    line_state = {}
    for key, count in line_points.items():
        if key in skipped:
            continue
        for line in point_spans[key]:
            place = (key[0], line)
            line_state[place] = line_state.get(place, True) and count > 0
    branch_state = {key: count > 0 for key, count in branch_points.items() if key not in skipped}

    # Sum per unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), covered in line_state.items():
        for unit in (unit_of(source), "total"):
            totals[unit][0] += covered
            totals[unit][1] += 1
    for key, covered in branch_state.items():
        for unit in (unit_of(key[0]), "total"):
            totals[unit][2] += covered
            totals[unit][3] += 1

    # Print the table
    print(f"{'unit':<14} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit in sorted(unit for unit in totals if unit != "total") + ["total"]:
        lines_hit, lines_all, branches_hit, branches_all = totals[unit]
        print(f"{unit:<14} {lines_hit:>7}/{lines_all:<7} {percent(lines_hit, lines_all):>6.1f}% "
              f"{branches_hit:>7}/{branches_all:<7} {percent(branches_hit, branches_all):>6.1f}%")
    print(f"excluded: {len(skipped)} points by {len(entries)} entries in {args.exclusions}")

    # Check the totals against the targets
    lines_hit, lines_all, branches_hit, branches_all = totals["total"]
    line_figure = percent(lines_hit, lines_all)
    branch_figure = percent(branches_hit, branches_all)
    if lines_all == 0 or line_figure < args.line_target:
        failures.append(("lines", f"line coverage {line_figure:.1f}% is below {args.line_target:.0f}%"))
    if branches_all == 0 or branch_figure < args.branch_target:
        failures.append(("branches", f"branch coverage {branch_figure:.1f}% is below {args.branch_target:.0f}%"))

    # List the uncovered lines and branches
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as listing:
            for source, line in sorted(place for place, covered in line_state.items() if not covered):
                listing.write(f"line   {source}:{line}\n")
            for key in sorted(key for key, covered in branch_state.items() if not covered):
                listing.write(f"branch {key[0]}:{key[1]} column {key[2]} {key[3]}\n")

    # Read the cover points listed as known issues
    known = {}
    if args.known:
        with open(args.known, encoding="utf-8") as listing:
            for text in listing:
                fields = text.split(None, 1)
                if fields and fields[0].startswith("cp_"):
                    known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    for name, reason in known.items():
        if not reason:
            failures.append(("cover points", f"known cover point {name} has no reason"))
        if name not in user_points:
            failures.append(("cover points", f"known cover point {name} is not in the data"))

    # Report every cp_ cover point
    # A listed point that is not reached is reported as KNOWN and does not fail the target,
    # but a listed point that is reached fails it, so the list cannot go stale.
    print(f"cover points: {len(user_points)}")
    missed_known = 0
    for name in sorted(user_points):
        count = user_points[name]
        if name in known and not count:
            print(f"  KNOWN {name} 0 (listed known issue: {known[name]})")
            missed_known += 1
            continue
        print(f"  {'HIT  ' if count else 'MISS '} {name} {count}")
        if not count:
            failures.append(("cover points", f"cover point {name} never hit"))
        elif name in known:
            failures.append(("cover points", f"cover point {name} is listed as not reached but was hit"))
    if not user_points:
        failures.append(("cover points", "no cp_ cover point in the data"))

    # Summarize the five checks
    checks = ("data", "exclusions", "lines", "branches", "cover points")
    for _, failure in failures:
        print(f"FAIL  {failure}")
    failed = {check for check, _ in failures}
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"{len(user_points)} cover points, {missed_known} of them listed as not reached")
    print(f"{len(checks) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
