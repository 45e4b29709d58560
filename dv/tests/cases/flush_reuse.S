# =============================================================================
# flush_reuse.S : FTQ indices reused after a partial flush
# =============================================================================

#include "lv_test.h"

# Loops whose 32-bit back edge lies on the last halfword of the block that
# starts at the loop head. The first fetch of each iteration predicts the
# fall-through, and the override that finds the taken back edge drops the
# fall-through block and its index, which the loop head then takes again.
#define LOOPS       8
#define PASSES      6

# Jumps on the last halfword of a block, found by predecode, whose target
# starts exactly 32 bytes after the block that completes them. That block is
# dropped and the target is fetched under its index.
#define JUMPS       32

        .macro  LOOP n, trips
        li      t0, \trips
        j       loop_\n
        .balign 64
        .skip   30
loop_\n:
        c.addi  t0, -1
        .rept   14
        c.addi  s1, 1
        .endr
        FULL(bnez t0, loop_\n)
        addi    s2, s2, \n
        .endm

        .macro  JUMP n
        j       jump_\n
        .balign 64
        .skip   2
jump_\n:
        .rept   15
        c.addi  s3, 1
        .endr
        FULL(jal zero, jump_\n + 64)
        .rept   15
        c.addi  s4, 1
        .endr
        addi    s3, s3, \n
        c.addi  s3, 3
        c.addi  s3, 5
        .endm

        .text
        .globl  test_main
test_main:
        li      s1, 0
        li      s2, 0
        li      s3, 0
        li      s4, 0

# Straddling back edges
        TEST_CASE(1)
        li      s5, PASSES
pass:
        LOOP    1, 5
        LOOP    2, 9
        LOOP    3, 3
        LOOP    4, 17
        LOOP    5, 2
        LOOP    6, 12
        LOOP    7, 7
        LOOP    8, 30
        addi    s5, s5, -1
        bnez    s5, pass
        CHECK(s1, PASSES * 14 * (5 + 9 + 3 + 17 + 2 + 12 + 7 + 30))
        CHECK(s2, PASSES * (1 + 2 + 3 + 4 + 5 + 6 + 7 + 8))

# Straddling jumps found by predecode
        TEST_CASE(2)
        .altmacro
        .set    n, 1
        .rept   JUMPS
        JUMP    %n
        .set    n, n + 1
        .endr
        CHECK(s3, JUMPS * 23 + JUMPS * (JUMPS + 1) / 2)
        CHECK(s4, 0)
        ret
