# =============================================================================
# pred_edges.S : candidates at block ends, in one group and past checkpoints
# =============================================================================

#include "lv_test.h"

# Each candidate depends on one bit of a xorshift word. The c.nop padding
# is executed; it only moves the next instruction to a chosen halfword of a
# 32-byte block.

#define PASSES  500
#define CHAIN   15

#define RVC(...)  .option push; .option rvc; __VA_ARGS__; .option pop

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x5851f42d4c957f2d
        li      s5, PASSES

# A slow-range word that the checkpoint chain waits on
        li      s4, SLOW_BASE
        li      t0, 7
        sd      t0, 0(s4)
        li      s7, 7
        TEST_CASE(1)

loop:
        XORSHIFT(s2)

# Compressed jumper on the last halfword of a block
        BIT(0)
        mv      a4, t0
        .balign 32
jc_base:
        beqz    a4, jc_else
        addi    a0, a0, 1
        add     a1, a1, a0
        PAD_TO(jc_base, 30)
        RVC(c.j jc_join)
jc_else:
        addi    a0, a0, -2
jc_join:

# Compressed guard on the last halfword of a block
        BIT(1)
        mv      a4, t0
        .balign 32
cg_base:
        addi    a2, a2, 1
        PAD_TO(cg_base, 30)
        RVC(c.beqz a4, cg_join)
        xor     a3, a3, a2
        addi    a5, a5, 9
cg_join:

# 32-bit jumper across a block end
        BIT(2)
        .balign 32
wj_base:
        beqz    t0, wj_else
        addi    a0, a0, 3
        PAD_TO(wj_base, 30)
        FULL(j wj_join)
wj_else:
        srli    a1, a1, 1
wj_join:

# 32-bit guard across a block end, type 3 shape
        BIT(3)
        .balign 32
wg_base:
        addi    a2, a2, 5
        PAD_TO(wg_base, 30)
        FULL(bnez t0, wg_taken)
        addi    a3, a3, -1
        xor     a5, a5, a3
wg_join:

# Guard and a two-instruction body in one decode group
        BIT(4)
        .balign 32
        beqz    t0, small_join
        addi    a0, a0, 11
        xor     a1, a1, a0
small_join:

# Body of 30 instructions over several groups
        BIT(5)
        beqz    t0, long_join
        .rept 10
        addi    a2, a2, 1
        xor     a3, a3, a2
        slli    a4, a3, 1
        .endr
long_join:

# Fifteen branches waiting on a slow load hold checkpoints when the guard
# and its body branch arrive
        ld      t2, 0(s4)
        .rept CHAIN
        bne     t2, s7, lv_fail
        .endr
        BIT(6)
        beqz    t0, chain_join
        addi    a5, a5, 1
        bne     a5, zero, 1f
        addi    a5, a5, 1
1:      add     a0, a0, a5
chain_join:

        addi    s5, s5, -1
        beqz    s5, done
        j       loop
done:
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

wg_taken:
        addi    a3, a3, 2
        or      a5, a5, a2
        j       wg_join
