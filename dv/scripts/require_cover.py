#!/usr/bin/env python3
# =============================================================================
# require_cover.py : fail a passed run that missed its cover values
# =============================================================================
"""Usage: require_cover.py POINT KEYS NAME TEST_DIR

KEYS is a comma-separated list of keys of a counted cover point, for example
CP31 'LG>N,LB>N'. A run that was written to reach them and left one of them
at zero, or left no count for the point, has tested nothing of what it was
written for, so its result is turned into a failure.
"""

import pathlib
import re
import sys


def counts(log, point):
    """Counts of the point's keys in the last COVER line, None if absent."""
    lines = re.findall(r"^COVER (.*)$", log, re.M)
    if not lines:
        return None
    for item in lines[-1].split():
        name, _, value = item.partition("=")
        if name != point:
            continue
        if value == "-":
            return {}
        found = {}
        for part in value.split(","):
            key, colon, count = part.rpartition(":")
            if not colon or not count.isdigit():
                return None
            found[key] = found.get(key, 0) + int(count)
        return found
    return None


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip())
        return 2
    point, keys, name, folder = sys.argv[1], sys.argv[2].split(","), sys.argv[3], sys.argv[4]
    folder = pathlib.Path(folder)
    result = folder / "result"
    try:
        log = (folder / "sim.log").read_text(errors="replace")
    except OSError:
        log = ""
    found = counts(log, point)
    if found is None:
        line = f"FAIL {name}: no {point} counts in sim.log"
    else:
        missed = [key for key in keys if found.get(key, 0) == 0]
        if not missed:
            print(f"{name}: {point} " + " ".join(f"{key}={found[key]}" for key in keys))
            return 0
        line = f"FAIL {name}: {point} missed {' '.join(missed)}"
    result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
