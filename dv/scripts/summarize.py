#!/usr/bin/env python3
# =============================================================================
# summarize.py : collect test results against the known-issue list
# =============================================================================
"""Print one line per test and the closing count.

Every test named on the command line must have left build/tests/<name>/result
whose first word is PASS or FAIL. A missing or unreadable result is a failure.
A failure of a test listed in dv/known_issues.txt is reported as a known issue
and does not count as failed; a listed test that passes is reported so that the
list can be trimmed.

With --total FILE, the time file of the whole run (written like a test's, with
the CPU time of every process of the run) gives the run's CPU time as well, and
the other time files beside it (NAME.time) that of each check. An unreadable
FILE is a failure.
"""

import pathlib
import sys

from test_times import read_time


def load_known(path):
    known = {}
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    args = sys.argv[1:]
    total = None
    if args[:1] == ["--total"]:
        total = pathlib.Path(args[1])
        args = args[2:]
    build = pathlib.Path(args[0])
    known = load_known(args[1])
    names = args[2:]
    passed = failed = expected = 0
    timed = 0
    cpu = 0.0

    for name in names:
        result = build / name / "result"
        try:
            words = result.read_text().split(None, 1)
            verdict = words[0] if words else "FAIL"
            detail = words[1].strip() if len(words) > 1 else ""
            if detail.startswith(name):
                detail = detail[len(name):].lstrip(": ")
        except OSError:
            verdict, detail = "FAIL", "no result file"
        if verdict not in ("PASS", "FAIL"):
            verdict, detail = "FAIL", "unparsed result: " + verdict
        try:
            cpu += read_time(build / name / "time")[1]
            timed += 1
        except (OSError, ValueError, IndexError):
            pass

        if verdict == "PASS":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS   {name}{note}")
        elif name in known:
            expected += 1
            print(f"KNOWN  {name}: {detail}  [known issue: {known[name]}]")
        else:
            failed += 1
            print(f"FAIL   {name}: {detail}")

    print(f"CPU time of the {timed} timed runs: {cpu:.0f} s")
    if total:
        for path in sorted(total.parent.glob("*.time")):
            try:
                print(f"CPU time of {path.stem}: {read_time(path)[1]:.0f} s")
            except (OSError, ValueError, IndexError):
                print(f"CPU time of {path.stem}: unreadable {path}")
        try:
            run_cpu = read_time(total)[1]
            print(f"CPU time of the whole run: {run_cpu:.0f} s ({run_cpu / 60:.1f} min)")
        except (OSError, ValueError, IndexError) as error:
            failed += 1
            print(f"FAIL   CPU time of the whole run: {total}: {error}")
    print(f"known issues failing: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not names else 0


if __name__ == "__main__":
    sys.exit(main())
