# =============================================================================
# flush_pair.S : back-end redirects one cycle after another flush
# =============================================================================

#include "lv_test.h"

# Each copy runs k dependent adds and an ECALL in S mode, untranslated, and
# ends its run through lv_enter. A taken branch behind the ECALL has no BTB
# slot, so it resolves as a misprediction while the ECALL waits for the adds,
# and the redirect goes to a ring of calls that p1 and p2 predict apart. As k
# grows, the trap of the ECALL falls one cycle after the branch's flush or
# after a p1 or p2 override on the way round the ring.

#define COPIES      24
#define ARGUMENT    500
#define S_STACK     0x80c00000

        .macro  COPY k
        .balign 64
copy_\k:
        .rept   \k
        FULL(addi a0, a0, 1)
        .endr
        ecall
        beq     zero, zero, ring
        .endm

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -32
        sd      ra, 0(sp)
        sd      s0, 8(sp)
        sd      s1, 16(sp)

# Train the ring twice, so the main BTB holds every call, jump and return
        TEST_CASE(1)
        call    ring
        call    ring

# One run of each copy. The result is the argument plus k, and the trap
# is the copy's ECALL from S mode.
        la      s0, copy_table
        li      s1, 0
1:      ld      a0, 0(s0)
        li      a1, 1
        li      a2, 0
        li      a3, ARGUMENT
        li      a4, S_STACK
        call    lv_enter
        TEST_CASE(2)
        addi    t0, s1, ARGUMENT
        CHECKR(a0, t0)
        TEST_CASE(3)
        CHECK_CAUSE(CAUSE_ECALL_S)
        ld      t0, 0(s0)
        slli    t1, s1, 2
        add     t0, t0, t1
        ld      t5, lv_last_epc
        CHECKR(t5, t0)
        addi    s0, s0, 8
        addi    s1, s1, 1
        li      t0, COPIES
        bltu    s1, t0, 1b

# A return whose BTB target is the first call's return address, while p2
# returns to the block 32 bytes further on. p1 fetches that first block,
# which the p2 override drops in the cycle in which the cache offers it, and
# the block at the correct return address reuses its FTQ index and starts
# at its end.
        TEST_CASE(4)
        li      s1, 200
        li      t1, 0
2:      jal     ra, ret_leaf
ret_first:
        .rept   7
        FULL(addi t1, t1, 1)
        .endr
        FULL(jal ra, ret_leaf)
ret_second:
        addi    s1, s1, -1
        bnez    s1, 2b
        CHECK(t1, 1400)

        ld      ra, 0(sp)
        ld      s0, 8(sp)
        ld      s1, 16(sp)
        addi    sp, sp, 32
        li      a0, 0
        ret

# Ring of 32 blocks, twice what the L0 BTB holds. Each calls one shared
# return through t0, whose BTB target is the first call's, so p1 misses
# every block and p2 corrects every return.
        .balign 64
ring:
        .irp    n, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
        jal     t0, ring_return
        j       ring_\n
        .balign 32
ring_\n:
        .endr
        ret

ring_return:
        jr      t0

ret_leaf:
        ret

        .irp    k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
        COPY    \k
        .endr

        .section .rodata
        .balign 8
copy_table:
        .irp    k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
        .dword  copy_\k
        .endr
