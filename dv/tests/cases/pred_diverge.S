# =============================================================================
# pred_diverge.S : trained candidates that diverge by E1, E2, E4 and E5
# =============================================================================

#include "lv_test.h"

# Five candidates run on random bits. The program alternates long stretches
# in which every candidate converges with short stretches in which s8 is set
# and four of them break, each by one end rule of region marking. Every
# divergence clears the entry's confidence, and the next convergent stretch
# trains it again.
#
# E1: a type 2 candidate whose not-taken path, with s8 set, goes into the
# taken path and reaches the reconvergence point before its jumper.
#
# E2: a type 1 candidate whose body, with s8 set, goes to the halfword before
# the reconvergence point, where a 32-bit lui holds it as its upper half.
# Region marking never sees the reconvergence PC, while fetch closes the
# region, so the next guard arrives inside the region. That guard is a
# convergent candidate, whose region is still in flight when the diverged
# guard flushes.
#
# Both leave their body through a branch below the loop and an indirect
# jump. The learner rejects a watch that meets a predicted-taken indirect
# jump, so relearning either candidate in a breaking stretch cannot move its
# reconvergence point onto the breaking path.
#
# E5: a type 1 candidate whose body, with s8 clear, skips a run of ten
# branches that are never taken, so with s8 set its ninth body checkpoint
# ends the region.
#
# E4: the same shape with a straight run of 40 instructions, so with s8 set
# the body reaches the limit of region marking (40 with the reset value of
# the body maximum).
#
# Fetch closes a region at the end of the block that holds its
# reconvergence point and flags no guard in that block, so a jump ends the
# block after each join that another guard follows.

#define WARMUP    240
#define CONVERGE  120
#define BREAK     30
#define STRETCHES 13

# lui t5 whose upper half is c.addi a3, 1
#define LUI_OVER  0x06850

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x2545f4914f6cdd1d
        li      s5, STRETCHES
        li      s7, WARMUP
        li      s8, 0
        li      s9, 0
        li      s10, 0
        la      s3, e1_mid
        la      s4, e2_over
        TEST_CASE(1)
        j       loop

e1_exit:
        jr      s3
e2_exit:
        jr      s4

loop:
        XORSHIFT(s2)

# E1, type 2
        BIT(0)
        add     s9, s9, t0
e1_guard:
        beqz    t0, e1_else
        addi    s10, s10, 1
        bnez    s8, e1_exit
        xor     a1, a1, a0
        j       e1_join
e1_else:
        addi    a0, a0, 3
e1_mid:
        xor     a1, a1, s2
e1_join:
        j       e2_head

# E2, type 1 whose reconvergence point is the upper half of e2_over
e2_head:
        BIT(1)
e2_guard:
        beqz    t0, e2_join
        addi    a2, a2, 1
        bnez    s8, e2_exit
        xor     a3, a3, a2
        j       e2_join
e2_over:
        lui     t5, LUI_OVER
        .set    e2_join, e2_over + 2

# Fetch closes the region in the block that holds e2_join, so the next guard
# must lie at least a block further
        .rept 8
        addi    a4, a4, 1
        .endr
        BIT(2)
next_guard:
        beqz    t0, next_join
        addi    a5, a5, 1
        xor     a4, a4, a5
next_join:
        j       e5_head

# E5, type 1
e5_head:
        BIT(3)
e5_guard:
        beqz    t0, e5_join
        addi    a6, a6, 1
        beqz    s8, e5_short
        .rept 10
        bnez    zero, e5_join
        .endr
e5_short:
        xor     a7, a7, a6
e5_join:
        j       e4_head

# E4, type 1
e4_head:
        BIT(4)
e4_guard:
        beqz    t0, e4_join
        addi    t3, t3, 1
        beqz    s8, e4_short
        .rept 40
        addi    t4, t4, 3
        .endr
e4_short:
        xor     t4, t4, t3
e4_join:

# Stretch end: flip s8 and load the next length
        addi    s7, s7, -1
        bnez    s7, loop
        xori    s8, s8, 1
        li      s7, CONVERGE
        beqz    s8, 1f
        li      s7, BREAK
1:      addi    s5, s5, -1
        bnez    s5, loop

        CHECKR(s9, s10)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret
