#!/usr/bin/env python3
# =============================================================================
# require_late_p2.py : fail a passed run with too few blocks cut late by p2
# =============================================================================
"""Usage: require_late_p2.py MINIMUM NAME TEST_DIR

Reads the line that lv_late_p2_probe prints at the end of a run. A run
written for blocks that the aligner takes in their own p2 cycle, with p2
ending them earlier than the aligner read, must count at least MINIMUM such
blocks. A passed run below that count, or a log without the probe's line,
is turned into a failure.
"""

import pathlib
import re
import sys


def main():
    if len(sys.argv) != 4:
        print(__doc__.strip())
        return 2
    minimum, name, folder = int(sys.argv[1]), sys.argv[2], pathlib.Path(sys.argv[3])
    result = folder / "result"
    try:
        log = (folder / "sim.log").read_text(errors="replace")
    except OSError:
        log = ""
    found = re.search(r"^PROBE_LATE_P2 takes=(\d+) cuts=(\d+)$", log, re.M)
    if found is None:
        line = f"FAIL {name}: no PROBE_LATE_P2 line in sim.log"
    elif int(found.group(2)) < minimum:
        line = f"FAIL {name}: {found.group(2)} blocks cut by p2 in their p2 cycle, fewer than {minimum}"
    else:
        print(f"{name}: {found.group(2)} blocks cut by p2 in their p2 cycle "
              f"({found.group(1)} taken in it)")
        return 0
    if result.exists() and not result.read_text().startswith("FAIL"):
        result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
