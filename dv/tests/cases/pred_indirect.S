# =============================================================================
# pred_indirect.S : type 2 shapes whose jumper would be an indirect jump
# =============================================================================

#include "lv_test.h"

# The not-taken path of each candidate ends in a jump through a register
# that holds the reconvergence point, once as JALR and once as C.JR. Such a
# candidate is never predicated, and the program only has to retire as Spike
# does.

#define PASSES  600

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x3c6ef372fe94f82b
        la      s8, wide_join
        la      s9, short_join
        li      s3, 0
        li      s6, 0
        li      s5, PASSES
        TEST_CASE(1)

loop:
        XORSHIFT(s2)

        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, wide_else
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        jr      s8
wide_else:
        addi    a0, a0, -5
        srli    a1, a1, 2
wide_join:

        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, short_else
        addi    s3, s3, 1
        slli    a2, a0, 3
        .option push
        .option rvc
        c.jr    s9
        .option pop
short_else:
        xor     a2, a2, a1
short_join:

        addi    s5, s5, -1
        bnez    s5, loop

        CHECKR(s3, s6)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret
