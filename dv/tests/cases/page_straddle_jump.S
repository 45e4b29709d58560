# =============================================================================
# page_straddle_jump.S : taken 32-bit jumps and branches across a page end
# =============================================================================

#include "lv_test.h"

# Each site branches on one bit of a 64-bit xorshift in s2 to a taken 32-bit
# control-flow instruction on the last halfword of a page, so every
# mispredicted bit ends in a redirect to that instruction. The first rounds
# of a site jump to the instruction, so that it is reached through a
# prediction and its block is in the L0 BTB before the first redirect. s3
# counts the entries, s6 the same bits without branching and s7 the other
# paths.

#ifndef WARM
#define WARM        8
#endif
#define ROUNDS      300
#define EDGE_ROUNDS 200
#define EDGE_TRIPS  6
#define PAGE(n)     (0x1000 * ((n) - 2))

        .macro  WARM_SITE target
        addi    s3, s3, 1
        addi    s6, s6, 1
        j       \target
        .endm

        .macro  SITE target
        XORSHIFT(s2)
        andi    t0, s2, 1
        add     s6, s6, t0
        add     s3, s3, t0
        FULL(bnez  t0, \target)
        addi    s7, s7, 1
        ret
        .endm

        .text
        .globl  test_main
test_main:
        mv      s8, ra
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s4, 0
        li      s6, 0
        li      s7, 0
        li      s9, 1

# The sites must sit at their page ends
        TEST_CASE(1)
        la      t0, page_base
        CHECK(t0, 0x80002000)
        la      t0, edge_branch
        CHECK(t0, 0x80003ffe)
        la      t0, page_jump
        CHECK(t0, 0x80005ffe)
        la      t0, page_branch
        CHECK(t0, 0x80007ffe)
        la      t0, page_return
        CHECK(t0, 0x80009ffe)

# Return at 0x80009ffe
        TEST_CASE(2)
#if WARM
        li      s5, WARM
1:      call    warm_return
        addi    s5, s5, -1
        bnez    s5, 1b
#endif
        li      s5, ROUNDS
1:      call    site_return
        addi    s5, s5, -1
        bnez    s5, 1b

# Conditional branch at 0x80007ffe, always taken
        TEST_CASE(3)
#if WARM
        li      s5, WARM
1:      call    warm_branch
        addi    s5, s5, -1
        bnez    s5, 1b
#endif
        li      s5, ROUNDS
1:      call    site_branch
        addi    s5, s5, -1
        bnez    s5, 1b

# Jump at 0x80005ffe
        TEST_CASE(4)
#if WARM
        li      s5, WARM
1:      call    warm_jump
        addi    s5, s5, -1
        bnez    s5, 1b
#endif
        li      s5, ROUNDS
1:      call    site_jump
        addi    s5, s5, -1
        bnez    s5, 1b

# Loop closed by a branch at 0x80003ffe, in a block that the page cuts short
        TEST_CASE(5)
        li      s5, EDGE_ROUNDS
1:      call    site_edge
        addi    s5, s5, -1
        bnez    s5, 1b

        TEST_CASE(6)
        CHECKR(s3, s6)
        add     t0, s3, s7
        CHECK(t0, 3 * (WARM + ROUNDS))
        CHECK(s4, EDGE_ROUNDS * EDGE_TRIPS)
        mv      ra, s8
        li      a0, 0
        ret

        .balign 4096
page_base:

# Page-cut loop block from 0x80003fe8, closing branch on its last halfword
        PAD_TO(page_base, PAGE(3) + 0xf00)
site_edge:
        li      t0, EDGE_TRIPS
        li      t1, 0
        j       edge_loop

        PAD_TO(page_base, PAGE(3) + 0xfe8)
edge_loop:
        FULL(addi  t1, t1, 3)
        FULL(addi  t0, t0, -1)
        FULL(addi  s4, s4, 1)
        FULL(xor   t2, t1, t0)
        FULL(add   t2, t2, t1)
        c.mv    t3, t2
edge_branch:
        FULL(bnez  t0, edge_loop)
        ret

# Jump at 0x80005ffe
        PAD_TO(page_base, PAGE(5) + 0xf00)
warm_jump:
        WARM_SITE page_jump
site_jump:
        SITE    page_jump
jump_done:
        ret
        PAD_TO(page_base, PAGE(5) + 0xffe)
page_jump:
        FULL(j     jump_done)
        j       lv_fail

# Conditional branch at 0x80007ffe
        PAD_TO(page_base, PAGE(7) + 0xf00)
warm_branch:
        WARM_SITE page_branch
site_branch:
        SITE    page_branch
branch_done:
        ret
        PAD_TO(page_base, PAGE(7) + 0xffe)
page_branch:
        FULL(bnez  s9, branch_done)
        j       lv_fail

# Return at 0x80009ffe
        PAD_TO(page_base, PAGE(9) + 0xf00)
warm_return:
        WARM_SITE page_return
site_return:
        SITE    page_return
        PAD_TO(page_base, PAGE(9) + 0xffe)
page_return:
        FULL(jalr  x0, 0(ra))
        j       lv_fail
        .fill   16, 2, 0x0001
