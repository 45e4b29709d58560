# =============================================================================
# edge_loop.S : straddling loop back edges entered after flushes
# =============================================================================

#include "lv_test.h"

#ifndef PASSES
#define PASSES  12
#endif

# Each site runs a counted loop whose 32-bit back edge is the last halfword
# of the block that starts at the loop head, so it straddles into the next
# block. A random branch just before the head mispredicts about half of the
# entries, and the 48 loop blocks keep most of them out of the L0 BTB, so the
# taken back edge is often found in p1 after the fall-through block has been
# fetched. s2 holds a 64-bit xorshift, s1 counts loop bodies, s3 entries by
# the fall-through path and s4 the skipped blocks, which are never run.

# Loop head at byte off of a line. With skip set, the exit jumps over the
# block after the back edge.
        .macro  LOOP_SITE off, skip
        XORSHIFT(s2)
        andi    a4, s2, 7
        addi    a4, a4, 1
        srli    t0, s2, 3
        andi    t0, t0, 1
        FULL(bnez  t0, head\@)
        c.addi  s3, 1
        j       head\@
        .balign 64
        .fill   \off / 2, 2, 0x0001
head\@:
        c.addi  a4, -1
        .rept   14
        c.addi  s1, 1
        .endr
        FULL(bnez  a4, head\@)
        .if     \skip
        j       over\@
        .rept   16
        c.addi  s4, 1
        .endr
over\@:
        .endif
        .endm

        .text
        .globl  test_main
test_main:
        mv      s8, ra
        li      s2, 0x9e3779b97f4a7c15
        li      s1, 0
        li      s3, 0
        li      s4, 0
        li      s6, PASSES
        TEST_CASE(1)

# Every even offset of a line, then every fourth with a skipped block
pass_loop:
        .irp    off, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30
        LOOP_SITE \off, 0
        .endr
        .irp    off, 32, 34, 36, 38, 40, 42, 44, 46, 48, 50, 52, 54, 56, 58, 60, 62
        LOOP_SITE \off, 0
        .endr
        .irp    off, 0, 4, 8, 12, 16, 20, 24, 28, 32, 36, 40, 44, 48, 52, 56, 60
        LOOP_SITE \off, 1
        .endr
        addi    s6, s6, -1
        beqz    s6, pass_done
        j       pass_loop

pass_done:
        TEST_CASE(2)
        CHECK(s4, 0)
        mv      ra, s8
        li      a0, 0
        ret
