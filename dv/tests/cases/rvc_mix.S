# =============================================================================
# rvc_mix.S : every RV64C instruction mixed with 32-bit code
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -64
        sd      ra, 56(sp)

# Register-immediate forms
        TEST_CASE(1)
        c.li    a0, -32
        c.addi  a0, 31
        CHECK(a0, -1)
        c.lui   a1, 0xfffe1
        CHECK(a1, 0xfffffffffffe1000)
        c.lui   a2, 1
        c.addiw a2, -1
        CHECK(a2, 0xfff)
        c.slli  a2, 52
        c.srai  a2, 60
        CHECK(a2, -1)
        c.srli  a2, 56
        CHECK(a2, 0xff)
        c.andi  a2, -16
        CHECK(a2, 0xf0)
        c.nop

# Register-register forms
        TEST_CASE(2)
        li      a3, 0x0ff0
        li      a4, 0x00ff
        c.mv    a5, a3
        c.add   a5, a4
        CHECK(a5, 0x10ef)
        c.mv    a5, a3
        c.sub   a5, a4
        CHECK(a5, 0x0ef1)
        c.mv    a5, a3
        c.xor   a5, a4
        CHECK(a5, 0x0f0f)
        c.mv    a5, a3
        c.or    a5, a4
        CHECK(a5, 0x0fff)
        c.mv    a5, a3
        c.and   a5, a4
        CHECK(a5, 0x00f0)
        li      a3, 0x7fffffff
        c.li    a4, 1
        c.addw  a3, a4
        CHECK(a3, 0xffffffff80000000)
        c.subw  a3, a4
        CHECK(a3, 0x7fffffff)

# Stack pointer forms
        TEST_CASE(3)
        c.addi16sp sp, -64
        c.addi4spn a0, sp, 16
        addi    a1, sp, 16
        CHECKR(a0, a1)
        li      a2, 0x123456789abcdef0
        c.sdsp  a2, 8(sp)
        c.swsp  a2, 16(sp)
        c.ldsp  a3, 8(sp)
        CHECKR(a2, a3)
        c.lwsp  a4, 16(sp)
        CHECK(a4, 0xffffffff9abcdef0)
        li      t0, 0x4000000000000000
        fmv.d.x fa0, t0
        c.fsdsp fa0, 24(sp)
        c.fldsp fa1, 24(sp)
        fmv.x.d a5, fa1
        CHECKR(a5, t0)
        c.addi16sp sp, 64

# Register-based loads and stores
        TEST_CASE(4)
        la      a0, table
        li      a1, -3
        c.sd    a1, 0(a0)
        c.sw    a1, 8(a0)
        c.ld    a2, 0(a0)
        CHECK(a2, -3)
        c.lw    a3, 8(a0)
        CHECK(a3, -3)
        lwu     a4, 8(a0)
        CHECK(a4, 0xfffffffd)
        c.fsd   fa0, 16(a0)
        c.fld   fa2, 16(a0)
        fmv.x.d a5, fa2
        CHECK(a5, 0x4000000000000000)

# Compressed branches in both directions
        TEST_CASE(5)
        c.li    a0, 0
        c.li    a1, 5
1:      c.addi  a0, 2
        c.addi  a1, -1
        c.bnez  a1, 1b
        CHECK(a0, 10)
        c.beqz  a1, 2f
        j       lv_fail
2:      c.bnez  a1, 3f
        c.j     4f
3:      j       lv_fail
4:

# Compressed jumps and links
        TEST_CASE(6)
        la      a2, leaf
        c.li    a0, 0
        c.jalr  a2
        CHECK(a0, 7)
        la      a3, 5f
        c.jr    a3
        j       lv_fail
5:      c.li    a0, 0
        call    leaf
        CHECK(a0, 7)

# Alternating lengths across several fetch blocks
        TEST_CASE(7)
        c.li    s1, 0
        li      t0, 40
6:      c.addi  s1, 1
        addi    s1, s1, 2
        c.addi  s1, 3
        addi    s1, s1, 4
        c.slli  s1, 1
        srli    s1, s1, 1
        c.addi  t0, -1
        bnez    t0, 6b
        CHECK(s1, 400)

        ld      ra, 56(sp)
        addi    sp, sp, 64
        li      a0, 0
        ret

# Leaf called through c.jalr, returns with c.jr
leaf:
        c.addi  a0, 7
        c.jr    ra

        .bss
        .balign 64
table:
        .skip   64
