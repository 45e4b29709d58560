# =============================================================================
# kern_redirect_page.S : redirects to taken jumps on a page's last halfword
# =============================================================================

#include "lv_test.h"

#ifndef ITERATIONS
#define ITERATIONS  1500
#endif

# 0x80007ffe holds a branch that is always taken and 0x80009ffe a return, both
# 32-bit and across a page end. Each is the taken target of a branch on a
# random bit, so every mispredict of that branch towards it is a flushing
# resolution to the page end, with the lines on both sides filled and the
# jump trained by the earlier passes. s2 holds a 64-bit xorshift, s5 counts
# the passes, s3 and s4 count the bits that sent a pass to each page end.

# Placed 8 KiB aligned so that the page ends sit at fixed addresses
        .section .text.page, "ax"
        .balign 8192
page_base:

        .globl  test_main
test_main:
        mv      s8, ra
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s4, 0
        li      s5, ITERATIONS
        li      s7, 1
        TEST_CASE(1)

# Layout check
        la      t0, page_branch
        CHECK(t0, 0x80007ffe)
        la      t0, page_return
        CHECK(t0, 0x80009ffe)
        TEST_CASE(2)
        j       loop

        PAD_TO(page_base, 0x5f00)
loop:
        XORSHIFT(s2)
        andi    t0, s2, 1
        add     s4, s4, t0
        jal     ra, return_entry
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s3, s3, t0
        FULL(bnez  t0, page_branch)
        j       page_branch

branch_join:
        addi    s5, s5, -1
        bnez    s5, loop
        j       finish

# Always taken
        PAD_TO(page_base, 0x5ffe)
page_branch:
        FULL(bnez  s7, branch_join)

# Taken to the page-end return, else returns from here
        PAD_TO(page_base, 0x7f00)
return_entry:
        FULL(bnez  t0, page_return)
        ret

        PAD_TO(page_base, 0x7ffe)
page_return:
        FULL(jalr  x0, 0(x1))

# About half of the passes take each page end
finish:
        TEST_CASE(3)
        li      t0, ITERATIONS * 3 / 8
        blt     s3, t0, lv_fail
        blt     s4, t0, lv_fail
        mv      ra, s8
        li      a0, 0
        ret
