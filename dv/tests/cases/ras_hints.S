# =============================================================================
# ras_hints.S : JAL and JALR return-stack hints of every register form
# =============================================================================

#include "lv_test.h"

# Each case runs its calls from two sites in turn, so that every return goes
# back to a different place each time and only the return stack predicts it.
# The return stack steers a block only when the block reaches p2 before fetch
# takes it, so straight-line work (WORK) lets the queue run ahead of fetch
# before every call and return. Each return is checked after its first four
# resolutions, so twelve coroutine turns leave eight checked ones at every
# PC. The calls take 32 passes, because the later ones also redirect to
# straddling instructions (CP5).

#define PASSES  32
#define TURNS   12

        .macro  LOOP_SETUP count
        li      s2, \count
        li      s3, 0
        .endm

        .macro  WORK
        .option push
        .option norvc
        .rept   192
        addi    a5, a5, 1
        .endr
        .option pop
        .endm

        .text
        .globl  test_main
test_main:
        mv      s11, ra

# Pop with a link source and a destination other than x0 (jalr t1, 0(ra))
        TEST_CASE(1)
        LOOP_SETUP PASSES
        li      s4, 0
1:      WORK
        jal     ra, pop_t1
        addi    s3, s3, 1
        WORK
        jal     ra, pop_t1
        addi    s3, s3, 2
        addi    s2, s2, -1
        bnez    s2, 1b
        CHECK(s3, PASSES * 3)
        CHECK(s4, PASSES * 2)

# Calls through x5 (jal t0), returns through x5 in both encodings
        TEST_CASE(2)
        LOOP_SETUP PASSES
2:      WORK
        jal     t0, pop_t0_full
        addi    s3, s3, 1
        WORK
        jal     t0, pop_t0_short
        addi    s3, s3, 2
        addi    s2, s2, -1
        bnez    s2, 2b
        CHECK(s3, PASSES * 3)

# Push with a link destination and another source, in both link registers
        TEST_CASE(3)
        LOOP_SETUP PASSES
        la      s5, leaf_ra_a
        la      s6, leaf_ra_b
        la      s7, leaf_t0
3:      mv      t2, s5
        WORK
        jalr    ra, 0(t2)
        addi    s3, s3, 1
        mv      t2, s6
        WORK
        jalr    ra, 0(t2)
        addi    s3, s3, 2
        mv      t2, s7
        WORK
        jalr    t0, 0(t2)
        addi    s3, s3, 4
        addi    s2, s2, -1
        bnez    s2, 3b
        CHECK(s3, PASSES * 7)

# Push only when both registers are the same link register. The outer
# return is predicted right only if the inner call kept the stack below it.
        TEST_CASE(4)
        LOOP_SETUP PASSES
4:      WORK
        jal     ra, same_ra
        addi    s3, s3, 1
        WORK
        jal     ra, same_t0
        addi    s3, s3, 2
        WORK
        jal     ra, same_short
        addi    s3, s3, 4
        addi    s2, s2, -1
        bnez    s2, 4b
        CHECK(s3, PASSES * 7)

# Coroutine swaps (jalr ra, 0(t0) and jalr t0, 0(ra)): pop, then push. Every
# run has its own copy of the code, because the first turn of a run goes to
# another place than the later ones, and is called from coro_outer, whose
# return needs the entry below the swaps.
        TEST_CASE(5)
        li      s8, 0
        li      s9, 0
        la      s7, coro_table_full
        LOOP_SETUP 8
5:      WORK
        ld      t2, 0(s7)
        jal     ra, coro_outer
        addi    s7, s7, 8
        addi    s2, s2, -1
        bnez    s2, 5b
        CHECK(s8, 8 * (TURNS - 1))
        CHECK(s9, 8 * TURNS)

# The same with the compressed form c.jalr t0 in the second coroutine
        TEST_CASE(6)
        li      s8, 0
        li      s9, 0
        la      s7, coro_table_short
        LOOP_SETUP 8
6:      WORK
        ld      t2, 0(s7)
        jal     ra, coro_outer
        addi    s7, s7, 8
        addi    s2, s2, -1
        bnez    s2, 6b
        CHECK(s8, 8 * (TURNS - 1))
        CHECK(s9, 8 * TURNS)

        mv      ra, s11
        li      a0, 0
        WORK
        ret

# =============================================================================
# Callees
# =============================================================================

        .balign 64
pop_t1:
        addi    s4, s4, 1
        WORK
        FULL(jalr t1, 0(ra))

        .balign 64
pop_t0_full:
        addi    s3, s3, 8
        addi    s3, s3, -8
        WORK
        FULL(jalr zero, 0(t0))

        .balign 64
pop_t0_short:
        nop
        WORK
        c.jr    t0

        .balign 64
leaf_ra_a:
        WORK
        FULL(jalr zero, 0(ra))

        .balign 64
leaf_ra_b:
        nop
        WORK
        c.jr    ra

        .balign 64
leaf_t0:
        WORK
        FULL(jalr zero, 0(t0))

# Outer functions that call a leaf with jalr ra, 0(ra) and its relatives
        .balign 64
same_ra:
        mv      s5, ra
        la      ra, leaf_same
        WORK
        FULL(jalr ra, 0(ra))
        mv      ra, s5
        WORK
        ret

        .balign 64
same_t0:
        mv      s5, ra
        la      t0, leaf_same_t0
        WORK
        FULL(jalr t0, 0(t0))
        mv      ra, s5
        WORK
        ret

        .balign 64
same_short:
        mv      s5, ra
        la      ra, leaf_same
        WORK
        c.jalr  ra
        mv      ra, s5
        WORK
        ret

        .balign 64
leaf_same:
        WORK
        ret

        .balign 64
leaf_same_t0:
        WORK
        jr      t0

# Coroutine runs: coro_outer calls one copy through t2, and each copy runs
# TURNS turns of its second coroutine
        .balign 64
coro_outer:
        mv      s6, ra
        WORK
        jalr    ra, 0(t2)
        mv      ra, s6
        WORK
        ret

        .macro  CORO_COPY name, short
        .balign 64
\name:
        mv      s5, ra
        li      s4, TURNS * 2
        li      s10, 0
        WORK
        jal     t0, \name\()_b
\name\()_a:
        bnez    s10, 2f
        addi    s8, s8, 1
        WORK
        FULL(jalr t0, 0(ra))
        j       \name\()_a
2:      mv      ra, s5
        WORK
        ret

        .balign 64
\name\()_b:
        addi    s9, s9, 1
        addi    s4, s4, -1
        li      t3, 1
        beq     s4, t3, 3f
        addi    s4, s4, -1
        WORK
        .if     \short
        c.jalr  t0
        .else
        FULL(jalr ra, 0(t0))
        .endif
        j       \name\()_b
3:      li      s10, 1
        WORK
        jr      t0
        .endm

        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7
        CORO_COPY coro_full_\n, 0
        CORO_COPY coro_short_\n, 1
        .endr

        .section .rodata
        .balign 8
coro_table_full:
        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7
        .dword  coro_full_\n
        .endr
coro_table_short:
        .irp    n, 0, 1, 2, 3, 4, 5, 6, 7
        .dword  coro_short_\n
        .endr
