# =============================================================================
# isa_ldst.S : loads and stores of every size and sign
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:
        la      s0, buffer

# Stores of every size
        TEST_CASE(1)
        li      a0, 0x8899aabbccddeeff
        sd      a0, 0(s0)
        li      a1, 0x81
        sb      a1, 8(s0)
        li      a1, 0x8281
        sh      a1, 10(s0)
        li      a1, 0x84838281
        sw      a1, 12(s0)
        ld      a2, 8(s0)
        CHECK(a2, 0x8483828182810081)

# Sign and zero extension
        TEST_CASE(2)
        lb      a3, 0(s0)
        CHECK(a3, -1)
        lbu     a3, 0(s0)
        CHECK(a3, 0xff)
        lh      a3, 2(s0)
        CHECK(a3, 0xffffffffffffccdd)
        lhu     a3, 2(s0)
        CHECK(a3, 0xccdd)
        lw      a3, 4(s0)
        CHECK(a3, 0xffffffff8899aabb)
        lwu     a3, 4(s0)
        CHECK(a3, 0x8899aabb)
        lb      a3, 1(s0)
        CHECK(a3, -18)

# Negative offsets and compressed forms
        TEST_CASE(3)
        addi    s1, s0, 64
        li      a0, 0x0102030405060708
        sd      a0, -56(s1)
        c.ld    a1, 8(s0)
        CHECKR(a0, a1)
        c.lw    a2, 12(s0)
        CHECK(a2, 0x01020304)
        li      a3, -2
        c.sw    a3, 16(s0)
        c.sd    a3, 24(s0)
        lw      a4, 16(s0)
        CHECK(a4, -2)
        ld      a5, 24(s0)
        CHECK(a5, -2)

# Stack-relative compressed forms
        TEST_CASE(4)
        addi    sp, sp, -32
        li      a0, 0x1122334455667788
        c.sdsp  a0, 0(sp)
        c.swsp  a0, 8(sp)
        c.ldsp  a1, 0(sp)
        c.lwsp  a2, 8(sp)
        addi    sp, sp, 32
        CHECKR(a0, a1)
        CHECK(a2, 0x55667788)

# Store to load forwarding with partial overlap
        TEST_CASE(5)
        li      a0, -1
        sd      a0, 32(s0)
        sb      zero, 35(s0)
        ld      a1, 32(s0)
        CHECK(a1, 0xffffffff00ffffff)
        sh      zero, 38(s0)
        lw      a2, 36(s0)
        CHECK(a2, 0x0000ffff)

# Pointer chase
        TEST_CASE(6)
        addi    a0, s0, 64
        addi    a1, s0, 80
        addi    a2, s0, 96
        sd      a1, 0(a0)
        sd      a2, 0(a1)
        sd      a0, 0(a2)
        li      t0, 100
        mv      a3, a0
1:      ld      a3, 0(a3)
        addi    t0, t0, -1
        bnez    t0, 1b
        CHECKR(a3, a1)

# Ordering fences between stores and loads
        TEST_CASE(8)
        li      a0, 0x77
        sd      a0, 320(s0)
        fence   w, r
        ld      a1, 320(s0)
        fence
        fence.tso
        fence   rw, w
        CHECKR(a0, a1)

# Store with a data-dependent address
        TEST_CASE(7)
        li      t0, 0
        li      t1, 16
2:      slli    t2, t0, 3
        add     t2, t2, s0
        sd      t0, 128(t2)
        addi    t0, t0, 1
        bne     t0, t1, 2b
        ld      a0, 128+15*8(s0)
        CHECK(a0, 15)
        ld      a1, 128+7*8(s0)
        CHECK(a1, 7)

        li      a0, 0
        ret

        .bss
        .balign 64
buffer:
        .skip   512
