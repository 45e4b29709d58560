#!/usr/bin/env python3
# =============================================================================
# pred_measure.py : predication benefit and throttle protection
# =============================================================================
"""Compare a kernel run with predication enabled against one with it disabled.

Usage: pred_measure.py NAME KIND BOUND TEST_OUT ON OFF

KIND benefit: the enabled run must have at least BOUND (a fraction) fewer
flushes and fewer cycles in its measured window than the disabled run.
KIND throttle: the enabled run may take at most BOUND (a fraction) more
cycles than the disabled run.

Each run must have passed its Spike comparison. The enabled run must have
opened at least one region and the disabled run none, because otherwise the
control register did not take effect and the comparison means nothing. The
last line is the verdict, PASS NAME or FAIL NAME with the reason.
"""

import pathlib
import re
import sys


class RunError(Exception):
    pass


def load(build, name):
    folder = build / name
    try:
        verdict = (folder / "result").read_text().split(None, 1)
        log = (folder / "sim.log").read_text()
    except OSError as error:
        raise RunError(f"{name}: {error.strerror} ({error.filename})")
    if not verdict or verdict[0] != "PASS":
        raise RunError(f"{name}: run did not pass ({' '.join(verdict).strip()})")

    window = re.search(r"^METRIC dispatch_bandwidth .*\bcycles=(\d+) .*\bflushes=(\d+)", log, re.M)
    cover = re.search(r"^COVER .*\bCP22=(\S+)", log, re.M)
    if not window or not cover:
        raise RunError(f"{name}: no window or cover line in sim.log")
    regions = 0
    for field in cover.group(1).split(","):
        kind, _, count = field.partition(":")
        if not count.isdigit():
            raise RunError(f"{name}: unparsed CP22 field {field}")
        regions += int(count)
    cycles = int(window.group(1))
    if cycles == 0:
        raise RunError(f"{name}: empty measured window")
    return {"cycles": cycles, "flushes": int(window.group(2)), "regions": regions}


def check_pair(on, off, on_name, off_name):
    problems = []
    if on["regions"] == 0:
        problems.append(f"{on_name} opened no region")
    if off["regions"] != 0:
        problems.append(f"{off_name} opened {off['regions']} regions")
    return problems


def benefit(on, off, bound):
    problems = []
    if off["flushes"] == 0:
        problems.append("no flush in the disabled run")
        reduction = 0.0
    else:
        reduction = 1.0 - on["flushes"] / off["flushes"]
    ratio = on["cycles"] / off["cycles"]
    if reduction < bound:
        problems.append(f"flush reduction {reduction:.1%} below {bound:.0%}")
    if ratio >= 1.0:
        problems.append(f"cycle ratio {ratio:.3f} not below 1")
    figures = (f"flushes on={on['flushes']} off={off['flushes']} reduction={reduction:.1%} "
               f"(bound {bound:.0%}) cycles on={on['cycles']} off={off['cycles']} ratio={ratio:.3f} "
               f"(bound below 1) regions={on['regions']}")
    return figures, problems


def throttle(on, off, bound):
    problems = []
    loss = on["cycles"] / off["cycles"] - 1.0
    if loss > bound:
        problems.append(f"cycle loss {loss:.1%} above {bound:.0%}")
    figures = (f"cycles on={on['cycles']} off={off['cycles']} loss={loss:+.1%} (bound at most "
               f"{bound:.0%}) flushes on={on['flushes']} off={off['flushes']} regions={on['regions']}")
    return figures, problems


KINDS = {"benefit": benefit, "throttle": throttle}


def main():
    if len(sys.argv) != 7 or sys.argv[2] not in KINDS:
        print(__doc__.strip().splitlines()[2])
        return 2
    name, kind = sys.argv[1], sys.argv[2]
    try:
        bound = float(sys.argv[3])
    except ValueError:
        print(f"FAIL {name}: unparsed bound {sys.argv[3]}")
        return 1
    build = pathlib.Path(sys.argv[4])
    on_name, off_name = sys.argv[5], sys.argv[6]
    try:
        on, off = load(build, on_name), load(build, off_name)
    except RunError as error:
        print(f"FAIL {name}: {error}")
        return 1

    figures, problems = KINDS[kind](on, off, bound)
    problems = check_pair(on, off, on_name, off_name) + problems
    print(f"MEASURE {kind} {figures}")
    if problems:
        print(f"FAIL {name}: " + "; ".join(problems))
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
