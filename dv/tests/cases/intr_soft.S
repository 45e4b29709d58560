# =============================================================================
# intr_soft.S : software interrupts through msip and delegated SSIP
# =============================================================================

#include "lv_test.h"

# The msip store is made with MIE clear and the interrupt is enabled by a
# CSR write, so it is taken exactly after that write. Spike checks for
# interrupts only after a CSR access, a trap or the end of its step batch.

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(hook_intr)
        li      t0, MIP_MSIP
        csrw    mie, t0
        li      s0, CLINT_MSIP
        li      s5, MSTATUS_MIE

# Interrupt at two places inside a loop
        TEST_CASE(1)
        li      s1, 0
        li      s2, 0
        li      a0, 0
1:      csrc    mstatus, s5
        andi    t0, s1, 1
        li      t1, 1
        sw      t1, 0(s0)
        beqz    t0, 2f
        addi    a0, a0, 1
        csrs    mstatus, s5
after_odd:
        addi    a0, a0, 2
        j       3f
2:      addi    a0, a0, 3
        addi    a0, a0, 4
        csrs    mstatus, s5
after_even:
        addi    a0, a0, 5
3:      addi    s1, s1, 1
        li      t2, 20
        bne     s1, t2, 1b
        CHECK(s2, 20)
        CHECK(a0, 150)
        la      t0, after_even
        ld      t1, epc_even
        CHECKR(t0, t1)
        la      t0, after_odd
        ld      t1, epc_odd
        CHECKR(t0, t1)
        csrc    mstatus, s5

# Interrupt inside a nested loop with calls
        TEST_CASE(2)
        li      s2, 0
        li      s3, 4
4:      li      s4, 3
5:      li      t1, 1
        sw      t1, 0(s0)
        call    leaf
        csrs    mstatus, s5
        csrc    mstatus, s5
        addi    s4, s4, -1
        bnez    s4, 5b
        addi    s3, s3, -1
        bnez    s3, 4b
        CHECK(s2, 12)

# Supervisor software interrupt delegated to S mode
        TEST_CASE(3)
        csrw    mie, zero
        li      t0, MIP_SSIP
        csrw    mideleg, t0
        csrw    sie, t0
        la      t0, s_handler
        csrw    stvec, t0
        li      s6, 0
        la      t0, 6f
        sd      t0, resume_pc, t1
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        li      t0, MSTATUS_MPP_S
        csrs    mstatus, t0
        li      t0, MSTATUS_SIE
        csrs    mstatus, t0
        li      t0, MIP_SSIP
        csrs    mip, t0
        la      t0, super_code
        csrw    mepc, t0
        mret
6:      CHECK(s6, 3)
        csrw    mideleg, zero
        csrw    sie, zero

        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

leaf:
        addi    t2, t2, 1
        ret

# S mode takes the pending SSIP at once, raises it again itself, and then
# drops to U mode where it is taken once more
super_code:
        li      t0, MIP_SSIP
        csrs    sip, t0
        li      t0, MSTATUS_SPP
        csrc    sstatus, t0
        la      t0, user_code
        csrw    sepc, t0
        li      t0, MSTATUS_SIE
        csrc    sstatus, t0
        li      t0, MIP_SSIP
        csrs    sip, t0
        sret

user_code:
        nop
        ecall

# S-mode handler for SSIP
        .balign 4
s_handler:
        addi    s6, s6, 1
        li      t3, MIP_SSIP
        csrc    sip, t3
        sret

# =============================================================================
# M-mode hook
# =============================================================================

# MSIP clears msip and records the epc. An ECALL from U returns to M mode.
hook_intr:
        bgez    a0, 1f
        li      t0, CLINT_MSIP
        sw      zero, 0(t0)
        ld      t0, FRAME_REG(18)(a3)
        addi    t0, t0, 1
        sd      t0, FRAME_REG(18)(a3)
        ld      t0, FRAME_REG(9)(a3)
        andi    t0, t0, 1
        la      t1, epc_even
        slli    t0, t0, 3
        add     t1, t1, t0
        sd      a1, 0(t1)
        mv      a0, a1
        ret
1:      li      t0, CAUSE_ECALL_U
        bne     a0, t0, 2f
        li      t0, MSTATUS_MPP
        csrs    mstatus, t0
        ld      a0, resume_pc
        ret
2:      j       lv_fail

        .data
        .balign 8
resume_pc:
        .dword  0
epc_even:
        .dword  0
epc_odd:
        .dword  0
