#!/usr/bin/env python3
# =============================================================================
# coverage.py : verdict of the coverage runs
# =============================================================================
"""Check that every coverage run ran to its end, merge the coverage files and
hold the merged figures and the cover points to their goals.

A run fails the target when its result is missing, when it failed and is not
listed in the known issues, when its coverage file is missing, and, for a
top-level run, when its log lacks the COVER line that the testbench prints at
the end of a program. A listed run that failed still counts, because it ran
its program to the end.
"""

import argparse
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent


def load_known(path):
    known = set()
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            known.add(line.split()[0])
    return known


def check_runs(runs, names, known, need_cover):
    errors = []
    data = []
    logs = []
    for name in names:
        folder = runs / name
        result = folder / "result"
        verdict = result.read_text().strip() if result.is_file() else ""
        if not verdict:
            errors.append(f"{name}: no result")
        elif not verdict.startswith("PASS") and name not in known:
            errors.append(verdict)
        dat = folder / "coverage.dat"
        if not dat.is_file() or dat.stat().st_size == 0:
            errors.append(f"{name}: no coverage file")
        else:
            data.append(str(dat))
        if need_cover:
            log = folder / "vl.log"
            text = log.read_text(errors="replace") if log.is_file() else ""
            if "\nCOVER " not in "\n" + text:
                errors.append(f"{name}: no COVER line, the run did not reach the end of its program")
            logs.append(str(log))
    return errors, data, logs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--min-line", default="90")
    parser.add_argument("--min-branch", default="90")
    parser.add_argument("--top", nargs="*", default=[])
    parser.add_argument("--unit", nargs="*", default=[])
    args = parser.parse_args()

    runs = pathlib.Path(args.runs)
    out = pathlib.Path(args.out)
    known = load_known(args.known)
    if not args.top:
        print("coverage: FAIL no top-level run named")
        return 1

    top_errors, top_data, logs = check_runs(runs, args.top, known, True)
    unit_errors, unit_data, _ = check_runs(runs, args.unit, known, False)
    errors = top_errors + unit_errors
    for error in errors:
        print(f"FAIL   {error}")
    print(f"coverage: {len(args.top)} top-level and {len(args.unit)} unit runs")

    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    status = subprocess.run(["verilator_coverage", "--write", str(merged)] + top_data + unit_data)
    if status.returncode != 0 or not merged.is_file():
        print("coverage: FAIL verilator_coverage could not merge the coverage files")
        return 1

    figures = subprocess.run([sys.executable, str(HERE / "cov_report.py"), "--root", args.root,
                              "--exclude", str(HERE / "exclusions.tsv"), "--min-line", args.min_line,
                              "--min-branch", args.min_branch, "--report", str(out / "report.txt"),
                              str(merged)])
    points = subprocess.run([sys.executable, str(HERE / "cover_points.py"), "--goals",
                             str(HERE / "cover_points.txt"), "--plan",
                             str(pathlib.Path(args.root) / "doc" / "testplan.rst"), "--known",
                             str(pathlib.Path(args.root) / "dv" / "known_issues.txt")] + logs)
    passed = not errors and figures.returncode == 0 and points.returncode == 0
    print(f"coverage: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
