# =============================================================================
# kern_loop_slow.S : nested loop for a slow, out-of-order back end
# =============================================================================

#include "lv_test.h"

# An inner loop of TRIP trips runs inside an outer loop. The outer head is
# placed at offset 0x240 from a 1 KiB boundary, so the inner back edge, the
# outer back edge and the store to tohost that ends the program share the
# fetch block of the inner head. The round count gives about 65,600 retired
# instructions at any trip count.

#ifndef TRIP
#define TRIP    40
#endif
#define ROUNDS  (65600 / (4 * TRIP + 4))

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      x9, ROUNDS
        li      x11, 0
        li      x12, 0
        li      x20, 0
        la      s0, tohost
        li      a5, 1
        j       outer

        .balign 1024
        .fill   0x240 / 2, 2, 0x0001
outer:  FULL(addi x20, x20, 1)
        FULL(addi x10, x0, TRIP)
1:      FULL(addi x11, x11, 1)
        FULL(addi x12, x12, 3)
        FULL(addi x10, x10, -1)
        FULL(bne x10, x0, 1b)
        FULL(addi x9, x9, -1)
        FULL(bne x9, x0, outer)
        c.sd    a5, 0(s0)
        c.j     .
