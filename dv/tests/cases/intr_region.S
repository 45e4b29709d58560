# =============================================================================
# intr_region.S : software interrupts landing inside hammock loops
# =============================================================================

#include "lv_test.h"

# msip is raised with interrupts enabled and no CSR access follows, so
# Spike takes the interrupt at the end of its current batch of 5,000
# instructions, somewhere inside the hammock loop. The testbench must take
# it at the instruction where Spike's log takes it.

#define ARMS    6
#define PASSES  260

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
        li      s6, 0
        li      s8, 0
        li      s9, ARMS
        TEST_CASE(1)

arm:
        li      t0, 1
        sw      t0, 0(s0)
        li      s5, PASSES

# Hammocks on xorshift bits, counted with and without branches
loop:
        XORSHIFT(s2)
        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, else_one
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        srli    a2, a1, 3
        j       join_one
else_one:
        addi    a0, a0, -1
        xor     a2, a2, s2
join_one:
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, join_two
        addi    s3, s3, 1
        add     a3, a3, a2
        slli    a4, a3, 2
join_two:
        addi    s5, s5, -1
        bnez    s5, loop

        addi    s9, s9, -1
        bnez    s9, arm

        CHECKR(s3, s6)
        TEST_CASE(2)
        CHECK(s8, ARMS)
        csrw    mie, zero
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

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
