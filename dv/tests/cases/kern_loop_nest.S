# =============================================================================
# kern_loop_nest.S : nested loop whose back edges share the program end block
# =============================================================================

#include "lv_test.h"

# An inner loop of 13 trips runs inside an outer loop. The inner back edge,
# the outer back edge and the store to tohost that ends the program share
# one fetch block with a jump that never retires. The outer loop checks the
# body count s6 at the top of every round.

#define ROUNDS  400
#define TRIP    13

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      s6, 0
        li      s7, 0
        li      s8, 0
        li      s9, ROUNDS
        la      s0, tohost
        li      a5, 1

        .balign 32
round:
        CHECKR(s6, s8)
        addi    s8, s8, TRIP
        li      t1, TRIP
        .balign 32
1:      FULL(addi s6, s6, 1)
        FULL(xor s7, s7, t1)
        FULL(addi t1, t1, -1)
        FULL(bnez t1, 1b)
        FULL(addi s9, s9, -1)
        FULL(bnez s9, round)
        c.sd    a5, 0(s0)
        c.j     .
