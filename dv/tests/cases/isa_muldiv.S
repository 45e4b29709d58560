# =============================================================================
# isa_muldiv.S : RV64M multiply and divide, corner operands
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:

# Multiply
        TEST_CASE(1)
        li      a0, 0x123456789
        li      a1, -3
        mul     a2, a0, a1
        CHECK(a2, 0xfffffffc962fc965)
        mulh    a3, a0, a1
        CHECK(a3, -1)
        mulhu   a4, a0, a1
        CHECK(a4, 0x123456788)
        mulhsu  a5, a1, a0
        CHECK(a5, -1)
        li      a6, 0x8000000000000000
        mulh    a7, a6, a6
        CHECK(a7, 0x4000000000000000)
        mulhsu  a7, a6, a6
        CHECK(a7, 0xc000000000000000)

# Word multiply
        TEST_CASE(2)
        li      a0, 0x0000000080000000
        li      a1, 3
        mulw    a2, a0, a1
        CHECK(a2, 0xffffffff80000000)
        li      a3, 0xffffffff00010001
        mulw    a4, a3, a3
        CHECK(a4, 0x20001)

# Divide and remainder
        TEST_CASE(3)
        li      a0, -7
        li      a1, 2
        div     a2, a0, a1
        CHECK(a2, -3)
        rem     a3, a0, a1
        CHECK(a3, -1)
        divu    a4, a0, a1
        CHECK(a4, 0x7ffffffffffffffc)
        remu    a5, a0, a1
        CHECK(a5, 1)

# Divide by zero
        TEST_CASE(4)
        li      a0, 42
        div     a2, a0, zero
        CHECK(a2, -1)
        divu    a3, a0, zero
        CHECK(a3, -1)
        rem     a4, a0, zero
        CHECK(a4, 42)
        remu    a5, a0, zero
        CHECK(a5, 42)

# Signed overflow
        TEST_CASE(5)
        li      a0, 0x8000000000000000
        li      a1, -1
        div     a2, a0, a1
        CHECKR(a2, a0)
        rem     a3, a0, a1
        CHECK(a3, 0)

# Word divide
        TEST_CASE(6)
        li      a0, 0xffffffff80000000
        li      a1, -1
        divw    a2, a0, a1
        CHECK(a2, 0xffffffff80000000)
        remw    a3, a0, a1
        CHECK(a3, 0)
        li      a4, 0x00000000fffffff9
        li      a5, 2
        divuw   a6, a4, a5
        CHECK(a6, 0x7ffffffc)
        remuw   a7, a4, a5
        CHECK(a7, 1)
        divw    a6, a4, a5
        CHECK(a6, -3)
        remw    a7, a4, a5
        CHECK(a7, -1)
        divuw   a6, a4, zero
        CHECK(a6, -1)
        remw    a7, a4, zero
        CHECK(a7, -7)

# Back-to-back dependent multiplies
        TEST_CASE(7)
        li      a0, 3
        mul     a0, a0, a0
        mul     a0, a0, a0
        mul     a0, a0, a0
        mul     a0, a0, a0
        CHECK(a0, 43046721)
        li      a1, 43046721
        li      a2, 81
        divu    a3, a1, a2
        divu    a3, a3, a2
        CHECK(a3, 6561)

        li      a0, 0
        ret
