# =============================================================================
# pred_intr_t3.S : msip raised inside both paths of a type 3 hammock
# =============================================================================

#include "lv_test.h"

# Every body instruction but the last of each path stores to msip. In five
# of sixteen passes one random position stores 1 and the others store 0, and
# in the rest every store writes 0. Under a Spike that samples interrupts
# before every instruction, the interrupt is taken before the next body
# micro-op whenever the raising store lies on the true path. A store on the
# false path must raise nothing. A later store of 0 clears msip, so under
# Spike run in batches few interrupts are left and the program needs the
# stepped Spike.
#
# More than 32 instructions lie between a not-taken guard and its next
# instance. The learner's not-taken watch therefore runs out before it meets
# the guard again, and the candidate is tried as type 3.

#ifndef PASSES
#define PASSES  800
#endif

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(hook_msip)
        li      t0, MIP_MSIP
        csrw    mie, t0
        li      t0, MSTATUS_MIE
        csrs    mstatus, t0
        li      s0, CLINT_MSIP
        li      s2, 0x3c6ef372fe94f82b
        li      s4, 0xa54ff53a5f1d36f1
        li      s3, 0
        li      s5, PASSES
        li      s6, 0
        li      s8, 0
        TEST_CASE(1)

loop:
        XORSHIFT(s2)
        XORSHIFT(s4)

# Store values of this pass, position code 0 to 4 raises msip
        srli    t0, s4, 9
        andi    t0, t0, 15
        add     s9, s9, t0
        xor     a1, a1, s4
        srli    a2, a1, 3
        seqz    a3, t0
        addi    t1, t0, -1
        seqz    a4, t1
        addi    t1, t0, -2
        seqz    a5, t1
        addi    t1, t0, -3
        seqz    a6, t1
        addi    t1, t0, -4
        seqz    a7, t1

# Type 3 guard, taken path placed after the loop
        andi    t0, s2, 1
        add     s6, s6, t0
        bnez    t0, three_taken
        sw      a6, 0(s0)
        sw      a7, 0(s0)
        addi    a0, a0, 7
three_join:
        addi    s5, s5, -1
        bnez    s5, loop

        TEST_CASE(2)
        csrw    mie, zero
        CHECKR(s3, s6)
        beqz    s8, lv_fail
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

three_taken:
        addi    s3, s3, 1
        sw      a3, 0(s0)
        sw      a4, 0(s0)
        sw      a5, 0(s0)
        j       three_join

# Count and clear msip
hook_msip:
        li      t0, CAUSE_INTR | 3
        bne     a0, t0, lv_fail
        li      t0, CLINT_MSIP
        sw      zero, 0(t0)
        ld      t0, FRAME_REG(24)(a3)
        addi    t0, t0, 1
        sd      t0, FRAME_REG(24)(a3)
        mv      a0, a1
        ret
