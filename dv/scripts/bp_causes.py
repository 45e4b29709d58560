#!/usr/bin/env python3
# =============================================================================
# bp_causes.py : direction mispredictions by branch and by cause
# =============================================================================
"""Sort the conditional-branch mispredictions of a probed run by branch and cause.

Usage: bp_causes.py SIM_LOG WARMUP [TAGE_NUM]

Reads the PROBE_BP lines of dv/scripts/bp_probe.sv, one for each trained block,
and counts the conditional slots whose fetched direction differs from the
retired one, for blocks trained after WARMUP true-path instructions had
retired, which is the window of the measured figure. Each such slot is given
the first cause below that applies.

  p1 kept       the block kept its p1 direction and the final one was right
  training      an older instance of the same branch that resolved the same
                way read the same table entry and was trained only after this
                one's p2 cycle
  loop          the loop predictor gave the direction
  warm-up       no tagged component hit, or the provider was a new entry
                (weak counter, useful bit clear)
  history       the provider was the longest component in use
  aliasing      any other provider that was wrong
"""

import collections
import re
import sys

META_BIM_W = 12
META_CTR_W = 4
TAGE_MAX = 8
TAGE_IDX_W = 10
TAGE_TAG_W = 12
META_TIDX_LO = META_BIM_W + META_CTR_W
META_TTAG_LO = META_TIDX_LO + TAGE_MAX * TAGE_IDX_W
META_SLOT_LO = META_TTAG_LO + TAGE_MAX * TAGE_TAG_W
SLOT_META_W = 32
SLOT_W = 9

CAUSES = ["p1 kept", "training", "loop", "warm-up", "history", "aliasing"]

LINE = re.compile(
    r"PROBE_BP (\d+) ret=(\d+) p2=(\d+) pc=([0-9a-f]+) slot=([0-9a-f]+) cond=([01]+) taken=([01]+) "
    r"used=([01]+) final=([01]+) kept=(\d) meta=([0-9a-f]+)")


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    log, warmup = sys.argv[1], int(sys.argv[2])
    tage_num = int(sys.argv[3]) if len(sys.argv) > 3 else TAGE_MAX

    # Earlier instances of each table entry: (training cycle, outcome)
    history = collections.defaultdict(list)
    per_branch = collections.defaultdict(lambda: collections.Counter())
    totals = collections.Counter()
    branches = 0
    missed = 0

    with open(log) as handle:
        for text in handle:
            match = LINE.search(text)
            if not match:
                continue
            train, retired, p2 = (int(match.group(n)) for n in (1, 2, 3))
            pc, slots = int(match.group(4), 16), int(match.group(5), 16)
            cond = [int(match.group(6)[1 - k]) for k in range(2)]
            taken = [int(match.group(7)[1 - k]) for k in range(2)]
            used = [int(match.group(8)[1 - k]) for k in range(2)]
            final = [int(match.group(9)[1 - k]) for k in range(2)]
            kept = match.group(10) == "1"
            meta = int(match.group(11), 16)

            for k in range(2):
                if not cond[k]:
                    continue
                desc = bits(slots, k * SLOT_W, SLOT_W)
                branch_pc = pc + 2 * bits(desc, 4, 4)
                field = bits(meta, META_SLOT_LO + k * SLOT_META_W, SLOT_META_W)
                prov = bits(field, 0, 4)
                ctr = bits(field, 4, 3)
                useful = bits(field, 8, TAGE_MAX)
                loop_use = bits(field, 17, 1)
                if loop_use:
                    key = ("loop", branch_pc)
                elif prov:
                    key = ("tage", prov, bits(meta, META_TIDX_LO + (prov - 1) * TAGE_IDX_W, TAGE_IDX_W),
                           bits(meta, META_TTAG_LO + (prov - 1) * TAGE_TAG_W, TAGE_TAG_W))
                else:
                    key = ("bim", bits(meta, 0, META_BIM_W), k)

                counted = retired >= warmup
                if counted:
                    branches += 1
                    per_branch[branch_pc]["branches"] += 1
                if counted and used[k] != taken[k]:
                    missed += 1
                    if kept and final[k] == taken[k]:
                        cause = "p1 kept"
                    elif any(when > p2 and outcome == taken[k] for when, outcome in history[key][-4:]):
                        cause = "training"
                    elif loop_use:
                        cause = "loop"
                    elif prov == 0 or (ctr in (0, 7) and not bits(useful, prov - 1, 1)):
                        cause = "warm-up"
                    elif prov == tage_num:
                        cause = "history"
                    else:
                        cause = "aliasing"
                    per_branch[branch_pc]["missed"] += 1
                    per_branch[branch_pc][cause] += 1
                    totals[cause] += 1
                history[key].append((train, taken[k]))

    print(f"window after {warmup} instructions: {branches} conditional branches, {missed} mispredicted, "
          f"{1000.0 * missed / max(branches, 1):.1f} per thousand")
    print("branch              branches  missed  " + "  ".join(f"{c:>9}" for c in CAUSES))
    for branch_pc in sorted(per_branch):
        row = per_branch[branch_pc]
        if row["missed"] == 0:
            continue
        print(f"{branch_pc:016x}  {row['branches']:8d}  {row['missed']:6d}  " +
              "  ".join(f"{row[c]:9d}" for c in CAUSES))
    print("all               " + f"{branches:8d}  {missed:6d}  " +
          "  ".join(f"{totals[c]:9d}" for c in CAUSES))
    return 0


if __name__ == "__main__":
    sys.exit(main())
