# =============================================================================
# trap_basic.S : exceptions in M, S and U mode, MRET and SRET
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(lv_hook_record)

# Environment call and breakpoints from M mode
        TEST_CASE(1)
        ecall
        CHECK_TRAPS(1)
        CHECK_CAUSE(CAUSE_ECALL_M)
        ebreak
        CHECK_TRAPS(2)
        CHECK_CAUSE(CAUSE_BREAKPOINT)
        la      t0, 1f
1:      c.ebreak
        CHECK_TRAPS(3)
        CHECK_CAUSE(CAUSE_BREAKPOINT)
        ld      t1, lv_last_epc
        CHECKR(t0, t1)

# Illegal encodings, with the instruction word in mtval
        TEST_CASE(2)
        .2byte  0x0000
        CHECK_TRAPS(4)
        CHECK_CAUSE(CAUSE_ILLEGAL)
        CHECK_TVAL(0)
        .4byte  0xffffffff
        CHECK_TRAPS(5)
        CHECK_CAUSE(CAUSE_ILLEGAL)
        CHECK_TVAL(0xffffffff)
        csrw    mhartid, zero
        CHECK_TRAPS(6)
        CHECK_CAUSE(CAUSE_ILLEGAL)
        .insn   r 0x33, 0, 0x7f, a0, a1, a2
        CHECK_TRAPS(7)
        CHECK_CAUSE(CAUSE_ILLEGAL)

# Misaligned data accesses
        TEST_CASE(3)
        la      s0, buffer
        ld      a0, 3(s0)
        CHECK_TRAPS(8)
        CHECK_CAUSE(CAUSE_LOAD_MISALIGNED)
        addi    t0, s0, 3
        CHECK_TVAL_REG(t0)
        sw      a0, 2(s0)
        CHECK_TRAPS(9)
        CHECK_CAUSE(CAUSE_STORE_MISALIGNED)
        lh      a0, 1(s0)
        CHECK_TRAPS(10)
        CHECK_CAUSE(CAUSE_LOAD_MISALIGNED)
        amoadd.w a0, a1, (t0)
        CHECK_TRAPS(11)
        CHECK_CAUSE(CAUSE_STORE_MISALIGNED)

# Load and store access faults outside memory
        TEST_CASE(4)
        li      t0, NO_MEMORY
        ld      a0, 0(t0)
        CHECK_TRAPS(12)
        CHECK_CAUSE(CAUSE_LOAD_ACCESS)
        CHECK_TVAL(NO_MEMORY)
        sd      a0, 8(t0)
        CHECK_TRAPS(13)
        CHECK_CAUSE(CAUSE_STORE_ACCESS)

# MRET to U mode, ECALL back
        TEST_CASE(5)
        SET_HOOK(hook_resume)
        la      t0, 2f
        sd      t0, resume_pc, t1
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user_code
        csrw    mepc, t0
        mret
2:      CHECK_TRAPS(14)
        CHECK_CAUSE(CAUSE_ECALL_U)
        CHECK(s1, 0x55)

# Privileged instructions trap in U mode
        TEST_CASE(6)
        la      t0, 3f
        sd      t0, resume_pc, t1
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user_illegal
        csrw    mepc, t0
        mret
3:      CHECK_TRAPS(17)
        CHECK_CAUSE(CAUSE_ECALL_U)
        CHECK(s1, 2)

# MRET to S mode, SRET to U mode, ECALL back to M
        TEST_CASE(7)
        la      t0, 4f
        sd      t0, resume_pc, t1
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        li      t0, MSTATUS_MPP_S
        csrs    mstatus, t0
        la      t0, super_code
        csrw    mepc, t0
        mret
4:      CHECK_TRAPS(19)
        CHECK_CAUSE(CAUSE_ECALL_U)
        CHECK(s1, 0x66)

        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# =============================================================================
# Lower-privilege code
# =============================================================================

user_code:
        li      s1, 0x55
        ecall
        j       user_code

# Each privileged instruction traps and is skipped by the hook
user_illegal:
        li      s1, 0
        mret
        addi    s1, s1, 1
        csrr    a0, mstatus
        addi    s1, s1, 1
        ecall

# S mode checks its own ECALL and drops to U with SRET
super_code:
        li      s1, 0x11
        csrr    a0, sstatus
        ecall
        li      t0, MSTATUS_SPP
        csrc    sstatus, t0
        la      t0, user_from_s
        csrw    sepc, t0
        sret

user_from_s:
        li      s1, 0x66
        ecall

# =============================================================================
# Hook
# =============================================================================

# ECALL from U mode returns to M mode at resume_pc. Every other trap is
# recorded and skipped.
hook_resume:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        sd      a0, 0(sp)
        call    lv_hook_record
        ld      t0, 0(sp)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      t1, CAUSE_ECALL_U
        bne     t0, t1, 1f
        li      t0, MSTATUS_MPP
        csrs    mstatus, t0
        ld      a0, resume_pc
1:      ret

        .data
        .balign 8
resume_pc:
        .dword  0

        .bss
        .balign 64
buffer:
        .skip   64
