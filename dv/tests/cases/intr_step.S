# =============================================================================
# intr_step.S : software interrupts raised inside hammock arms
# =============================================================================

#include "lv_test.h"

# One arm of the first hammock raises msip with a store. Spike stepped one
# instruction at a time takes the interrupt before the next instruction,
# which lies inside the same arm. Spike run in batches takes it at the end
# of the batch instead, so the program passes either way. The second
# hammock ends its first arm in a conditional branch to the join, which
# falls into the other arm when s2 is negative.

#define PASSES  3000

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
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s8, 0
        li      s5, PASSES
        TEST_CASE(1)

loop:
        XORSHIFT(s2)
        andi    t0, s2, 7
        bnez    t0, else_one
        li      t1, 1
        sw      t1, 0(s0)
        addi    s3, s3, 1
        addi    a0, a0, 3
        j       join_one
else_one:
        addi    a0, a0, -1
        xor     a2, a2, s2
join_one:
        andi    t0, s2, 24
        bnez    t0, else_two
        addi    a3, a3, 1
        bgez    s2, join_two
else_two:
        addi    a4, a4, 1
        xor     a5, a5, s2
join_two:
        addi    s5, s5, -1
        bnez    s5, loop

        TEST_CASE(2)
        beqz    s3, lv_fail
        beqz    s8, lv_fail
        csrw    mie, zero
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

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
