# =============================================================================
# pred_fencei.S : a trained candidate rewritten by a store and FENCE.I
# =============================================================================

#include "lv_test.h"

# The function at patch_area holds a type 1 candidate on the bit in a0. It is
# called on random bits, then overwritten with patch_target (same guard PC,
# another reconvergence point) and later with patch_jump (a jump at the guard
# PC), each copy followed by FENCE.I.

#define PASSES  500
#define WORDS   7

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x6a09e667f3bcc909
        TEST_CASE(1)
        li      s7, 3
        call    run

        TEST_CASE(2)
        la      a0, patch_target
        call    copy
        li      s7, 7
        call    run

        TEST_CASE(3)
        la      a0, patch_jump
        call    copy
        li      s7, 0
        call    run

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# PASSES calls of patch_area on random bits. Each call adds 1 to a1, and s7
# more when its body runs, so a1 must equal PASSES + s7 * ones
run:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s5, PASSES
        li      s6, 0
        li      a1, 0
1:      XORSHIFT(s2)
        andi    a0, s2, 1
        add     s6, s6, a0
        call    patch_area
        addi    s5, s5, -1
        bnez    s5, 1b
        mul     t0, s6, s7
        addi    t0, t0, PASSES
        CHECKR(a1, t0)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

# Copy WORDS words from a0 over patch_area
copy:
        la      t0, patch_area
        li      t1, WORDS
1:      lw      t2, 0(a0)
        sw      t2, 0(t0)
        addi    a0, a0, 4
        addi    t0, t0, 4
        addi    t1, t1, -1
        bnez    t1, 1b
        fence.i
        ret

        .balign 64
patch_area:
        addi    a1, a1, 1
        beqz    a0, 1f
        addi    a1, a1, 3
        xori    a2, a2, 0x55
        slli    a3, a2, 1
1:      srli    a3, a3, 3
        ret

patch_target:
        addi    a1, a1, 1
        beqz    a0, 1f
        addi    a1, a1, 7
        xori    a2, a2, 0x33
1:      slli    a3, a2, 1
        srli    a3, a3, 3
        ret

patch_jump:
        addi    a1, a1, 1
        j       1f
        addi    a1, a1, 3
        xori    a2, a2, 0x55
1:      slli    a3, a2, 1
        srli    a3, a3, 3
        ret
