# =============================================================================
# branch_loops.S : loops, nested loops, hammocks and every branch type
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:

# Every branch condition, taken and not taken
        TEST_CASE(1)
        li      a0, -1
        li      a1, 1
        li      s1, 0
        beq     a0, a0, 1f
        j       lv_fail
1:      beq     a0, a1, lv_fail
        bne     a0, a1, 2f
        j       lv_fail
2:      bne     a0, a0, lv_fail
        blt     a0, a1, 3f
        j       lv_fail
3:      blt     a1, a0, lv_fail
        bge     a1, a0, 4f
        j       lv_fail
4:      bge     a0, a1, lv_fail
        bge     a0, a0, 5f
        j       lv_fail
5:      bltu    a1, a0, 6f
        j       lv_fail
6:      bltu    a0, a1, lv_fail
        bgeu    a0, a1, 7f
        j       lv_fail
7:      bgeu    a1, a0, lv_fail

# Sum of 1..1000 in a counted loop
        TEST_CASE(2)
        li      t0, 1000
        li      a0, 0
8:      add     a0, a0, t0
        addi    t0, t0, -1
        bnez    t0, 8b
        CHECK(a0, 500500)

# Triangular nest: sum over i of i*j for j below i
        TEST_CASE(3)
        li      s2, 0
        li      a0, 0
outer:
        li      s3, 0
        bge     s3, s2, inner_done
inner:
        mul     t1, s2, s3
        add     a0, a0, t1
        addi    s3, s3, 1
        blt     s3, s2, inner
inner_done:
        addi    s2, s2, 1
        li      t2, 40
        blt     s2, t2, outer
        CHECK(a0, 293930)

# Three-deep nest with short trip counts
        TEST_CASE(4)
        li      a0, 0
        li      s2, 3
9:      li      s3, 4
10:     li      s4, 5
11:     addi    a0, a0, 1
        addi    s4, s4, -1
        bnez    s4, 11b
        addi    s3, s3, -1
        bnez    s3, 10b
        addi    s2, s2, -1
        bnez    s2, 9b
        CHECK(a0, 60)

# If/else hammocks on a pattern, checked against a branch-free count
        TEST_CASE(5)
        li      s2, 0
        li      a0, 0
        li      a1, 0
        li      a2, 0
hammock:
        andi    t0, s2, 5
        seqz    t1, t0
        add     a2, a2, t1
        bnez    t0, ham_else
        addi    a0, a0, 1
        slli    t2, s2, 1
        add     a1, a1, t2
        j       ham_join
ham_else:
        addi    a1, a1, 1
        xori    t2, s2, 3
        andi    t2, t2, 1
        add     a1, a1, t2
ham_join:
        andi    t3, s2, 2
        beqz    t3, ham_skip
        addi    a1, a1, 3
ham_skip:
        addi    s2, s2, 1
        li      t4, 256
        bne     s2, t4, hammock
        CHECKR(a0, a2)
        CHECK(a0, 64)

# Early exit from a search loop
        TEST_CASE(6)
        la      a0, table
        li      t0, 0
12:     slli    t1, t0, 3
        add     t1, t1, a0
        sd      t0, 0(t1)
        addi    t0, t0, 1
        li      t2, 32
        bne     t0, t2, 12b
        li      t3, 23
        li      t0, 0
13:     slli    t1, t0, 3
        add     t1, t1, a0
        ld      t2, 0(t1)
        beq     t2, t3, 14f
        addi    t0, t0, 1
        j       13b
14:     CHECK(t0, 23)

# Do-while closed by a data-dependent backward branch
        TEST_CASE(7)
        li      a0, 27
        li      a1, 0
15:     andi    t0, a0, 1
        beqz    t0, 16f
        slli    t1, a0, 1
        add     a0, a0, t1
        addi    a0, a0, 1
        j       17f
16:     srli    a0, a0, 1
17:     addi    a1, a1, 1
        li      t2, 1
        bne     a0, t2, 15b
        CHECK(a1, 111)

        li      a0, 0
        ret

        .bss
        .balign 64
table:
        .skip   256
