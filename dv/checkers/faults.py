#!/usr/bin/env python3
# =============================================================================
# faults.py : planted-fault runs of the bound checkers
# =============================================================================
"""Apply each fault of faults.tsv to its own copy of rtl/ and run its test.

A fault is caught only when its test fails and the first error of the run
comes from the action block of the assertion named in its row, with the
message text of the row, which tells instances of one checker apart. A test
that passes, fails by another check, does not build or runs out of time is a
miss. Arguments, when given, select rows by id.
"""

import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "checkers" / "faults.tsv"
WORK = ROOT / "build" / "faults"
WALL_LIMIT = 600
ERROR = re.compile(r"(^|\] )(ERROR|FATAL|%Error|%Fatal)")


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            yield line.split("\t")


def first_error(log):
    for line in log.read_text(errors="replace").splitlines():
        if ERROR.search(line):
            return line.strip()
    return ""


def action_line(checker, assertion):
    """Line of the $error call that follows the assertion's label."""
    text = (ROOT / checker).read_text().splitlines()
    label = re.compile(r"^\s*" + re.escape(assertion) + r"\s*:")
    for number, line in enumerate(text, 1):
        if label.match(line):
            for later in range(number, len(text)):
                if "$error" in text[later]:
                    return later + 1
    return 0


def run_one(ident, checker, assertion, message, path, number, old, new, test):
    work = WORK / ident
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return "GONE", "line no longer holds the old text"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    out = work / "tests"
    command = ["make", "-s", f"RTL_ROOT={work / 'rtl'}", f"TEST_OUT={out}", f"{out}/{test}/result"]
    try:
        subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "wall-clock limit"
    result = out / test / "result"
    log = out / test / "sim.log"
    if not result.exists() or not log.exists():
        return "NOBUILD", "no result"
    if not result.read_text().startswith("FAIL"):
        return "MISSED", "test passed"
    error = first_error(log)
    where = f"{checker}:{action_line(checker, assertion)}:"
    if where in error and message in error:
        return "CAUGHT", error[:160]
    return "OTHER", (error or result.read_text().strip())[:160]


def main():
    chosen = set(sys.argv[1:])
    missed = 0
    for row in rows():
        ident, checker, assertion, message, path, number, old, new, test = row
        if chosen and ident not in chosen:
            continue
        status, detail = run_one(ident, checker, assertion, message, path, number, old, new, test)
        if status != "CAUGHT":
            missed += 1
        print(f"{ident}  {status:8s} {checker} {assertion}  {test}  {detail}", flush=True)
    print(f"checker faults: {missed} not caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
