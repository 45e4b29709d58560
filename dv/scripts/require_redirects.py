#!/usr/bin/env python3
# =============================================================================
# require_redirects.py : redirect latency to named targets from the port trace
# =============================================================================
"""Usage: require_redirects.py BOUND TARGETS MINIMUM NAME TEST_DIR

TARGETS is a comma-separated list of hexadecimal addresses. Every back-end
redirect or flushing resolution to one of them, in the TRACE lines of
sim.log, is followed to the first cycle with a dispatch group valid. That
group must start at the target within BOUND cycles. A sample is left out
when another flush comes first or when an AXI transfer or a walk falls
between the two cycles. A target with fewer than MINIMUM samples has not
been measured, so the run fails as well.
"""

import pathlib
import re
import sys

TRACE = re.compile(r"^TRACE (\d+) ")
GROUP = re.compile(r" dis=([0-9a-f]+)\+")
FLUSHING = re.compile(r" res\d=c\d+[!~]>([0-9a-f]+)")
REDIRECT = re.compile(r" bred\d+>([0-9a-f]+)")
MEMORY = re.compile(r" (ar|r|walk)=")


def measure(lines, targets):
    """Latencies and wrong starts of the flushes to each target."""
    latencies = {target: [] for target in targets}
    wrong = []
    pending = None
    for line in lines:
        match = TRACE.match(line)
        if not match:
            continue
        cycle = int(match.group(1))
        redirect = REDIRECT.search(line)
        flushing = FLUSHING.search(line)
        flush = redirect or flushing

        # First group after the flush
        group = GROUP.search(line)
        if pending and not flush and group:
            start, target, clean = pending
            if int(group.group(1), 16) != target:
                wrong.append(f"cycle {cycle}: group after the flush to {target:#x} starts at 0x{group.group(1)}")
            elif clean:
                latencies[target].append((cycle - start, start))
            pending = None

        if pending and MEMORY.search(line):
            pending = (pending[0], pending[1], False)

        if flush:
            target = int(flush.group(1), 16)
            pending = (cycle, target, not MEMORY.search(line)) if target in targets else None
    return latencies, wrong


def main():
    if len(sys.argv) != 6:
        print(__doc__.strip())
        return 2
    bound = int(sys.argv[1])
    targets = [int(text, 16) for text in sys.argv[2].split(",")]
    minimum = int(sys.argv[3])
    name, folder = sys.argv[4], pathlib.Path(sys.argv[5])
    try:
        lines = (folder / "sim.log").read_text(errors="replace").splitlines()
    except OSError:
        lines = []

    latencies, wrong = measure(lines, targets)
    summary = []
    failures = list(wrong[:1])
    for target in targets:
        samples = latencies[target]
        worst = max(samples) if samples else (0, 0)
        summary.append(f"{target:#x} samples={len(samples)} max={worst[0]}")
        if len(samples) < minimum:
            failures.append(f"{len(samples)} samples to {target:#x}, at least {minimum} needed")
        elif worst[0] > bound:
            over = sum(1 for sample in samples if sample[0] > bound)
            failures.append(f"redirect at cycle {worst[1]} to {target:#x} took {worst[0]} cycles, "
                            f"bound {bound} ({over} of {len(samples)} over the bound)")

    print(f"{name}: redirect latency " + ", ".join(summary))
    if not failures:
        return 0
    line = f"FAIL {name}: {failures[0]}"
    (folder / "result").write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
