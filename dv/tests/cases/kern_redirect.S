# =============================================================================
# kern_redirect.S : unpredictable branches into straddling targets
# =============================================================================

#include "lv_test.h"

# Three branches a pass, each on one bit of a 64-bit xorshift in s2. Every
# taken target and every fall-through is a 32-bit instruction across a
# block, line or page end, so each mispredict restarts fetch on a straddle.
# s3 counts the taken paths and s6 counts the same bits without branching.

        .text
        .globl  test_main
test_main:
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s5, 1000
        li      s6, 0
        TEST_CASE(1)
        j       loop

        .balign 4096
page_one:
        PAD_TO(page_one, 0xc1a)

# Branch on bit 0, fall-through across a line end, target across a page end
loop:
        XORSHIFT(s2)
        andi    t0, s2, 1
        FULL(add   s6, s6, t0)
        FULL(bnez  t0, taken_page)
        FULL(addi  s7, s7, 1)
        j       join_one

# Branch on bit 1, target across a line end
join_one:
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        FULL(bnez  t0, taken_line)
        FULL(addi  s7, s7, 2)
        j       join_two

# Branch on bit 2, placed at the end of the next page
join_two:
        srli    t0, s2, 2
        andi    t0, t0, 1
        add     s6, s6, t0
        j       branch_three

join_three:
        addi    s5, s5, -1
        bnez    s5, loop
        j       done

        PAD_BEFORE(64, 2)
taken_line:
        FULL(addi  s3, s3, 1)
        j       join_two

        PAD_TO(page_one, 0xffe)
taken_page:
        FULL(addi  s3, s3, 1)
        j       join_one

# Target at the last halfword of a 32-byte block
        .balign 32
        .fill   30 / 2, 2, 0x0001
taken_block:
        FULL(addi  s3, s3, 1)
        j       join_three

# Fall-through across the end of the second page
        PAD_TO(page_one, 0x1ff8)
branch_three:
        c.nop
        FULL(bnez  t0, taken_block)
        FULL(addi  s7, s7, 4)
        j       join_three

done:
        CHECKR(s3, s6)
        TEST_CASE(2)
        li      t0, 1200
        blt     s3, t0, lv_fail
        li      t0, 1800
        bge     s3, t0, lv_fail
        li      a0, 0
        ret
