#!/usr/bin/env python3
# =============================================================================
# prove.py : prove surviving mutants equivalent with eqy
# =============================================================================
"""Prove the mutants of proofs.tsv, or those named, equivalent to the RTL.

Gold is a copy of rtl/, gate the same copy with the mutant's line replaced,
both under build/mutants/<id>/proof/. The module of each row and the files it
lists are read in full, and the files listed as boxes are read as black boxes,
which are identical on both sides. Registers listed as free are left unmatched,
so the induction of the sat strategy proves them over the depth of the row
instead of requiring them to be equal in every cycle, and only the names of the
match column are matched then. A proof passes only when eqy exits 0
and leaves its PASS file and no other verdict.
"""

import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs.tsv"
WALL_LIMIT = 1200


def table_rows():
    rows = {}
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            fields = line.split("\t")
            rows[fields[0]] = fields
    return rows


def proof_rows():
    rows = {}
    if not PROOFS.exists():
        return rows
    for line in PROOFS.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, top, full, boxes, free, match, depth, _reason = line.split("\t")
            rows[ident] = (top, full.split(), words(boxes), words(free), words(match), int(depth))
    return rows


def words(field):
    return [] if field == "-" else field.split()


def read_script(copy, full, boxes, top):
    include = copy / "rtl" / "include"
    lines = []
    for name in boxes:
        lines.append(f"read_verilog -sv -lib -I{include} {copy / name}")
    for name in full:
        lines.append(f"read_verilog -sv -I{include} {copy / name}")
    lines.append(f"prep -top {top}")
    lines.append("async2sync")
    return "\n".join(lines)


def prove(ident, row, proof):
    _, _, path, number, _, old, new, _ = row
    top, full, boxes, free, match, depth = proof
    work = ROOT / "build" / "mutants" / ident / "proof"
    shutil.rmtree(work, ignore_errors=True)
    gold = work / "gold"
    gate = work / "gate"
    shutil.copytree(ROOT / "rtl", gold / "rtl")
    shutil.copytree(ROOT / "rtl", gate / "rtl")

    # Mutated line
    target = gate / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return False, "line no longer holds the drawn text"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    # Only the names of the match column are matched then, the free ones
    # excepted. Every fragment goes into one partition, which saves a run of
    # the solver for each register.
    unmatched = "nodefault\n" + "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in free)
    unmatched += "".join(f"gold-match {pattern}\n" for pattern in match)
    config = work / f"{ident}.eqy"
    config.write_text(
        "[gold]\n" + read_script(gold, full, boxes, top) + "\n\n"
        "[gate]\n" + read_script(gate, full, boxes, top) + "\n\n"
        + (f"[match {top}]\n{unmatched}\n" if free else "") +
        f"[collect {top}]\ngroup *\n\n"
        "[strategy sat]\n"
        "use sat\n"
        f"depth {depth}\n"
    )
    try:
        done = subprocess.run(
            ["eqy", "-f", "-j", "2", "-d", str(work / "run"), str(config)],
            cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT,
        )
    except FileNotFoundError:
        return False, "eqy not found"
    except subprocess.TimeoutExpired:
        return False, "wall-clock limit, no answer"
    (work / "eqy.log").write_text(done.stdout + done.stderr)
    # eqy leaves an empty file named after its verdict
    verdict = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR") if (work / "run" / name).exists()]
    if done.returncode == 0 and verdict == ["PASS"]:
        return True, f"eqy PASS ({top}, depth {depth})"
    return False, f"eqy exit {done.returncode}, verdict {' '.join(verdict) or 'missing'}"


def main():
    rows = table_rows()
    proofs = proof_rows()
    names = sys.argv[1:] or sorted(proofs)
    bad = 0
    for ident in names:
        if ident not in proofs or ident not in rows:
            print(f"{ident}  FAILED   not in proofs.tsv and mutants.tsv")
            bad += 1
            continue
        passed, detail = prove(ident, rows[ident], proofs[ident])
        bad += not passed
        print(f"{ident}  {'PROVED' if passed else 'FAILED':8s} {detail}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
