# =============================================================================
# csr_counts.S : mispredicted coroutine swaps between random hammocks
# =============================================================================

#include "lv_test.h"

# Every turn enters one of two coroutines, picked by a random bit without a
# branch, through jalr ra, 0(t0). That swap pops the return-stack entry that
# the last coroutine's swap back (jalr t0, 0(ra)) pushed, which points into
# the alignment padding after it, so every entry mispredicts. A hammock on
# another random bit ahead of the swap opens regions whose statuses meet the
# flushes of the swaps.

#define TURNS   4000

        .text
        .globl  test_main
test_main:
        mv      s11, ra
        li      s2, 0x2545f4914f6cdd1d
        li      s3, 0
        li      s4, 0
        li      s5, TURNS
        li      s6, 0
        la      s7, coro_one
        la      s8, coro_two
        sub     s9, s7, s8
        TEST_CASE(1)

turn:
        XORSHIFT(s2)
        andi    t1, s2, 1
        add     s6, s6, t1

# Hammock on bit 1
        andi    t2, s2, 2
        beqz    t2, join
        addi    a0, a0, 1
        xor     a1, a1, a0
        add     a2, a2, a1
        srli    a3, a2, 3
        add     a4, a4, a3
join:

# Coroutine one for a set bit 0, else coroutine two
        neg     t3, t1
        and     t3, t3, s9
        add     t0, s8, t3
        jalr    ra, 0(t0)
        addi    s5, s5, -1
        bnez    s5, turn

        CHECKR(s3, s6)
        add     t4, s3, s4
        CHECK(t4, TURNS)
        mv      ra, s11
        li      a0, 0
        ret

        .balign 64
coro_one:
        addi    s3, s3, 1
        jalr    t0, 0(ra)

        .balign 64
coro_two:
        addi    s4, s4, 1
        jalr    t0, 0(ra)
        .balign 64
