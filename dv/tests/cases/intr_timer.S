# =============================================================================
# intr_timer.S : timer interrupts forced through mtimecmp
# =============================================================================

#include "lv_test.h"

# mtime is never read, because the testbench counts it in cycles. Writing
# mtimecmp as zero raises MTIP whatever mtime holds, and writing all ones
# clears it, so the interrupt is taken right after the CSR write that
# enables it.

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(hook_timer)
        li      s0, CLINT_MTIMECMP
        li      t0, -1
        sd      t0, 0(s0)
        li      t0, MSTATUS_MIE
        csrs    mstatus, t0

# Interrupt at the enable inside a counted loop
        TEST_CASE(1)
        li      s1, 0
        li      s2, 0
        li      a0, 0
1:      sd      zero, 0(s0)
        addi    a0, a0, 1
        li      t0, MIP_MTIP
        csrs    mie, t0
after_enable:
        addi    a0, a0, 1
        addi    s1, s1, 1
        li      t1, 16
        bne     s1, t1, 1b
        CHECK(s2, 16)
        CHECK(a0, 32)
        la      t0, after_enable
        ld      t1, last_epc
        CHECKR(t0, t1)

# Pending timer with MIE clear is not taken
        TEST_CASE(2)
        li      t0, MSTATUS_MIE
        csrc    mstatus, t0
        sd      zero, 0(s0)
        li      t0, MIP_MTIP
        csrs    mie, t0
        addi    a0, a0, 1
        CHECK(s2, 16)
        li      t0, MSTATUS_MIE
        csrs    mstatus, t0
        CHECK(s2, 17)

        csrw    mie, zero
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Count, clear MTIP and MTIE
hook_timer:
        li      t0, CAUSE_INTR | 7
        bne     a0, t0, lv_fail
        li      t0, -1
        li      t1, CLINT_MTIMECMP
        sd      t0, 0(t1)
        li      t0, MIP_MTIP
        csrc    mie, t0
        ld      t0, FRAME_REG(18)(a3)
        addi    t0, t0, 1
        sd      t0, FRAME_REG(18)(a3)
        sd      a1, last_epc, t0
        mv      a0, a1
        ret

        .data
        .balign 8
last_epc:
        .dword  0
