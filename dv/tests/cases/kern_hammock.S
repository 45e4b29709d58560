# =============================================================================
# kern_hammock.S : random-data hammocks of every convergence type
# =============================================================================

#include "lv_test.h"

# Four convergent branches per element on bits 0 to 3 of a random word:
# an if-then, an if-else with a jumper, a taken path placed out of line
# that jumps back, and a backward branch that repeats its body once. s3
# counts the bodies through the branches and s6 the same bits without
# branching. Each hammock holds at most 12 instructions on its two paths
# together, jumps included.

#define ELEMENTS  256
#ifndef PASSES
#define PASSES    4
#endif

        .text
        .globl  test_main
test_main:

        la      s0, words
        li      s2, 0x9e3779b97f4a7c15
        li      s3, 0
        li      s6, 0
        li      s4, PASSES
        TEST_CASE(1)

# New random words for every pass, so that no pass repeats the directions
# of an earlier one
pass:
        li      t0, ELEMENTS
        mv      t3, s0
1:      XORSHIFT(s2)
        sd      s2, 0(t3)
        addi    t3, t3, 8
        addi    t0, t0, -1
        bnez    t0, 1b

        mv      s1, s0
        li      s5, ELEMENTS
element:
        ld      s7, 0(s1)
        andi    t0, s7, 15
        srli    t1, t0, 1
        andi    t1, t1, 5
        sub     t0, t0, t1
        andi    t1, t0, 3
        srli    t0, t0, 2
        andi    t0, t0, 3
        add     t0, t0, t1
        add     s6, s6, t0

# If-then, six instructions
        andi    t0, s7, 1
        beqz    t0, join_one
        addi    s3, s3, 1
        add     a0, a0, s7
        xor     a1, a1, a0
        srli    a2, a1, 3
        add     a3, a3, a2
        andi    a4, a3, 0xff
join_one:

# If-else, seven instructions and the jump, then four
        andi    t0, s7, 2
        beqz    t0, else_two
        addi    s3, s3, 1
        slli    a0, a0, 1
        add     a1, a1, s7
        xor     a2, a2, a1
        srli    a3, a2, 5
        or      a4, a4, a3
        addi    a5, a5, 3
        j       join_two
else_two:
        addi    a0, a0, -3
        xor     a1, a1, s7
        srli    a2, a2, 1
        add     a3, a3, a1
join_two:

# Taken path out of line, jumping back to the join
        andi    t0, s7, 4
        bnez    t0, cold_three
        addi    a5, a5, 1
        xor     a0, a0, a5
        add     a1, a1, a0
        srli    a2, a1, 2
join_three:

# Backward branch repeating its body when bit 3 is set
        srli    t2, s7, 3
        andi    t2, t2, 1
        add     s3, s3, t2
back_four:
        add     a3, a3, s7
        xor     a4, a4, a3
        srli    a5, a4, 7
        addi    a0, a0, 1
        addi    t2, t2, -1
        bgez    t2, back_four

        addi    s1, s1, 8
        addi    s5, s5, -1
        bnez    s5, element
        addi    s4, s4, -1
        bnez    s4, pass

        CHECKR(s3, s6)
        li      a0, 0
        ret

cold_three:
        addi    s3, s3, 1
        sub     a5, a5, s7
        and     a0, a0, a5
        or      a1, a1, a0
        slli    a2, a2, 3
        xor     a3, a3, a2
        j       join_three

        .bss
        .balign 64
words:
        .skip   ELEMENTS * 8
