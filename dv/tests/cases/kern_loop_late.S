# =============================================================================
# kern_loop_late.S : loop block fetched one cycle behind its prediction
# =============================================================================

#include "lv_test.h"

# A counted loop of 13 trips runs in an outer loop of 300 rounds. Its block
# holds the back edge, the exit branch of the round and a jump that never
# retires. The block that enters the loop ends in a 32-bit jump on its last
# halfword, so the rest fetch puts fetch one cycle behind the predictor and
# the loop block reaches the aligner in its own p2 cycle.
#
# The bimodal set of the loop block is shared with a block whose two branches
# are taken once and then fall through, so the quick direction of the back
# edge is mostly not taken and p2 takes it with the loop predictor. The
# instructions after the back edge are then off the predicted path, and the
# jump among them must not cost the back edge its p2 direction.

#define ROUNDS  300
#define TRIP    13
#define YTRIP   5

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      s6, 0
        li      s8, 0
        li      s9, ROUNDS
        li      s5, 1
        j       round

        # Bimodal set 4, the same as that of yblk
        .balign 16384
xblk:
        FULL(addi s6, s6, 1)
        FULL(addi t1, t1, -1)
        FULL(bnez t1, xblk)
        FULL(bnez s5, after)
        c.j     .

        .balign 32
round:
        addi    s8, s8, TRIP
        li      t1, TRIP
        PAD_TO(round, 30)
        FULL(jal x0, xblk)
after:
        CHECKR(s6, s8)
        li      t2, YTRIP
        li      s10, YTRIP
        li      s11, YTRIP - 1
        j       yblk

        # xblk plus 0x2002 flips bit 1 and bit 13 of the block start, which
        # the bimodal index XORs together
        .balign 8192
        c.nop
yblk:
        FULL(beq t2, s10, 1f)
1:      FULL(beq t2, s11, 2f)
2:      FULL(addi t2, t2, -1)
        FULL(nop)
        FULL(nop)
        FULL(nop)
        FULL(nop)
        FULL(nop)
        FULL(bnez t2, yblk)
        addi    s9, s9, -1
        bnez    s9, round
        CHECK(s6, TRIP * ROUNDS)
        li      a0, 0
        ret
