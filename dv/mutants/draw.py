#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines of one unit and pick faults
# =============================================================================
"""Append COUNT mutants of UNIT, caught by TEST, to mutants.tsv.

Usage: draw.py UNIT COUNT SEED TEST [CLASS]

Candidate lines are the RTL lines of rtl/<unit>/ that hold an operator from the
fixed list below. shuf, seeded with SEED, orders them; the first COUNT lines
whose class keeps the draw half control and half data are taken, or, with
CLASS (control or data), only lines of that class. The fault of each line is
the first operator of the list found on it. New rows take the numbers after
the highest in the table, so a number that left the table is never reused.
"""

import pathlib
import re
import subprocess
import sys

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=\s*1'b1;", "<= 1'b0;"),
    (r"<=\s*1'b0;", "<= 1'b1;"),
    (r" \+ 1(?![0-9'])", " + 2"),
    (r" - 1(?![0-9'])", " - 2"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"\^", "&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"valid|ready|stall|flush|kill|state|_q\b|head|tail|ptr|cnt|count|hit|busy|full|empty|take|sel")


def candidates(unit):
    rows = []
    for path in sorted(pathlib.Path("rtl", unit).glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or code.lstrip().startswith(("input", "output", "localparam", "parameter", "`")):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    rows.append((str(path), number, text, pattern, replacement))
                    break
    return rows


def main():
    unit, count, seed, test = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    only = sys.argv[5] if len(sys.argv) > 5 else None
    if only not in (None, "control", "data"):
        sys.exit(f"unknown class {only}")
    table = pathlib.Path(__file__).with_name("mutants.tsv")
    rows = candidates(unit)
    keys = "\n".join(str(i) for i in range(len(rows))) + "\n"
    seed_file = pathlib.Path("build", "mutants", "seed")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_text(f"{seed}\n" * 100000)
    order = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input=keys, capture_output=True, text=True, check=True,
    ).stdout.split()

    existing = table.read_text().splitlines() if table.exists() else []
    numbers = [int(line.split("\t")[0][1:]) for line in existing if line and not line.startswith("#")]
    next_id = max(numbers, default=0) + 1
    want_control = {None: (count + 1) // 2, "control": count, "data": 0}[only]
    taken, control, data = [], 0, 0
    for key in order:
        path, number, text, pattern, replacement = rows[int(key)]
        is_control = bool(CONTROL.search(text))
        if is_control and control >= want_control:
            continue
        if not is_control and data >= count - want_control:
            continue
        code, sep, comment = text.partition("//")
        new = re.sub(pattern, replacement, code, count=1) + sep + comment
        taken.append((path, number, "control" if is_control else "data", text.strip(), new.strip()))
        control += is_control
        data += not is_control
        if len(taken) == count:
            break

    with table.open("a") as handle:
        for path, number, kind, old, new in taken:
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
