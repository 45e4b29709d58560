# =============================================================================
# kern_throttle.S : hammock whose body feeds a slow pointer chase
# =============================================================================

#include "lv_test.h"

# A ring of 256 nodes in the slow range. Each node holds two next pointers
# and a random flag. The hammock picks the second pointer when the flag,
# mixed with a fresh random word of the step, is set, so the next slow load
# depends on the body. The fresh word keeps the walk from settling into a
# cycle of the ring that the direction predictor could learn. The same walk
# is then repeated without branches, and both walks must end on the same
# node.

#define NODES      256
#define NODE_SIZE  64
#define STEP_SEED  0xbb67ae8584caa73b
#ifndef STEPS
#define STEPS      1000
#endif

        .text
        .globl  test_main
test_main:

# Build the ring
        li      s0, SLOW_BASE
        li      s2, 0x6a09e667f3bcc908
        li      t0, 0
1:      addi    t1, t0, 97
        andi    t1, t1, NODES - 1
        slli    t1, t1, 6
        add     t1, t1, s0
        addi    t2, t0, 33
        andi    t2, t2, NODES - 1
        slli    t2, t2, 6
        add     t2, t2, s0
        XORSHIFT_WITH(s2, t3)
        slli    t4, t0, 6
        add     t4, t4, s0
        sd      t1, 0(t4)
        sd      s2, 8(t4)
        sd      t2, 16(t4)
        addi    t0, t0, 1
        li      t5, NODES
        bne     t0, t5, 1b

# Walk with the hammock
        TEST_CASE(1)
        mv      s1, s0
        li      s3, 0
        li      s4, STEPS
        li      s8, STEP_SEED
walk:
        ld      t0, 8(s1)
        ld      t1, 0(s1)
        XORSHIFT_WITH(s8, t4)
        xor     t0, t0, s8
        andi    t2, t0, 1
        beqz    t2, keep
        addi    s3, s3, 1
        ld      t1, 16(s1)
        srli    t3, t0, 8
        add     s5, s5, t3
keep:
        mv      s1, t1
        addi    s4, s4, -1
        bnez    s4, walk

# Same walk without branches
        mv      s6, s0
        li      s7, 0
        li      s4, STEPS
        li      s8, STEP_SEED
2:      ld      t0, 8(s6)
        ld      t1, 0(s6)
        ld      t2, 16(s6)
        XORSHIFT_WITH(s8, t4)
        xor     t0, t0, s8
        andi    t3, t0, 1
        add     s7, s7, t3
        neg     t3, t3
        xor     t2, t2, t1
        and     t2, t2, t3
        xor     s6, t1, t2
        addi    s4, s4, -1
        bnez    s4, 2b

        CHECKR(s1, s6)
        CHECKR(s3, s7)
        li      a0, 0
        ret
