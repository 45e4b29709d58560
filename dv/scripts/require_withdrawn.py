#!/usr/bin/env python3
# =============================================================================
# require_withdrawn.py : fail runs with too few withdrawn straddler reports
# =============================================================================
"""Usage: require_withdrawn.py MINIMUM NAME TEST_DIR

Reads the line that lv_report_chk prints at the end of a run. A run kept for
predecode reports on a straddler of the older block whose checked block the
FTQ withdrew in the check cycle must count at least MINIMUM of them. A passed
run below that count, or a log without the checker's line, is turned into a
failure.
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
    found = re.search(
        r"^lv_report_chk: (\d+) predecode reports taken, (\d+) straddler reports withdrawn$",
        log, re.M)
    if found is None:
        line = f"FAIL {name}: no lv_report_chk line in sim.log"
    elif int(found.group(2)) < minimum:
        line = f"FAIL {name}: {found.group(2)} straddler reports withdrawn, fewer than {minimum}"
    else:
        print(f"{name}: {found.group(2)} straddler reports withdrawn "
              f"({found.group(1)} reports taken)")
        return 0
    if result.exists() and not result.read_text().startswith("FAIL"):
        result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
