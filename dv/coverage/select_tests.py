#!/usr/bin/env python3
# =============================================================================
# select_tests.py : smallest-cost test set with the coverage of the whole set
# =============================================================================
"""Pick coverage runs so that the chosen set reaches every line, branch and
cover-point value that the whole set of runs reached, at the least cost.

Each run is read from <runs>/<name>/: coverage.dat, vl.log (COVER and STATS
lines) and, when present, time (the times(1) output of the run). The cost of a
run is its CPU time, or its cycle count when no time was kept. Runs are taken
greedily by new items per cost, and runs that the others make redundant are
then dropped. Runs named with --keep are always taken.
"""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cov_report  # noqa: E402
import cover_points  # noqa: E402


def items_of(folder, root, goals):
    items = set()
    points = cov_report.read_points(folder / "coverage.dat", root)
    for key, (count, _, held, kind, _) in points.items():
        if count == 0:
            continue
        module, source = key[0], key[1]
        if kind == "branch":
            items.add(("branch",) + key)
        for line in held:
            items.add(("line", module, source, line))
    merged, _ = cover_points.merge([folder / "vl.log"])
    for point, (form, _) in goals.items():
        entry = merged.get(point)
        if not entry:
            continue
        if form == "count" and entry["count"]:
            items.add(("cover", point))
        if form == "set":
            items.update(("cover", point, value) for value in entry["set"])
        if form == "keys":
            items.update(("cover", point, key) for key, count in entry["keys"].items() if count)
    return items


def cost_of(folder):
    time = folder / "time"
    if time.is_file():
        numbers = re.findall(r"(\d+)m([\d.]+)s", time.read_text())
        if len(numbers) >= 4:
            return sum(float(m) * 60 + float(s) for m, s in numbers[2:4]) + 0.1
    stats = re.search(r"^STATS cycles=(\d+)", (folder / "vl.log").read_text(errors="replace"), re.M)
    return float(stats.group(1)) / 3000.0 if stats else 1e9


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--keep", nargs="*", default=[])
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    runs = pathlib.Path(args.runs)
    goals = cover_points.read_goals(pathlib.Path(__file__).resolve().parent / "cover_points.txt")
    items = {}
    cost = {}
    for name in args.names:
        folder = runs / name
        if not (folder / "coverage.dat").is_file():
            print(f"skip {name}: no coverage file", file=sys.stderr)
            continue
        items[name] = items_of(folder, root, goals)
        cost[name] = cost_of(folder)

    wanted = set().union(*items.values())
    chosen = [name for name in args.keep if name in items]
    reached = set().union(*(items[name] for name in chosen)) if chosen else set()
    while reached != wanted:
        best = max((name for name in items if name not in chosen),
                   key=lambda name: len(items[name] - reached) / cost[name])
        if not items[best] - reached:
            break
        chosen.append(best)
        reached |= items[best]

    # Drop runs whose items the other chosen runs also reach, dearest first
    for name in sorted(chosen, key=lambda name: -cost[name]):
        if name in args.keep:
            continue
        others = set().union(*(items[other] for other in chosen if other != name))
        if items[name] <= others:
            chosen.remove(name)

    total = sum(cost.values())
    picked = sum(cost[name] for name in chosen)
    print(f"# {len(chosen)} of {len(items)} runs, cost {picked:.0f} of {total:.0f}, {len(wanted)} items")
    for name in sorted(chosen, key=lambda name: -cost[name]):
        print(f"{name} {cost[name]:.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
