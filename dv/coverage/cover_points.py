#!/usr/bin/env python3
# =============================================================================
# cover_points.py : merged test-plan cover points against their goals
# =============================================================================
"""Merge the COVER lines of the coverage runs and check every cover point of
the test plan against the goal in cover_points.txt.

A run log without a COVER line, a point that no run collected, a point of the
test plan without a goal and a goal that is not reached all fail. A point whose
goal is missed only in values that the known-issue list names for it is
reported as a known issue and does not fail, and so is a point that no run
collected when its known-issue line names the value "uncollected". A listed
point that is reached is reported so that the list can be trimmed.
"""

import argparse
import pathlib
import re
import sys

FORMS = ("count", "set", "keys")


def read_goals(path):
    goals = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) < 2 or line[1] not in FORMS:
            raise SystemExit(f"cover: FAIL {path}:{number} needs a point and a form")
        goals[line[0]] = (line[1], line[2:])
    return goals


def read_known(path):
    """Cover points named in the known-issue list. Each line gives the point,
    the values that may be missing, a colon and the reason."""
    known = {}
    if path is None:
        return known
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(CP\d+)\s+([^:]*):\s*(.*)", line.strip())
        if match:
            known[match.group(1)] = (set(match.group(2).split()), match.group(3))
    return known


def plan_points(path):
    """Points named in the cover-point table of the test plan."""
    return set(re.findall(r"^(CP\d+)\s", path.read_text(), re.M))


def merge(logs):
    merged = {}
    errors = []
    for log in logs:
        try:
            text = pathlib.Path(log).read_text(errors="replace")
        except OSError:
            errors.append(f"{log} missing")
            continue
        lines = re.findall(r"^COVER (.*)$", text, re.M)
        if not lines:
            errors.append(f"{log} has no COVER line")
            continue
        for item in lines[-1].split():
            point, sep, value = item.partition("=")
            if not sep:
                errors.append(f"{log}: {item} not parsed")
                continue
            entry = merged.setdefault(point, {"collected": False, "count": 0, "set": set(), "keys": {}})
            if value == "uncollected":
                continue
            entry["collected"] = True
            if value == "-":
                continue
            if value.isdigit():
                entry["count"] += int(value)
                entry["set"].add(value)
                continue
            for part in value.split(","):
                key, colon, count = part.rpartition(":")
                if colon and count.isdigit():
                    entry["keys"][key] = entry["keys"].get(key, 0) + int(count)
                    entry["count"] += int(count)
                else:
                    entry["set"].add(part)
    return merged, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goals", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    goals = read_goals(pathlib.Path(args.goals))
    known = read_known(pathlib.Path(args.known) if args.known else None)
    merged, errors = merge(args.logs)
    for point in sorted(plan_points(pathlib.Path(args.plan)) - set(goals), key=lambda p: int(p[2:])):
        errors.append(f"{point} of the test plan has no goal")

    missed = 0
    listed = 0
    for point in sorted(goals, key=lambda p: int(p[2:])):
        form, required = goals[point]
        entry = merged.get(point)
        if entry is None or not entry["collected"]:
            if point in known and "uncollected" in known[point][0]:
                listed += 1
                print(f"KNOWN  {point:<5} not collected  [known issue: {known[point][1]}]")
                continue
            print(f"FAIL   {point:<5} not collected")
            missed += 1
            continue
        if form == "count":
            short = [] if entry["count"] > 0 else ["any"]
            shown = str(entry["count"])
        elif form == "set":
            short = [value for value in required if value not in entry["set"]]
            shown = ",".join(sorted(entry["set"], key=lambda v: (len(v), v))) or "-"
        else:
            short = [key for key in required if entry["keys"].get(key, 0) == 0]
            shown = ",".join(f"{key}:{count}" for key, count in sorted(entry["keys"].items())) or "-"
        note = f"  (missing {' '.join(short)})" if short else ""
        if short and point in known and set(short) <= known[point][0]:
            listed += 1
            print(f"KNOWN  {point:<5} {shown}{note}  [known issue: {known[point][1]}]")
            continue
        if not short and point in known:
            note = "  (listed as a known issue, now reached)"
        verdict = "FAIL" if short else "PASS"
        missed += bool(short)
        print(f"{verdict:<6} {point:<5} {shown}{note}")

    for error in errors:
        print(f"FAIL   {error}")
    hit = len(goals) - missed - listed
    print(f"cover: {'PASS' if not missed and not errors else 'FAIL'} {hit} of {len(goals)} points hit, "
          f"{listed} known misses")
    return 1 if missed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
