# =============================================================================
# pred_race.S : hammocks relearned while their regions open
# =============================================================================

#include "lv_test.h"

# Six tight loops on random bits, one per shape: an if-then, an if-else
# with a jump as jumper, a taken path out of line that jumps back, a
# backward branch that repeats its body once, and the two shapes with a
# jumper again with an always-taken branch as jumper. s3 counts the bodies
# through the branches and s6 the same bits without branching.
#
# A random branch before each guard leaves through an indirect jump, so the
# learner never confirms it. It mispredicts in half of the passes, and the
# guard then lies in the first block after the redirect, which the aligner
# takes before p2 can flag the guard. These instances mispredict, the
# critical table offers the guard again, and the learner writes its entry
# while other instances open regions in fetch. A pass takes about as many
# cycles as the path from p2 to de, so a write often meets the region of
# the next instance in its first cycles. Every pass draws a new word.

#define PASSES    600
#ifndef ROUNDS
#define ROUNDS    3
#endif

/* Loop head: new word, guard bit 0 into t0 and s6, random branch on bit 1 */
#define HEAD(n)                         \
loop_##n:                               \
        XORSHIFT(s2);                   \
        andi    t0, s2, 1;              \
        add     s6, s6, t0;             \
        andi    t1, s2, 2;              \
        bnez    t1, out_##n;            \
guard_##n:

/* Loop tail, and the way out of the random branch */
#define TAIL(n)                         \
        addi    s5, s5, -1;             \
        bnez    s5, loop_##n

#define OUT(n)                          \
out_##n:                                \
        la      t2, guard_##n;          \
        jr      t2

        .text
        .globl  test_main
test_main:

        li      s2, 0x5851f42d4c957f2d
        li      s3, 0
        li      s6, 0
        li      s4, ROUNDS
        TEST_CASE(1)

round:

# Type 1
        li      s5, PASSES
        HEAD(one)
        beqz    t0, join_one
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
join_one:
        TAIL(one)

# Type 2, jump as jumper. With 32-bit encodings the guard lies 40 bytes
# into the pass and the jumper 64 bytes, so after the back edge the jumper
# starts the block behind the guard's block.
        .option push
        .option norvc
        li      s5, PASSES
        HEAD(two)
        beqz    t0, else_two
        addi    s3, s3, 1
        slli    a0, a0, 1
        add     a1, a1, s2
        srli    a6, a1, 3
        xor     a0, a0, a6
        j       join_two
else_two:
        addi    a0, a0, -3
        xor     a1, a1, s2
join_two:
        TAIL(two)
        .option pop

# Type 3, jump as jumper
        li      s5, PASSES
        HEAD(three)
        bnez    t0, cold_three
        addi    a5, a5, 1
        xor     a0, a0, a5
join_three:
        TAIL(three)

# Backward, the body repeats once when bit 0 is set
        li      s5, PASSES
        HEAD(four)
        mv      t2, t0
back_four:
        add     a3, a3, s2
        xor     a4, a4, a3
        addi    t2, t2, -1
        bgez    t2, back_four
        add     s3, s3, t0
        TAIL(four)

# Type 2, branch as jumper, laid out as above
        .option push
        .option norvc
        li      s5, PASSES
        HEAD(five)
        beqz    t0, else_five
        addi    s3, s3, 1
        xor     a2, a2, s2
        add     a7, a7, a2
        slli    a6, a7, 2
        or      a2, a2, a6
        beq     zero, zero, join_five
else_five:
        addi    a2, a2, 5
        srli    a2, a2, 1
join_five:
        TAIL(five)
        .option pop

# Type 3, branch as jumper
        li      s5, PASSES
        HEAD(six)
        bnez    t0, cold_six
        addi    a4, a4, 1
        or      a3, a3, a4
join_six:
        TAIL(six)

        addi    s4, s4, -1
        bnez    s4, round

        CHECKR(s3, s6)
        li      a0, 0
        ret

# Taken paths of the type 3 shapes
cold_three:
        addi    s3, s3, 1
        sub     a5, a5, s2
        j       join_three

cold_six:
        addi    s3, s3, 1
        or      a4, a4, s2
        beq     zero, zero, join_six

        OUT(one)
        OUT(two)
        OUT(three)
        OUT(four)
        OUT(five)
        OUT(six)
