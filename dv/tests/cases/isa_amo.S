# =============================================================================
# isa_amo.S : RV64A atomics and LR/SC sequences
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 0(sp)
        SET_HOOK(lv_hook_record)
        la      s0, atomics

# Doubleword AMOs
        TEST_CASE(1)
        li      a0, 100
        sd      a0, 0(s0)
        li      a1, 5
        amoadd.d a2, a1, (s0)
        CHECK(a2, 100)
        li      a1, 0xf0
        amoand.d a2, a1, (s0)
        CHECK(a2, 105)
        amoor.d a2, a1, (s0)
        CHECK(a2, 0x60)
        li      a1, 0x0f
        amoxor.d a2, a1, (s0)
        CHECK(a2, 0xf0)
        li      a1, -1
        amoswap.d.aqrl a2, a1, (s0)
        CHECK(a2, 0xff)
        ld      a3, 0(s0)
        CHECK(a3, -1)

# Minimum and maximum, signed and unsigned
        TEST_CASE(2)
        li      a1, 7
        amomin.d a2, a1, (s0)
        CHECK(a2, -1)
        amomax.d a2, a1, (s0)
        CHECK(a2, -1)
        amominu.d a2, a1, (s0)
        CHECK(a2, 7)
        li      a1, -2
        amomaxu.d a2, a1, (s0)
        CHECK(a2, 7)
        ld      a3, 0(s0)
        CHECK(a3, -2)

# Word AMOs sign-extend the old value
        TEST_CASE(3)
        li      a0, 0x7fffffff
        sw      a0, 8(s0)
        addi    a4, s0, 8
        li      a1, 1
        amoadd.w.aq a2, a1, (a4)
        CHECK(a2, 0x7fffffff)
        lw      a3, 8(s0)
        CHECK(a3, 0xffffffff80000000)
        amomax.w a2, a1, (a4)
        CHECK(a2, 0xffffffff80000000)
        amomaxu.w.rl a2, zero, (a4)
        CHECK(a2, 1)
        amominu.w a2, a1, (a4)
        CHECK(a2, 1)
        amomin.w a2, a0, (a4)
        CHECK(a2, 1)
        amoswap.w a2, a0, (a4)
        amoxor.w a2, a1, (a4)
        amoor.w a2, a1, (a4)
        amoand.w a2, a1, (a4)
        lw      a3, 8(s0)
        CHECK(a3, 1)

# Each LR/SC block follows an ECALL. Spike drops the reservation at the end
# of each batch of instructions it steps, and a trap starts a new batch, so
# the SC results are deterministic.

# Successful LR/SC increment loop
        TEST_CASE(4)
        ecall
        li      a0, 10
        sd      a0, 16(s0)
        addi    a4, s0, 16
        li      t0, 20
1:      lr.d    a1, (a4)
        addi    a1, a1, 3
        sc.d    a2, a1, (a4)
        bnez    a2, lv_fail
        addi    t0, t0, -1
        bnez    t0, 1b
        ld      a3, 16(s0)
        CHECK(a3, 70)

# SC without a reservation fails and stores nothing
        TEST_CASE(5)
        ecall
        addi    a4, s0, 24
        li      a0, 55
        sd      a0, 0(a4)
        lr.d    a1, (a4)
        sc.d    a2, zero, (a4)
        CHECK(a2, 0)
        sc.d    a2, a0, (a4)
        CHECK(a2, 1)
        ld      a3, 0(a4)
        CHECK(a3, 0)

# Word LR/SC with ordering bits
        TEST_CASE(6)
        ecall
        addi    a4, s0, 32
        li      a0, -5
        sw      a0, 0(a4)
        lr.w.aq a1, (a4)
        CHECK(a1, -5)
        addi    a1, a1, 10
        sc.w.rl a2, a1, (a4)
        CHECK(a2, 0)
        lw      a3, 0(a4)
        CHECK(a3, 5)

# Compare and swap built from LR/SC
        TEST_CASE(7)
        ecall
        addi    a4, s0, 40
        li      a0, 3
        sd      a0, 0(a4)
        li      a5, 3
        li      a6, 9
2:      lr.d.aqrl a1, (a4)
        bne     a1, a5, 3f
        sc.d.aqrl a2, a6, (a4)
        bnez    a2, 2b
3:      ld      a3, 0(a4)
        CHECK(a3, 9)
        CHECK_TRAPS(4)
        CHECK_CAUSE(CAUSE_ECALL_M)

        CLEAR_HOOK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .bss
        .balign 64
atomics:
        .skip   64
