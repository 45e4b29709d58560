#!/usr/bin/env python3
# =============================================================================
# require_ends.py : fail a passed run that missed a divergence end rule
# =============================================================================
"""Usage: require_ends.py RULES NAME TEST_DIR

RULES is a comma-separated list of the end rules of region marking (E1 to
E5) and of C3, the divergence flushes that found a younger predicated region
in flight. Each must count at least once in the COVER line of the run, whose
CP29 field gives the regions that ended diverged by each rule. A run that
passed without reaching them tested less than it names, so its result is
turned into a failure.
"""

import pathlib
import re
import sys

CP29_KEYS = {"E1": "reconv", "E2": "guard", "E3": "fault", "E4": "size", "E5": "ckpt"}


def counts(log):
    cover = re.findall(r"^COVER (.*)$", log, re.M)
    if not cover:
        return None
    fields = dict(item.partition("=")[::2] for item in cover[-1].split())
    found = {}
    for part in fields.get("CP29", "").split(","):
        key, _, count = part.partition(":")
        if count.isdigit():
            found[key] = int(count)
    if fields.get("C3", "").isdigit():
        found["C3"] = int(fields["C3"])
    return found


def check(log, rules):
    found = counts(log)
    if found is None:
        return "no COVER line in sim.log"
    missing = [rule for rule in rules if CP29_KEYS.get(rule, rule) not in found]
    if missing:
        return f"no count of {', '.join(missing)} in the COVER line"
    zero = [rule for rule in rules if found[CP29_KEYS.get(rule, rule)] == 0]
    if zero:
        return f"{', '.join(zero)} never reached"
    return ""


def main():
    name = sys.argv[-2]
    folder = pathlib.Path(sys.argv[-1])
    rules = [rule for rule in sys.argv[1].split(",") if rule]
    unknown = [rule for rule in rules if rule not in CP29_KEYS and rule != "C3"]
    result = folder / "result"
    if not result.read_text().startswith("PASS"):
        return 1
    if unknown or not rules:
        problem = f"unknown rule list {sys.argv[1]}"
    else:
        problem = check((folder / "sim.log").read_text(errors="replace"), rules)
    if not problem:
        return 0
    line = f"FAIL {name}: {problem}"
    result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
