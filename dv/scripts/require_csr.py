#!/usr/bin/env python3
# =============================================================================
# require_csr.py : fail a passed run that missed its counter cases
# =============================================================================
"""Usage: require_csr.py KEYS NAME TEST_DIR

KEYS is a comma-separated list taken from the CSR line of sim.log. A key
that names a field (dropped_groups, dropped_statuses, swap_mispredicts) must
be above zero. A key that names a counter (CNT_DISPATCHED) must have been
read with an exact check after an event had moved it. A run that missed
one of them has tested nothing of the counts it was written for, so its
result is turned into a failure.
"""

import pathlib
import re
import sys


def fields(log):
    """Fields of the last CSR line, with event_checks split by counter."""
    lines = re.findall(r"^CSR (.*)$", log, re.M)
    if not lines:
        return None
    found = {}
    for item in lines[-1].split():
        key, equals, value = item.partition("=")
        if not equals:
            return None
        if key != "event_checks":
            if not value.isdigit():
                return None
            found[key] = int(value)
            continue
        if value == "-":
            continue
        for part in value.split(","):
            counter, colon, count = part.partition(":")
            if not colon or not count.isdigit():
                return None
            found[counter] = int(count)
    return found


def main():
    if len(sys.argv) != 4:
        print(__doc__.strip())
        return 2
    keys, name, folder = sys.argv[1].split(","), sys.argv[2], pathlib.Path(sys.argv[3])
    try:
        log = (folder / "sim.log").read_text(errors="replace")
    except OSError:
        log = ""
    found = fields(log)
    if found is None:
        line = f"FAIL {name}: no parseable CSR line in sim.log"
    else:
        missed = [key for key in keys if found.get(key, 0) == 0]
        if not missed:
            print(f"{name}: " + " ".join(f"{key}={found[key]}" for key in keys))
            return 0
        line = f"FAIL {name}: CSR cases missed {' '.join(missed)}"
    (folder / "result").write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
