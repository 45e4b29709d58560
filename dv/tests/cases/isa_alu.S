# =============================================================================
# isa_alu.S : RV64I integer arithmetic, logic and shifts
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:

# Add and subtract
        TEST_CASE(1)
        li      a0, 0x7fffffffffffffff
        li      a1, 1
        add     a2, a0, a1
        CHECK(a2, 0x8000000000000000)
        sub     a3, a1, a0
        CHECK(a3, 0x8000000000000002)
        addi    a4, a0, -2048
        CHECK(a4, 0x7ffffffffffff7ff)

# Word forms sign-extend bit 31
        TEST_CASE(2)
        li      a0, 0x000000007fffffff
        addiw   a1, a0, 1
        CHECK(a1, 0xffffffff80000000)
        li      a2, 0x123456789
        addw    a3, a2, a2
        CHECK(a3, 0x468acf12)
        subw    a4, zero, a0
        CHECK(a4, 0xffffffff80000001)
        sext.w  a5, a2
        CHECK(a5, 0x23456789)

# Logic
        TEST_CASE(3)
        li      a0, 0xff00ff00ff00ff00
        li      a1, 0x0ff00ff00ff00ff0
        and     a2, a0, a1
        CHECK(a2, 0x0f000f000f000f00)
        or      a3, a0, a1
        CHECK(a3, 0xfff0fff0fff0fff0)
        xor     a4, a0, a1
        CHECK(a4, 0xf0f0f0f0f0f0f0f0)
        andi    a5, a0, -256
        CHECK(a5, 0xff00ff00ff00ff00)
        ori     a5, a1, 0x00f
        CHECK(a5, 0x0ff00ff00ff00fff)
        xori    a5, a0, -1
        CHECK(a5, 0x00ff00ff00ff00ff)

# Shifts
        TEST_CASE(4)
        li      a0, 0x8000000000000001
        slli    a1, a0, 63
        CHECK(a1, 0x8000000000000000)
        srli    a2, a0, 63
        CHECK(a2, 1)
        srai    a3, a0, 62
        CHECK(a3, -2)
        li      t0, 65
        sll     a4, a0, t0
        CHECK(a4, 0x0000000000000002)
        srl     a5, a0, t0
        CHECK(a5, 0x4000000000000000)
        sra     a6, a0, t0
        CHECK(a6, 0xc000000000000000)

# Word shifts
        TEST_CASE(5)
        li      a0, 0x00000000f0000001
        slliw   a1, a0, 3
        CHECK(a1, 0xffffffff80000008)
        srliw   a2, a0, 4
        CHECK(a2, 0x0f000000)
        sraiw   a3, a0, 4
        CHECK(a3, 0xffffffffff000000)
        li      t0, 33
        sllw    a4, a0, t0
        CHECK(a4, 0xffffffffe0000002)
        srlw    a5, a0, t0
        CHECK(a5, 0x78000000)
        sraw    a6, a0, t0
        CHECK(a6, 0xfffffffff8000000)

# Compares
        TEST_CASE(6)
        li      a0, -5
        li      a1, 3
        slt     a2, a0, a1
        CHECK(a2, 1)
        sltu    a3, a0, a1
        CHECK(a3, 0)
        slti    a4, a1, -1
        CHECK(a4, 0)
        sltiu   a5, a1, -1
        CHECK(a5, 1)
        seqz    a6, zero
        CHECK(a6, 1)
        snez    a7, a0
        CHECK(a7, 1)

# Upper immediates
        TEST_CASE(7)
        lui     a0, 0x80000
        CHECK(a0, 0xffffffff80000000)
        lui     a1, 0x12345
        CHECK(a1, 0x12345000)
1:      auipc   a2, 0
        la      a3, 1b
        CHECKR(a2, a3)
2:      auipc   a4, 0xfffff
        li      t0, 0x1000
        add     a4, a4, t0
        la      a3, 2b
        CHECKR(a4, a3)

# Writes to x0 are dropped
        TEST_CASE(8)
        addi    zero, zero, 5
        lui     zero, 1
        mv      a0, zero
        CHECK(a0, 0)

# Dependent chain through every integer register
        TEST_CASE(9)
        li      t1, 1
        add     t2, t1, t1
        add     s0, t2, t1
        add     s1, s0, t2
        add     a0, s1, s0
        add     a1, a0, s1
        add     a2, a1, a0
        add     a3, a2, a1
        add     a4, a3, a2
        add     a5, a4, a3
        add     a6, a5, a4
        add     a7, a6, a5
        add     s2, a7, a6
        add     s3, s2, a7
        add     s4, s3, s2
        add     s5, s4, s3
        add     s6, s5, s4
        add     s7, s6, s5
        add     s8, s7, s6
        add     s9, s8, s7
        add     s10, s9, s8
        add     s11, s10, s9
        add     t3, s11, s10
        add     t4, t3, s11
        add     t5, t4, t3
        CHECK(t5, 121393)

        li      a0, 0
        ret
