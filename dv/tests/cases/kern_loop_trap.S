# =============================================================================
# kern_loop_trap.S : nested loop that changes trip count and traps
# =============================================================================

#include "lv_test.h"

# The first phase runs 300 visits of an inner loop of TRIP trips without a
# trap. The second phase swaps the trip count between 30 and 40 and takes an
# ECALL at the head of every visit. Its visit count ends the program about
# 126,000 retired instructions in. As in kern_loop_slow, the outer head sits
# at offset 0x240 from a 1 KiB boundary, so the four instructions of the
# inner loop share one fetch block with it.

#ifndef TRIP
#define TRIP    30
#endif

#if TRIP == 30
#define TRIP_LATER  40
#else
#define TRIP_LATER  30
#endif

#define VISITS      300
#define HANDLER     17
#define FIRST_END   (VISITS * (4 * TRIP + 5))
#define VISITS_LATER ((126000 - FIRST_END) / (4 * TRIP_LATER + 6 + HANDLER))

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        la      t0, trap_entry
        csrw    mtvec, t0
        li      x11, 0
        li      x12, 0
        li      x20, 0
        li      x21, 0

        li      x15, TRIP
        li      x16, 0
        li      x24, VISITS
        li      x17, 0
        j       outer

# =============================================================================
# Trap handler
# =============================================================================

# Only the ECALL of the outer head may trap, from M mode. The handler keeps
# to t0 to t2 and counts the traps in x21, registers the loop leaves alone.
        .balign 64
trap_entry:
        csrr    t0, mcause
        bltz    t0, trap_fail
        li      t1, CAUSE_ECALL_M
        bne     t0, t1, trap_fail
        csrr    t0, mepc
        la      t1, trap_site
        bne     t0, t1, trap_fail
        csrr    t1, mstatus
        li      t2, MSTATUS_MPP
        and     t1, t1, t2
        bne     t1, t2, trap_fail
        addi    x21, x21, 1
        addi    t0, t0, 4
        csrw    mepc, t0
        mret

trap_fail:
        TEST_CASE(2)
        j       lv_fail

# =============================================================================
# Kernel
# =============================================================================

        .balign 1024
        .fill   0x240 / 2, 2, 0x0001
outer:  FULL(addi x20, x20, 1)
        FULL(beq x16, x0, no_ecall)
trap_site:
        ecall
no_ecall:
        FULL(addi x10, x15, 0)
1:      FULL(addi x11, x11, 1)
        FULL(addi x12, x12, 3)
        FULL(addi x10, x10, -1)
        FULL(bne x10, x0, 1b)
        FULL(addi x24, x24, -1)
        FULL(bne x24, x0, outer)
        FULL(bne x17, x0, done)

# Second phase
        li      x17, 1
        li      x15, TRIP_LATER
        li      x16, 1
        li      x24, VISITS_LATER
        j       outer

# Visit and trap counts
done:
        TEST_CASE(3)
        CHECK(x20, VISITS + VISITS_LATER)
        CHECK(x21, VISITS_LATER)
        li      a0, 0
        ret
