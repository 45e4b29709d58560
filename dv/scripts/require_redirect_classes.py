#!/usr/bin/env python3
# =============================================================================
# require_redirect_classes.py : minimum redirect samples in named classes
# =============================================================================
"""Usage: require_redirect_classes.py CLASS[+CLASS...]:MIN ... NAME TEST_DIR

The harness checks every redirect sample against the latency bound and
prints the samples and longest latency of each class in its
redirect_classes and redirect_ftq lines. A run whose classes named here
hold fewer samples than asked did not measure the latency where it was
meant to, so its result is turned into a failure. Classes joined by a plus
sign are counted together.
"""

import pathlib
import re
import sys


def classes(log):
    found = {}
    for line in re.findall(r"^METRIC redirect_(?:classes|ftq) (.*)$", log, re.M):
        for field in line.split():
            name, _, value = field.partition("=")
            count, _, longest = value.partition("/")
            if not (count.isdigit() and longest.isdigit()):
                return None
            found[name] = (int(count), int(longest))
    return found


def main():
    name = sys.argv[-2]
    folder = pathlib.Path(sys.argv[-1])
    log = (folder / "sim.log").read_text(errors="replace")
    found = classes(log)
    problems = []
    if not found:
        problems.append("no redirect class line in sim.log")
    else:
        for need in sys.argv[1:-2]:
            group, _, minimum = need.rpartition(":")
            missing = [part for part in group.split("+") if part not in found]
            if missing or not minimum.isdigit():
                problems.append(f"class {group} not reported")
                continue
            count = sum(found[part][0] for part in group.split("+"))
            if count < int(minimum):
                problems.append(f"{count} redirect samples in {group}, fewer than {minimum}")
    if not problems:
        return 0
    line = f"FAIL {name}: " + "; ".join(problems)
    (folder / "result").write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
