# =============================================================================
# kern_throttle_flip.S : pointer chase whose hammock arms load the next node
# =============================================================================

#include "lv_test.h"

# A ring of 16 nodes in the slow range. Each node holds two next pointers
# and a random flag. The guard reads the flag, mixed with a fresh random word
# of the step, and each arm loads one of the two pointers. Predicated, the
# next node's address waits for the guard, which waits for the flag load, so
# a step costs two load latencies. Predicted, the pointer load runs beside
# the flag load, and only a misprediction adds a second latency and the
# redirect. Predication therefore pays when slow loads are short and costs
# when they are long, and the test changes their latency through the back
# end's +slow_schedule.

#define NODES      16
#define STEP_SEED  0x3c6ef372fe94f82b
#ifndef STEPS
#define STEPS      2450
#endif

        .text
        .globl  test_main
test_main:

# Build the ring
        li      s0, SLOW_BASE
        li      s2, 0xa54ff53a5f1d36f1
        li      t0, 0
1:      addi    t1, t0, 5
        andi    t1, t1, NODES - 1
        slli    t1, t1, 6
        add     t1, t1, s0
        addi    t2, t0, 11
        andi    t2, t2, NODES - 1
        slli    t2, t2, 6
        add     t2, t2, s0
        XORSHIFT_WITH(s2, t4)
        slli    t3, t0, 6
        add     t3, t3, s0
        sd      t1, 0(t3)
        sd      s2, 8(t3)
        sd      t2, 16(t3)
        addi    t0, t0, 1
        li      t5, NODES
        bne     t0, t5, 1b

# Walk
        TEST_CASE(1)
        mv      s1, s0
        li      s3, 0
        li      s7, 0
        li      s4, STEPS
        li      s8, STEP_SEED
walk:
        ld      t0, 8(s1)
        XORSHIFT_WITH(s8, t4)
        xor     t0, t0, s8
        andi    t2, t0, 1
        add     s7, s7, t2
        beqz    t2, first
        addi    s3, s3, 1
        ld      s1, 16(s1)
        j       join
first:
        ld      s1, 0(s1)
join:
        addi    s4, s4, -1
        bnez    s4, walk

# The walk must end inside the ring, having taken the second pointer as
# often as the flags said
        CHECKR(s3, s7)
        sub     t0, s1, s0
        li      t1, NODES * 64
        bgeu    t0, t1, lv_fail
        andi    t0, t0, 63
        bnez    t0, lv_fail
        li      a0, 0
        ret
