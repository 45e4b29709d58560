# =============================================================================
# trap_deleg.S : exceptions delegated to S mode and SRET returns
# =============================================================================

#include "lv_test.h"

#define DELEGATED  ((1 << CAUSE_ILLEGAL) | (1 << CAUSE_BREAKPOINT) | \
                    (1 << CAUSE_LOAD_MISALIGNED) | (1 << CAUSE_ECALL_U))

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        la      t0, s_handler
        csrw    stvec, t0
        li      t0, DELEGATED
        csrw    medeleg, t0
        SET_HOOK(hook_to_m)

# Delegation never applies to traps taken in M mode
        TEST_CASE(1)
        ebreak
        CHECK(s3, 1)
        CHECK(s2, 0)

# S mode handles its own breakpoint and illegal instruction
        TEST_CASE(2)
        la      t0, 1f
        sd      t0, resume_pc, t1
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        li      t0, MSTATUS_MPP_S
        csrs    mstatus, t0
        la      t0, super_code
        csrw    mepc, t0
        mret
1:      CHECK(s3, 2)
        CHECK(s2, 5)
        CHECK(s4, 0x88)
        ld      t0, s_last_cause
        CHECK(t0, CAUSE_LOAD_MISALIGNED)
        ld      t0, m_last_cause
        CHECK(t0, CAUSE_STORE_MISALIGNED)

# Interrupt and exception state after delegation
        TEST_CASE(3)
        csrr    t0, scause
        CHECK(t0, CAUSE_LOAD_MISALIGNED)
        csrr    t0, mcause
        CHECK(t0, CAUSE_STORE_MISALIGNED)

        csrw    medeleg, zero
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# =============================================================================
# Lower-privilege code
# =============================================================================

super_code:
        ebreak
        .4byte  0xffffffff
        li      t0, MSTATUS_SPP
        csrc    sstatus, t0
        la      t0, user_code
        csrw    sepc, t0
        sret

# The misaligned store is not delegated and ends the visit in M mode
user_code:
        ecall
        mret
        la      t0, buffer
        ld      a0, 1(t0)
        li      s4, 0x88
        sd      a0, 1(t0)
        j       lv_fail

# =============================================================================
# Handlers
# =============================================================================

# S-mode handler: count, record and step over the instruction
        .balign 4
s_handler:
        addi    s2, s2, 1
        csrr    t0, scause
        sd      t0, s_last_cause, t1
        csrr    t0, sepc
        lhu     t1, 0(t0)
        andi    t1, t1, 3
        addi    t0, t0, 2
        li      t2, 3
        bne     t1, t2, 1f
        addi    t0, t0, 2
1:      csrw    sepc, t0
        sret

# M-mode hook: a trap from S or U mode returns to M mode at resume_pc, a
# trap from M mode is stepped over
hook_to_m:
        sd      a0, m_last_cause, t0
        ld      t0, FRAME_REG(19)(a3)
        addi    t0, t0, 1
        sd      t0, FRAME_REG(19)(a3)
        csrr    t0, mstatus
        li      t1, MSTATUS_MPP
        and     t2, t0, t1
        beq     t2, t1, 2f
        csrs    mstatus, t1
        ld      a0, resume_pc
        ret
2:      j       lv_hook_record

        .data
        .balign 8
resume_pc:
        .dword  0
s_last_cause:
        .dword  0
m_last_cause:
        .dword  0

        .bss
        .balign 64
buffer:
        .skip   64
