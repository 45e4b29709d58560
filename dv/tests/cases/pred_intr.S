# =============================================================================
# pred_intr.S : software interrupts landing inside candidates of each type
# =============================================================================

#include "lv_test.h"

# msip is raised again on every pass and never followed by a CSR access, so
# each interrupt is taken at the end of Spike's batch of 5,000 instructions
# counted from the previous trap. The pass length changes with the random
# bits, so the interrupts land at many places inside the regions below. The
# testbench must take each one where Spike's log takes it.

#define INTERRUPTS  40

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
        li      s2, 0x510e527fade682d1
        li      s3, 0
        li      s6, 0
        li      s8, 0
        li      s9, INTERRUPTS
        li      s10, 1
        TEST_CASE(1)

loop:
        sw      s10, 0(s0)
        XORSHIFT(s2)

# Type 1
        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, one_join
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        srli    a2, a1, 3
        add     a3, a3, a2
one_join:

# Type 2
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, two_else
        addi    s3, s3, 1
        slli    a4, a0, 2
        xor     a5, a5, a4
        j       two_join
two_else:
        addi    a4, a4, -1
        or      a5, a5, a2
        srli    a3, a3, 1
two_join:

# Type 3
        srli    t0, s2, 2
        andi    t0, t0, 1
        add     s6, s6, t0
        bnez    t0, three_taken
        addi    a0, a0, 7
        xor     a1, a1, a5
three_join:

# Backward
        srli    t2, s2, 3
back_head:
        addi    a2, a2, 1
        xor     a3, a3, t2
        srli    t2, t2, 1
        andi    t0, t2, 1
        bnez    t0, back_head

        blt     s8, s9, loop

        CHECKR(s3, s6)
        csrw    mie, zero
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

three_taken:
        addi    s3, s3, 1
        sub     a1, a1, a0
        slli    a4, a4, 1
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
