# =============================================================================
# pred_straddle.S : random-data guards that straddle two fetch blocks
# =============================================================================

#include "lv_test.h"

# Each section is entered by a jump, so that a fetch block starts at its label,
# and its guard is the 32-bit branch on the block's last halfword. s3 counts
# the bodies entered through the guards and s6 the same bits without
# branching, so the two must agree at the end.

#define PASSES  600

# Six 32-bit instructions and one compressed one, 26 bytes, then the bit of
# s2 selected by shift in t0
#define PICK(shift)             \
        srli    t0, s2, shift;  \
        andi    t0, t0, 1;      \
        add     s6, s6, t0;     \
        add     a6, a6, t0;     \
        xor     a7, a7, a6;     \
        addi    a6, a6, 1;      \
        .option push;           \
        .option rvc;            \
        c.addi  a7, 1;          \
        .option pop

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
        j       one

# Type 1, four-instruction body, guard across a block end inside a line
        .balign 64
one:
        PICK(0)
        nop
        .globl  guard_one
guard_one:
        beqz    t0, one_join
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        srli    a2, a1, 3
one_join:
        j       two

# Type 2 with a 32-bit jumper, guard across a line end
        PAD_BEFORE(64, 32)
two:
        PICK(1)
        nop
        .globl  guard_two
guard_two:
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
        j       three

# Type 3, the taken path is placed after the loop and jumps back
        .balign 64
three:
        PICK(3)
        nop
        .globl  guard_three
guard_three:
        bnez    t0, three_taken
        addi    a1, a1, 5
        xor     a2, a2, a0
        slli    a3, a3, 1
three_join:

# Backward branch that repeats its body while random bits are set, at most
# four times
        li      tp, 4
        srli    t2, s2, 4
        j       back_head
        PAD_BEFORE(64, 32)
back_head:
        addi    a4, a4, 1
        xor     a5, a5, t2
        srli    t2, t2, 1
        addi    tp, tp, -1
        beqz    tp, back_out
        andi    t0, t2, 1
        xor     a6, a6, a4
        .option push
        .option rvc
        c.addi  a7, 1
        .option pop
        .globl  guard_back
guard_back:
        bnez    t0, back_head
back_out:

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
