# =============================================================================
# pred_btb.S : type 2 and 3 jumpers resident in and missed by the BTB
# =============================================================================

#include "lv_test.h"

# Each jumper starts its own 32-byte block. In the second half every pass
# first calls six returns placed 2 MiB apart, at the same offset inside 2 MiB
# as a jumper's block, so they fall on the jumper's BTB set and push it out
# before the candidate runs. The first half runs without them.

#define PASSES    400
#define ALIASES   6
#define ALIAS_BASE 0x81000000
#define ALIAS_STEP 0x200000
#define OFFSET_MASK 0x1fffff
#define RET_WORD  0x00008067

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0xbb67ae8584caa73b

# Aliases of both jumper blocks
        la      a0, two_jumper
        call    place
        mv      s10, a0
        la      a0, three_jumper
        call    place
        mv      s11, a0
        fence.i

        li      s3, 0
        li      s6, 0
        li      s8, 0
        li      s5, PASSES
        TEST_CASE(1)
loop:
        beqz    s8, 1f
        mv      a0, s10
        call    evict
        mv      a0, s11
        call    evict
1:      XORSHIFT(s2)

# Type 2
        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, two_else
        addi    s3, s3, 1
        add     a0, a0, s2
        xor     a1, a1, a0
        .balign 32
two_jumper:
        j       two_join
two_else:
        addi    a0, a0, -3
        srli    a1, a1, 1
two_join:

# Type 3
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        bnez    t0, three_taken
        addi    a2, a2, 5
        xor     a3, a3, a2
three_join:

        addi    s5, s5, -1
        bnez    s5, loop
        bnez    s8, done
        TEST_CASE(2)
        li      s8, 1
        li      s5, PASSES
        j       loop
done:
        CHECKR(s3, s6)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Place ALIASES returns at the offset of a0's block, return the first
place:
        andi    a0, a0, -32
        li      t0, OFFSET_MASK
        and     a0, a0, t0
        li      t0, ALIAS_BASE
        add     a0, a0, t0
        li      t1, ALIASES
        li      t2, RET_WORD
        li      t3, ALIAS_STEP
        mv      t0, a0
1:      sw      t2, 0(t0)
        add     t0, t0, t3
        addi    t1, t1, -1
        bnez    t1, 1b
        ret

# Call the ALIASES returns from a0 on
evict:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      t1, ALIASES
        li      t3, ALIAS_STEP
        mv      t4, a0
1:      jalr    ra, 0(t4)
        add     t4, t4, t3
        addi    t1, t1, -1
        bnez    t1, 1b
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

three_taken:
        addi    s3, s3, 1
        or      a3, a3, a0
        .balign 32
three_jumper:
        j       three_join
