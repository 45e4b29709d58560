#!/usr/bin/env python3
# =============================================================================
# require_regions.py : fail a passed run that opened no region
# =============================================================================
"""Usage: require_regions.py NAME TEST_DIR

A run with predication enabled that opened no predicated region tested
nothing of the predication settings it was given, so its result is turned
into a failure.
"""

import pathlib
import re
import sys


def main():
    name = sys.argv[1]
    folder = pathlib.Path(sys.argv[2])
    result = folder / "result"
    log = (folder / "sim.log").read_text(errors="replace")
    cover = re.search(r"^COVER .*\bCP22=(\S+)", log, re.M)
    regions = None
    if cover:
        counts = [field.partition(":")[2] for field in cover.group(1).split(",")]
        if all(count.isdigit() for count in counts):
            regions = sum(int(count) for count in counts)
    if regions is None:
        line = f"FAIL {name}: no CP22 count in sim.log"
    elif regions == 0:
        line = f"FAIL {name}: predication enabled but no region opened"
    else:
        return 0
    result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
