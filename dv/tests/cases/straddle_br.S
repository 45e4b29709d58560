# =============================================================================
# straddle_br.S : straddling 32-bit conditional branches, both directions
# =============================================================================

#include "lv_test.h"

#define ITERATIONS  64
#define PASSES      3

        .macro  CADDS count
        .rept   \count
        c.addi  s1, 1
        .endr
        .endm

        .text
        .globl  test_main
test_main:
        mv      s8, ra
        li      s1, 0
        li      s2, 0
        li      s5, 0
        li      s6, PASSES
        TEST_CASE(1)

# The first pass trains, the later ones are measured
pass_loop:
        li      a3, ITERATIONS
        li      a2, 0
        call    site_block_run
        li      a2, -1
        call    site_block_run
        li      a2, 0x5555
        slli    t0, a2, 16
        or      a2, a2, t0
        slli    t0, a2, 32
        or      a2, a2, t0
        mv      s7, a2
        call    site_block_run
        li      a2, 0
        call    site_line_run
        li      a2, -1
        call    site_line_run
        mv      a2, s7
        call    site_line_run
        addi    s6, s6, -1
        bnez    s6, pass_loop

# Taken 96 and not taken 96 times per site and pass
        TEST_CASE(2)
        CHECK(s5, 96 * 2 * PASSES)
        CHECK(s2, 2 * 96 * 2 * PASSES)
        CHECK(s1, 15 * 3 * ITERATIONS * 2 * PASSES)
        mv      ra, s8
        li      a0, 0
        ret

# Branch straddles the block end in the middle of a line
site_block_run:
        li      a4, 0
        andi    a0, a2, 1
        j       site_block
        .balign 64
site_block:
        CADDS   15
        FULL(bnez  a0, 1f)
        c.addi  s2, 1
        c.addi  s2, 1
        j       2f
1:      c.addi  s5, 1
2:      addi    a4, a4, 1
        srl     a0, a2, a4
        andi    a0, a0, 1
        blt     a4, a3, site_block
        ret

# Branch straddles the block end and the line end
site_line_run:
        li      a4, 0
        andi    a0, a2, 1
        j       site_line
        PAD_BEFORE(64, 32)
site_line:
        CADDS   15
        FULL(bnez  a0, 1f)
        c.addi  s2, 1
        c.addi  s2, 1
        j       2f
1:      c.addi  s5, 1
2:      addi    a4, a4, 1
        srl     a0, a2, a4
        andi    a0, a0, 1
        blt     a4, a3, site_line
        ret
