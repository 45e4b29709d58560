# =============================================================================
# kern_loop_edge.S : loop back edges sharing a block with the program end
# =============================================================================

#include "lv_test.h"

# Eight counted loops run inside an outer loop. The last loop's back edge,
# the outer back edge and the store to tohost that ends the program share
# one fetch block with a jump that never retires. The outer loop counts its
# rounds in s9 and checks the body count s6 at the top of every round.

#define ROUNDS  40
#define BODIES  (16 + 32 + 7 + 32 + 5 + 6 + 52 + 13)

        .macro  COUNTED trip
        li      t1, \trip
1:      FULL(addi s6, s6, 1)
        FULL(xor s7, s7, t1)
        FULL(addi t1, t1, -1)
        FULL(bnez t1, 1b)
        .endm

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

        # Align the last loop's head, so that its block holds both back
        # edges, the store and the jump
        .balign 32
round:
        CHECKR(s6, s8)
        li      t2, BODIES
        add     s8, s8, t2
        COUNTED 16
        COUNTED 32
        COUNTED 7
        COUNTED 32
        COUNTED 5
        COUNTED 6
        COUNTED 52
        li      t1, 13
        .balign 32
2:      FULL(addi s6, s6, 1)
        FULL(xor s7, s7, t1)
        FULL(addi t1, t1, -1)
        FULL(bnez t1, 2b)
        FULL(addi s9, s9, -1)
        FULL(bnez s9, round)
        c.sd    a5, 0(s0)
        c.j     .
