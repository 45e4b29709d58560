# =============================================================================
# hist_deep.S : history repair behind hundreds of resolved branches
# =============================================================================

#include "lv_test.h"

# Each pass loads a random bit, divides it by one DIVIDES times in a
# dependent chain and branches on the result. Behind it runs a chain of
# CHAIN blocks, each a not-taken branch followed by a taken one, which
# resolve at once and fill the ROB and the FTQ with about 416 shifted
# history bits. When the chain completes, the random branch resolves and,
# when mispredicted, repairs the history from a checkpoint taken before
# all of those bits. The chain runs once with its first branches taken and
# WARMUP times as measured, so that the target buffer holds both slots of
# every block and the direction predictor knows them.

#define PASSES      16
#define CHAIN       240
#define WARMUP      6
#define DIVIDES     28
#define STRIDE      8

        .text
        .globl  test_main
test_main:
        mv      s11, ra

# Random bits, s4 counts the zeros
        la      s7, bits
        li      s2, 0x2545f4914f6cdd1d
        li      s4, 0
        li      t1, PASSES
1:      XORSHIFT_WITH(s2, t0)
        srli    t2, s2, 31
        andi    t2, t2, 1
        seqz    t0, t2
        add     s4, s4, t0
        sd      t2, 0(s7)
        li      t0, STRIDE
        add     s7, s7, t0
        addi    t1, t1, -1
        bnez    t1, 1b

# Target buffer and predictor warm-up
        li      s1, 1
        call    chain
        li      s1, 0
        li      s5, WARMUP
3:      call    chain
        addi    s5, s5, -1
        bnez    s5, 3b

        TEST_CASE(1)
        li      s8, 1
        li      s3, 0
        la      s7, bits
        li      s10, PASSES
pass:
        ld      t6, 0(s7)
        .rept   DIVIDES
        divu    t6, t6, s8
        .endr
        bnez    t6, 2f
        addi    s3, s3, 1
2:      call    chain
        li      t0, STRIDE
        add     s7, s7, t0
        addi    s10, s10, -1
        bnez    s10, pass

        CHECKR(s3, s4)
        mv      ra, s11
        li      a0, 0
        ret

chain:
        .rept   CHAIN
        bnez    s1, 1f
1:      beqz    zero, 2f
2:
        .endr
        ret

        .bss
        .balign 8
bits:
        .skip   PASSES * STRIDE
