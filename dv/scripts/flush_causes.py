#!/usr/bin/env python3
# =============================================================================
# flush_causes.py : why the flushes left with predication were not avoided
# =============================================================================
"""Usage: flush_causes.py ON_LOG OFF_LOG WARMUP EPOCH

Both logs come from runs of the same program with the port trace and the
flush probe, one with predication enabled and one without. Every flushing
resolution in the window is traced back to the dispatch of its branch and to
the last p2 cycle of that branch at least MIN_LAG cycles earlier, which is
the instance that was dispatched. The p2 conditions of that cycle give the
cause. Flushes are also split by throttle epoch of EPOCH instructions.
"""

import bisect
import collections
import re
import sys

# Fewest cycles from a block's p2 cycle to the dispatch of its first micro-op
MIN_LAG = 5

TRACE_CYCLE  = re.compile(r"^TRACE (\d+) ")
DISPATCH     = re.compile(r"c(\d+)@([0-9a-f]+)([TN])")
RESOLUTION   = re.compile(r"res\d=c(\d+)([!~]?)>")
RETIRED      = re.compile(r" ret=(\d+)")
WINDOW_LINE  = re.compile(r"^METRIC dispatch_bandwidth .*\bcycles=(\d+) .*\bflushes=(\d+)", re.M)
PROBE_FIELDS = re.compile(r"(\w+)=([0-9a-f]+)")


class LogError(Exception):
    pass


def read(path, warmup, epoch):
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    window = WINDOW_LINE.search("\n".join(line for line in lines if line.startswith("METRIC")))
    if not window:
        raise LogError(f"{path}: no dispatch_bandwidth line")
    if not any(line.startswith("PASS") for line in lines):
        raise LogError(f"{path}: run did not pass")

    false_path = {}
    p2 = collections.defaultdict(list)
    for line in lines:
        if line.startswith("PROBE_FP "):
            _, cycle, count = line.split()
            false_path[int(cycle)] = int(count)
        elif line.startswith("PROBE_P2 "):
            fields = dict(PROBE_FIELDS.findall(line))
            p2[int(fields["pc"], 16)].append((int(line.split()[1]), fields))
    if not p2:
        raise LogError(f"{path}: no probe lines, the probe was not compiled in")

    checkpoint = {}
    flushes = []
    retired = 0
    traced = 0
    for line in lines:
        match = TRACE_CYCLE.match(line)
        if not match:
            continue
        traced += 1
        cycle = int(match.group(1))
        resolutions = RESOLUTION.findall(line)
        redirect = " bred" in line
        flush = redirect or any(flag for _, flag in resolutions)
        if retired >= warmup and flush:
            if redirect:
                flushes.append((None, cycle, retired // epoch))
            else:
                held = next(int(index) for index, flag in resolutions if flag)
                if held not in checkpoint:
                    raise LogError(f"{path}: cycle {cycle} flushes checkpoint {held}, never dispatched")
                pc, dispatched = checkpoint[held]
                flushes.append(((pc, dispatched), cycle, retired // epoch))
        if " dis=" in line and "(held)" not in line and not flush:
            for index, pc, _ in DISPATCH.findall(line):
                checkpoint[int(index)] = (int(pc, 16), cycle)
        counted = RETIRED.search(line)
        if counted:
            retired += int(counted.group(1)) - false_path.get(cycle, 0)
    if traced == 0:
        raise LogError(f"{path}: no trace lines")
    if len(flushes) != int(window.group(2)):
        raise LogError(f"{path}: {len(flushes)} flushes traced, the window line counts {window.group(2)}")
    return p2, flushes


def cause(record):
    if record is None:
        return "no p2 cycle (no BTB slot)"
    if record["final"] == "0":
        return "block past p2 override"
    if record["hit"] == "0":
        return "no table entry"
    if record["guard"] == "1":
        return "guard in p2, not matched"
    if record["open"] == "1":
        return "region open in the block"
    if record["ok"] == "0":
        if int(record["conf"]) < 32:
            return "confidence below 32"
        if record["allow"] == "0":
            return f"throttle off, state {record['thr']}"
        return "confidence or throttle at p1"
    if record["whole"] == "0":
        return "straddle"
    if record["before"] == "1":
        return "slot 1 behind slot 0"
    return "unexplained"


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip().splitlines()[0])
        return 2
    warmup = int(sys.argv[3])
    epoch = int(sys.argv[4])
    try:
        p2_on, flushes_on = read(sys.argv[1], warmup, epoch)
        _, flushes_off = read(sys.argv[2], warmup, epoch)
    except (OSError, LogError) as error:
        print(f"CAUSES FAIL {error}")
        return 1

    # Causes with predication enabled
    table = collections.Counter()
    by_pc_on = collections.Counter()
    for branch, _, _ in flushes_on:
        if branch is None:
            table[("redirect", "back-end redirect")] += 1
            continue
        pc, dispatched = branch
        by_pc_on[pc] += 1
        seen = p2_on.get(pc, [])
        position = bisect.bisect_right([cycle for cycle, _ in seen], dispatched - MIN_LAG) - 1
        record = seen[position][1] if position >= 0 else None
        table[(f"0x{pc:x}", cause(record))] += 1

    by_pc_off = collections.Counter(branch[0] for branch, _, _ in flushes_off if branch)
    print(f"CAUSES flushes on={len(flushes_on)} off={len(flushes_off)}")
    for pc in sorted(set(by_pc_on) | set(by_pc_off)):
        print(f"CAUSES pc=0x{pc:x} on={by_pc_on[pc]} off={by_pc_off[pc]}")
    for (pc, reason), count in sorted(table.items()):
        print(f"CAUSES pc={pc} cause=\"{reason}\" flushes={count}")

    # Split by throttle epoch
    epochs_on = collections.Counter(number for _, _, number in flushes_on)
    epochs_off = collections.Counter(number for _, _, number in flushes_off)
    for number in sorted(set(epochs_on) | set(epochs_off)):
        on, off = epochs_on[number], epochs_off[number]
        reduction = f"{1.0 - on / off:.1%}" if off else "-"
        print(f"CAUSES epoch={number} flushes on={on} off={off} reduction={reduction}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
