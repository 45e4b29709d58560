# =============================================================================
# pred_flush.S : long bodies, back-to-back guards and slow body loads
# =============================================================================

#include "lv_test.h"

# Case 1: a type 1 body holds an inner loop of 0 to 15 passes of three
# instructions, so the body runs from 3 to 48 instructions and passes any
# programmed maximum on some instances. A second candidate follows at once,
# so a younger region is in flight when the first one is flushed.
#
# Case 2: twenty guards follow each other, each with a body whose load goes
# to the slow range, so the guards resolve and their regions close while
# body loads still wait, and more guards arrive than there are tags.

#define PASSES_LONG   400
#define PASSES_TAGS   150
#define GUARDS        20

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x14057b7ef767814f
        li      s5, PASSES_LONG
        TEST_CASE(1)

long_loop:
        XORSHIFT(s2)
        andi    t0, s2, 1
        srli    t2, s2, 1
        andi    t2, t2, 15
        beqz    t0, long_join
        addi    a0, a0, 1
        beqz    t2, long_inner_out
long_inner:
        add     a1, a1, a0
        addi    t2, t2, -1
        bnez    t2, long_inner
long_inner_out:
        xor     a2, a2, a1
long_join:
        srli    t0, s2, 5
        andi    t0, t0, 1
        beqz    t0, next_join
        addi    a3, a3, 1
        xor     a4, a4, a3
next_join:
        addi    s5, s5, -1
        bnez    s5, long_loop

# Slow-range words, written before they are read
        TEST_CASE(2)
        li      s4, SLOW_BASE
        li      t2, GUARDS
        mv      t3, s4
1:      sd      t2, 0(t3)
        addi    t3, t3, 64
        addi    t2, t2, -1
        bnez    t2, 1b

        li      s5, PASSES_TAGS
        li      s3, 0
        li      s6, 0
tags_loop:
        XORSHIFT(s2)
        mv      t2, s2
        .set    offset, 0
        .rept GUARDS
        andi    t0, t2, 1
        srli    t2, t2, 1
        add     s6, s6, t0
        beqz    t0, 2f
        ld      a5, offset(s4)
        add     s3, s3, a5
        addi    s3, s3, 1
        sub     s3, s3, a5
2:
        .set    offset, offset + 64
        .endr
        addi    s5, s5, -1
        beqz    s5, tags_done
        j       tags_loop
tags_done:
        CHECKR(s3, s6)

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret
