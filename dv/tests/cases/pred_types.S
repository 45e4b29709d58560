# =============================================================================
# pred_types.S : random-data candidates of every convergence type
# =============================================================================

#include "lv_test.h"

# Every branch below depends on one bit of a xorshift word. s3 counts the
# bodies entered through the branches and s6 the same bits without
# branching, so the two must agree at the end.

#define PASSES  600

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x2545f4914f6cdd1d
        li      s3, 0
        li      s6, 0
        li      s5, PASSES
        TEST_CASE(1)

loop:
        XORSHIFT(s2)

# Type 1, four-instruction body
        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, one_join
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        srli    a2, a1, 3
one_join:

# Type 2 with a 32-bit jumper
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, two_else
        addi    s3, s3, 1
        slli    a3, a0, 2
        add     a4, a4, a3
        xori    a5, a5, 0x2a
        j       two_join
two_else:
        addi    a3, a3, -7
        or      a4, a4, a1
        srli    a5, a5, 1
two_join:

# Type 2 with a compressed jumper
        srli    t0, s2, 2
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, twoc_else
        addi    s3, s3, 1
        add     a0, a0, a4
        .option push
        .option rvc
        c.j     twoc_join
        .option pop
twoc_else:
        sub     a0, a0, a5
        xor     a2, a2, a3
twoc_join:

# Type 3, the taken path is placed after the loop and jumps back
        srli    t0, s2, 3
        andi    t0, t0, 1
        add     s6, s6, t0
        bnez    t0, three_taken
        addi    a1, a1, 5
        xor     a2, a2, a0
        slli    a3, a3, 1
three_join:

# Backward branch that repeats its body while random bits are set, at most
# four times
        li      tp, 4
        srli    t2, s2, 4
back_head:
        addi    a4, a4, 1
        xor     a5, a5, t2
        srli    t2, t2, 1
        addi    tp, tp, -1
        beqz    tp, back_out
        andi    t0, t2, 1
        bnez    t0, back_head
back_out:

# Backward branch that closes its loop on a random bit alone
        srli    t2, s2, 8
close_head:
        addi    a0, a0, 3
        xor     a1, a1, t2
        srli    t2, t2, 1
        andi    t0, t2, 1
        bnez    t0, close_head

        addi    s5, s5, -1
        bnez    s5, loop

        CHECKR(s3, s6)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

three_taken:
        addi    s3, s3, 1
        add     a1, a1, a2
        srli    a2, a2, 2
        j       three_join
