#!/usr/bin/env python3
# =============================================================================
# test_times.py : run times of the tests and their start order
# =============================================================================
"""Usage:
  test_times.py table BUILD_TESTS [COST_FILE]
  test_times.py order COST_FILE NAME...

The table lists every run by CPU time and then the sum of each kind of run
(the variant suffix, or the name's prefix for sweep points, unit tests and
random programs). Every run compiles its own model of the design, and its time
file counts that compile, so the total is the sum of the runs.
"""

import pathlib
import re
import sys

CLOCK = re.compile(r"(\d+)m([\d.]+)s")


def seconds(text):
    match = CLOCK.fullmatch(text)
    if not match:
        raise ValueError(f"unparsed time {text!r}")
    return 60 * int(match.group(1)) + float(match.group(2))


def read_time(path):
    """Wall and CPU seconds of one run, from its time file."""
    lines = path.read_text().split("\n")
    start, end = (int(word) for word in lines[0].split())
    user, system = (seconds(word) for word in lines[2].split())
    return end - start, user + system


def read_cost(path):
    cost = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, value = line.split()
            cost[name] = float(value)
    return cost


KIND_PREFIXES = ("sweep_", "unit_", "prand_", "rand_")
KIND_SUFFIXES = ("_stress", "_reset", "_bursty", "_rinit", "_stepped")


def kind(name):
    for suffix in KIND_SUFFIXES:
        if name.endswith(suffix):
            return suffix[1:]
    for prefix in KIND_PREFIXES:
        if name.startswith(prefix):
            return prefix[:-1]
    return "plain"


def table(build, cost_file=None):
    runs = []
    bad = 0
    for path in sorted(pathlib.Path(build).glob("*/time")):
        try:
            wall, cpu = read_time(path)
        except (OSError, ValueError, IndexError) as error:
            print(f"unreadable {path}: {error}")
            bad += 1
            continue
        runs.append((cpu, wall, path.parent.name))
    runs.sort(reverse=True)

    print(f"{'test':40s} {'wall s':>8s} {'cpu s':>8s}")
    for cpu, wall, name in runs:
        print(f"{name:40s} {wall:8d} {cpu:8.1f}")
    total = sum(run[0] for run in runs)
    print(f"{len(runs)} runs, {total:.0f} s of CPU")

    kinds = {}
    for cpu, _, name in runs:
        count, seconds_sum = kinds.get(kind(name), (0, 0.0))
        kinds[kind(name)] = (count + 1, seconds_sum + cpu)
    print(f"{'kind':12s} {'runs':>5s} {'cpu s':>8s}")
    for name, (count, seconds_sum) in sorted(kinds.items(), key=lambda item: -item[1][1]):
        print(f"{name:12s} {count:5d} {seconds_sum:8.0f}")

    # Tests without a time file keep their cost from an earlier run
    if cost_file:
        cost = read_cost(cost_file) if pathlib.Path(cost_file).exists() else {}
        cost.update((name, cpu) for cpu, _, name in runs)
        with open(cost_file, "w") as out:
            out.write("# CPU seconds of each test, written by test_times.py table\n")
            for name in sorted(cost, key=lambda name: (-round(cost[name]), name)):
                out.write(f"{name} {cost[name]:.0f}\n")
    return 1 if bad else 0


# A name missing from the cost file starts first, because its length is unknown
def order(cost_file, names):
    cost = read_cost(cost_file) if pathlib.Path(cost_file).exists() else {}
    unknown = [name for name in names if name not in cost]
    known = sorted((name for name in names if name in cost), key=lambda name: -cost[name])
    print(" ".join(unknown + known))
    return 0


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "table":
        return table(sys.argv[2], sys.argv[3] if len(sys.argv) > 3 else None)
    if len(sys.argv) >= 3 and sys.argv[1] == "order":
        return order(sys.argv[2], sys.argv[3:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
