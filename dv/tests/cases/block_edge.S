# =============================================================================
# block_edge.S : compressed branches and jumpers at fetch-block edges
# =============================================================================

#include "lv_test.h"

# Each region counts a random bit twice, once through a branch (s3) and once
# without one (s4). The bit comes from a 64-bit xorshift in s2.

        .text
        .globl  test_main
test_main:
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s4, 0
        li      s6, 0
        li      s7, 0
        li      a2, 200
        TEST_CASE(1)
        j       loop

# Hammock whose compressed jumper is the last halfword of the block
        .balign 64
loop:
        c.mv    t0, s2
        FULL(andi  t1, s2, 1)
        c.add   s4, t1
        FULL(beqz  t1, else_one)
        c.addi  s3, 1
        FULL(addi  s6, s6, 3)
        FULL(xori  s7, s6, 5)
        c.addi  s6, 1
        FULL(addi  s6, s6, 2)
        c.nop
        c.j     join_one
else_one:
        c.addi  s6, -1
        FULL(addi  s7, s7, 1)
join_one:
        j       region_two

# Compressed branch at the last halfword of a block that starts misaligned
        PAD_BEFORE(64, 62)
region_two:
        FULL(srli  a0, s2, 1)
        FULL(andi  a0, a0, 1)
        c.add   s4, a0
        .rept   10
        c.addi  s6, 1
        .endr
        c.beqz  a0, skip_two
        c.addi  s3, 1
skip_two:
        j       region_three

# Two slots in one block, the second a compressed jump to the next block
        .balign 64
region_three:
        FULL(srli  a1, s2, 2)
        FULL(andi  a1, a1, 1)
        c.add   s4, a1
        c.beqz  a1, skip_three
        c.addi  s3, 1
skip_three:
        .rept   8
        c.addi  s7, 1
        .endr
        c.j     next_three
next_three:

# Next xorshift value
        XORSHIFT_WITH(s2, t0)
        j       page_tail

# Loop exit branch on the last halfword of a page
        PAD_BEFORE(4096, 4)
page_tail:
        c.addi  a2, -1
        c.beqz  a2, done
        j       loop

done:
        CHECKR(s3, s4)
        TEST_CASE(2)
        li      t0, 150
        blt     s3, t0, lv_fail
        li      t0, 450
        bge     s3, t0, lv_fail
        li      a0, 0
        ret
