#!/usr/bin/env python3
# =============================================================================
# pred_measure.py : predication benefit and throttle protection
# =============================================================================
"""Compare kernel runs with predication enabled and disabled.

Usage: pred_measure.py TEST_OUT BENEFIT_ON BENEFIT_OFF THROTTLE_ON THROTTLE_OFF

Each run must have passed its Spike comparison. The enabled runs must have
opened at least one region and the disabled runs none, because otherwise the
control register did not take effect and the comparison means nothing.
"""

import pathlib
import re
import sys

FLUSH_REDUCTION_MIN = 0.40
THROTTLE_LOSS_MAX   = 0.03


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


def main():
    if len(sys.argv) != 6:
        print(__doc__.strip().splitlines()[2])
        return 2
    build = pathlib.Path(sys.argv[1])
    names = sys.argv[2:]
    try:
        benefit_on, benefit_off, throttle_on, throttle_off = (load(build, name) for name in names)
    except RunError as error:
        print(f"MEASURE FAIL {error}")
        return 1

    failed = False

    # Benefit
    reduction = 1.0 - benefit_on["flushes"] / benefit_off["flushes"] if benefit_off["flushes"] else 0.0
    ratio = benefit_on["cycles"] / benefit_off["cycles"]
    problems = check_pair(benefit_on, benefit_off, names[0], names[1])
    if reduction < FLUSH_REDUCTION_MIN:
        problems.append(f"flush reduction {reduction:.1%} below {FLUSH_REDUCTION_MIN:.0%}")
    if ratio >= 1.0:
        problems.append(f"cycle ratio {ratio:.3f} not below 1")
    print(f"MEASURE benefit flushes on={benefit_on['flushes']} off={benefit_off['flushes']} "
          f"reduction={reduction:.1%} (target {FLUSH_REDUCTION_MIN:.0%}) cycles on={benefit_on['cycles']} "
          f"off={benefit_off['cycles']} ratio={ratio:.3f} (target below 1) regions={benefit_on['regions']}")
    print("MEASURE benefit " + ("PASS" if not problems else "FAIL: " + "; ".join(problems)))
    failed = failed or bool(problems)

    # Throttle protection
    loss = throttle_on["cycles"] / throttle_off["cycles"] - 1.0
    problems = check_pair(throttle_on, throttle_off, names[2], names[3])
    if loss > THROTTLE_LOSS_MAX:
        problems.append(f"cycle loss {loss:.1%} above {THROTTLE_LOSS_MAX:.0%}")
    print(f"MEASURE throttle cycles on={throttle_on['cycles']} off={throttle_off['cycles']} "
          f"loss={loss:+.1%} (target at most {THROTTLE_LOSS_MAX:.0%}) flushes on={throttle_on['flushes']} "
          f"off={throttle_off['flushes']} regions={throttle_on['regions']}")
    print("MEASURE throttle " + ("PASS" if not problems else "FAIL: " + "; ".join(problems)))
    failed = failed or bool(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
