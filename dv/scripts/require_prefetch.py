#!/usr/bin/env python3
# =============================================================================
# require_prefetch.py : fail a passed run whose cold code waited on each fill
# =============================================================================
"""Usage: require_prefetch.py LATENCY DUMP NAME TEST_DIR

Checks the lines that lv_prefetch_probe prints for a run with every fill
taking LATENCY cycles. CNT_IC_PREFETCH must have counted probes, more than
three fills must have been in flight at once, and the straight-line code
between the symbols pf_first and pf_last of the disassembly DUMP must have
been dispatched at no more than LATENCY / 3 cycles per 64-byte line on
average, which needs more than three fills in flight on average. A passed
run that misses a bound, or a log without the probe's lines, is turned into
a failure.
"""

import pathlib
import re
import sys

LINE_BYTES = 64
MIN_PEAK = 4
FILLS_IN_FLIGHT = 3


def symbol(dump, name):
    """Address of a label in an objdump listing, None if absent."""
    found = re.search(r"^([0-9a-f]+) <" + re.escape(name) + r">:$", dump, re.M)
    return int(found.group(1), 16) if found else None


def verdict(log, latency, dump):
    """Failure text, or None and the figures of a run within its bounds."""
    first = symbol(dump, "pf_first")
    last = symbol(dump, "pf_last")
    if first is None or last is None or last <= first:
        return "no pf_first and pf_last in the disassembly", None
    summary = re.findall(r"^PROBE_PF handshakes=(\d+) counter=(\d+) fills_peak=(\d+)$", log, re.M)
    if not summary:
        return "no PROBE_PF line in sim.log", None
    handshakes, counter, peak = (int(value) for value in summary[-1])

    arrival = {}
    for cycle, address in re.findall(r"^PROBE_LINE (\d+) ([0-9a-f]+)$", log, re.M):
        arrival.setdefault(int(address, 16), int(cycle))
    lines = [first + LINE_BYTES * n for n in range((last - first) // LINE_BYTES)]
    missing = [line for line in lines if line not in arrival]
    if missing or len(lines) < 2:
        return f"{len(missing)} of {len(lines)} lines never dispatched", None
    per_line = (arrival[lines[-1]] - arrival[lines[0]]) / (len(lines) - 1)
    bound = latency / FILLS_IN_FLIGHT

    figures = (f"CNT_IC_PREFETCH={counter} probes={handshakes} fills_peak={peak} "
               f"cycles_per_line={per_line:.1f} bound={bound:.1f} lines={len(lines)}")
    if counter == 0:
        return "CNT_IC_PREFETCH is 0: " + figures, None
    if peak < MIN_PEAK:
        return f"at most {peak} fills in flight: " + figures, None
    if per_line > bound:
        return f"{per_line:.1f} cycles per line, bound {bound:.1f}: " + figures, None
    return None, figures


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip())
        return 2
    latency, dump_path, name = int(sys.argv[1]), sys.argv[2], sys.argv[3]
    folder = pathlib.Path(sys.argv[4])
    result = folder / "result"
    try:
        log = (folder / "sim.log").read_text(errors="replace")
        dump = pathlib.Path(dump_path).read_text(errors="replace")
    except OSError as error:
        log, dump = "", ""
        failure = f"cannot read {error.filename}"
    else:
        failure = None
    if not re.search(rf"^PASS {re.escape(name)}(:|$)", log, re.M):
        if failure:
            print(f"FAIL {name}: {failure}")
        return 1
    if failure is None:
        failure, figures = verdict(log, latency, dump)
    if failure is None:
        print(f"{name}: {figures}")
        return 0
    line = f"FAIL {name}: {failure}"
    result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
