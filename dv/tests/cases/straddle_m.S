# =============================================================================
# straddle_m.S : misaligned and straddling instructions in M mode
# =============================================================================

#include "lv_test.h"

        .macro  CADDS count
        .rept   \count
        c.addi  s1, 1
        .endr
        .endm

        .text
        .globl  test_main
test_main:
        li      s1, 0
        TEST_CASE(1)
        j       site_block

# 32-bit instruction at the last halfword of a block, in one line
        .balign 64
site_block:
        CADDS   15
        FULL(addi  s1, s1, 100)
        CADDS   3
        j       site_line

# Block entered at line offset 34, straddle across the line inside the block
        PAD_BEFORE(64, 30)
site_line:
        CADDS   14
        FULL(addi  s1, s1, 200)
        j       site_both

# Block and line end together
        PAD_BEFORE(64, 32)
site_both:
        CADDS   15
        FULL(addi  s1, s1, 300)
        FULL(addi  s1, s1, 1)
        j       site_page

# Block, line and page end together
        PAD_BEFORE(4096, 32)
site_page:
        CADDS   15
        FULL(addi  s1, s1, 400)
        CADDS   2
        j       site_short

# Block cut short by the page end
        PAD_BEFORE(4096, 16)
site_short:
        CADDS   7
        FULL(addi  s1, s1, 500)
        j       site_run

# Run of 32-bit instructions at odd halfwords over several blocks
        .balign 64
site_run:
        c.addi  s1, 1
        .rept   24
        FULL(addi  s1, s1, 2)
        .endr
        TEST_CASE(2)
        li      t0, 1621
        bne     s1, t0, lv_fail
        j       site_target_line

# Taken branch to a straddling instruction at a line end
site_target_line:
        li      t0, 1
        FULL(bnez  t0, target_line)
        j       lv_fail
        PAD_BEFORE(64, 2)
target_line:
        FULL(addi  s1, s1, 700)
        j       site_target_page

# Indirect jump to a straddling instruction at a page end
site_target_page:
        la      t1, target_page
        jr      t1
        PAD_BEFORE(4096, 2)
target_page:
        FULL(addi  s1, s1, 800)
        j       site_branch

# Straddling jump at a block end, straddling loop branch at a line end
        .balign 64
site_branch:
        CADDS   15
        FULL(jal   zero, 1f)
        j       lv_fail
1:      li      t2, 3
        j       2f
        PAD_BEFORE(64, 6)
2:      c.addi  s1, 5
        c.addi  t2, -1
        FULL(bnez  t2, 2b)

        TEST_CASE(3)
        li      t0, 3151
        bne     s1, t0, lv_fail
        li      a0, 0
        ret
