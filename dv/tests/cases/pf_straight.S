# =============================================================================
# pf_straight.S : cold straight-line code under long fills
# =============================================================================

#include "lv_test.h"

# PF_LINES lines of 32-bit instructions, run once from a cold cache. Every
# 64-byte line holds eight pairs that count in t0 and sum the count in t1.
#define PF_LINES  256
#define PF_PAIRS  (PF_LINES * 8)

        .text
        .globl  test_main
test_main:
        li      t0, 0
        li      t1, 0
        TEST_CASE(1)
        j       pf_first

        .balign 64
        .globl  pf_first
pf_first:
        .rept   PF_PAIRS
        FULL(addi  t0, t0, 1)
        FULL(add   t1, t1, t0)
        .endr
        .globl  pf_last
pf_last:
        CHECK(t0, PF_PAIRS)
        CHECK(t1, PF_PAIRS * (PF_PAIRS + 1) / 2)
        li      a0, 0
        ret
