# =============================================================================
# fetch_fault.S : instruction access faults outside memory in M mode
# =============================================================================

#include "lv_test.h"

#define RAM_END  0x90000000

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(hook_return)

# Call to an address that is not memory
        TEST_CASE(1)
        li      t0, NO_MEMORY
        jalr    t0
        CHECK_TRAPS(1)
        CHECK_CAUSE(CAUSE_FETCH_ACCESS)
        CHECK_TVAL(NO_MEMORY)
        ld      t1, lv_last_epc
        CHECK(t1, NO_MEMORY)

# Address with upper bits set
        TEST_CASE(2)
        li      t0, 0xff00000080000000
        jalr    t0
        CHECK_TRAPS(2)
        CHECK_CAUSE(CAUSE_FETCH_ACCESS)
        CHECK_TVAL(0xff00000080000000)

# Compressed jump into the last halfword below memory end, then the next
        TEST_CASE(3)
        li      t0, RAM_END - 2
        li      t1, 0x0505
        sh      t1, 0(t0)
        fence.i
        li      a0, 0
        jalr    t0
        CHECK_TRAPS(3)
        CHECK_CAUSE(CAUSE_FETCH_ACCESS)
        CHECK_TVAL(RAM_END)
        CHECK(a0, 1)

# 32-bit instruction straddling the end of memory
        TEST_CASE(4)
        li      t0, RAM_END - 2
        li      t1, 0x0513
        sh      t1, 0(t0)
        fence.i
        jalr    t0
        CHECK_TRAPS(4)
        CHECK_CAUSE(CAUSE_FETCH_ACCESS)
        CHECK_TVAL(RAM_END)
        ld      t1, lv_last_epc
        CHECKR(t1, t0)

# Fetch restarts cleanly after the faults
        TEST_CASE(5)
        li      a0, 0
        li      t0, 20
1:      addi    a0, a0, 3
        addi    t0, t0, -1
        bnez    t0, 1b
        CHECK(a0, 60)

        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Record the fault and return to the caller through ra
hook_return:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        sd      a3, 0(sp)
        call    lv_hook_record
        ld      a3, 0(sp)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ld      a0, FRAME_REG(1)(a3)
        ret
