# =============================================================================
# fence_i.S : self-modifying code made visible by FENCE.I
# =============================================================================

#include "lv_test.h"

#define ADDI_A0(imm)  ((((imm) & 0xfff) << 20) | 0x00050513)
#define RET           0x00008067
#define C_ADDI_A0_1   0x0505
#define C_JR_RA       0x8082

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        la      s0, code_buffer

# Write a function, synchronize, call it
        TEST_CASE(1)
        li      t0, ADDI_A0(5)
        sw      t0, 0(s0)
        li      t0, RET
        sw      t0, 4(s0)
        fence.i
        li      a0, 10
        jalr    s0
        CHECK(a0, 15)

# Patch the immediate of code that has already run
        TEST_CASE(2)
        li      t0, ADDI_A0(-7)
        sw      t0, 0(s0)
        fence.i
        li      a0, 10
        jalr    s0
        CHECK(a0, 3)

# New code every iteration of a loop
        TEST_CASE(3)
        li      s1, 1
        li      a0, 0
1:      slli    t0, s1, 20
        li      t1, 0x00050513
        or      t0, t0, t1
        sw      t0, 0(s0)
        fence.i
        jalr    s0
        addi    s1, s1, 1
        li      t2, 11
        bne     s1, t2, 1b
        CHECK(a0, 55)

# Straddling instruction at a block end, upper half patched alone
        TEST_CASE(4)
        addi    s2, s0, 64
        li      t0, C_ADDI_A0_1
        li      t1, 0
2:      add     t2, s2, t1
        sh      t0, 0(t2)
        addi    t1, t1, 2
        li      t3, 30
        bne     t1, t3, 2b
        li      t0, ADDI_A0(0x100)
        sh      t0, 30(s2)
        srli    t0, t0, 16
        sh      t0, 32(s2)
        li      t0, C_JR_RA
        sh      t0, 34(s2)
        fence.i
        li      a0, 0
        jalr    s2
        CHECK(a0, 0x10f)
        li      t0, ADDI_A0(0x200)
        srli    t0, t0, 16
        sh      t0, 32(s2)
        fence.i
        li      a0, 0
        jalr    s2
        CHECK(a0, 0x20f)

# Compressed code replacing 32-bit code
        TEST_CASE(5)
        li      t0, C_ADDI_A0_1
        sh      t0, 0(s0)
        li      t0, C_JR_RA
        sh      t0, 2(s0)
        fence.i
        li      a0, 41
        jalr    s0
        CHECK(a0, 42)

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .data
        .balign 64
code_buffer:
        .skip   128
