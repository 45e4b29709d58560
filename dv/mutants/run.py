#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the mutants of mutants.tsv, optionally only those of the units named.

Each mutant is applied to its own copy of rtl/ under build/mutants/<id>/ and
the test named in its row is run against that copy through make with
RTL_ROOT pointing at the copy. A test that fails kills the mutant. A build
error or a wall-clock time-out is reported as such and is never a kill.
A survivor of its drawn test that has a test added for it in added.tsv is run
against that test too. A survivor listed in proofs.tsv counts as proved only when its equivalence
proof passes in the same run. Rows marked as waived in waivers.tsv may survive;
at most two may be waived. With --jobs N, N mutants run at once.
"""

import argparse
import concurrent.futures
import pathlib
import resource
import shutil
import subprocess
import sys
import time

import prove

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
ADDED = ROOT / "dv" / "mutants" / "added.tsv"
WALL_LIMIT = 900


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            yield line.split("\t")


def waived():
    if not WAIVERS.exists():
        return {}
    names = {}
    for line in WAIVERS.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, _, reason = line.partition("\t")
            names[ident] = reason
    return names


def added():
    tests = {}
    if ADDED.exists():
        for line in ADDED.read_text().splitlines():
            if line and not line.startswith("#"):
                ident, test = line.split("\t")[:2]
                tests[ident] = test
    return tests


def run_one(ident, path, number, old, new, test):
    work = ROOT / "build" / "mutants" / ident / test
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return "GONE", "line no longer holds the drawn text"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    out = work / "tests"
    command = ["make", "-s", f"RTL_ROOT={work / 'rtl'}", f"TEST_OUT={out}", f"{out}/{test}/result"]
    try:
        subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "wall-clock limit, not a kill"
    result = out / test / "result"
    if not result.exists():
        return "NOBUILD", "no result (build error), not a kill"
    verdict = result.read_text().split(None, 1)

    # The make rules end a hung simulation with timeout(1), whose status is 124
    if len(verdict) > 1 and "exit status 124" in verdict[1]:
        return "TIMEOUT", "wall-clock limit of the test rule, not a kill"
    if verdict and verdict[0] == "FAIL":
        return "KILLED", verdict[1].strip() if len(verdict) > 1 else ""
    return "SURVIVED", ""


def evaluate(row, waivers, proofs, extra):
    ident, unit, path, number, kind, old, new, test = row
    status, detail = run_one(ident, path, number, old, new, test)
    if status == "SURVIVED" and ident in extra:
        status, detail = run_one(ident, path, number, old, new, extra[ident])
        detail = f"survives {test}, added test {extra[ident]}: {status.lower()} {detail}".strip()
    if status == "SURVIVED" and ident in waivers:
        status, detail = "WAIVED", waivers[ident]
    elif status == "SURVIVED" and ident in proofs:
        passed, detail = prove.prove(ident, row, proofs[ident])
        status = "PROVED" if passed else "UNPROVED"
    return f"{ident}  {unit:7s} {kind:7s} {status:8s} {test}  {detail}", status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    units = set(args.units)
    waivers = waived()
    proofs = prove.proof_rows()
    extra = added()
    start = time.time()
    chosen = [row for row in rows() if not units or row[1] in units]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda row: evaluate(row, waivers, proofs, extra), chosen))
    bad = 0
    for line, status in results:
        if status not in ("KILLED", "PROVED", "WAIVED"):
            bad += 1
        print(line)
    if len(waivers) > 2:
        print("more than two waivers")
        bad += 1
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {len(chosen)} run, {bad} not killed, wall {time.time() - start:.0f} s, "
          f"CPU {usage.ru_utime + usage.ru_stime:.0f} s with {args.jobs} jobs")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
