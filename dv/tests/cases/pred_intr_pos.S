# =============================================================================
# pred_intr_pos.S : msip raised at each position of each region type
# =============================================================================

#include "lv_test.h"

# Each loop below holds one candidate whose body raises msip by a store at a
# chosen position. Under a Spike that samples interrupts before every
# instruction, the interrupt is taken right after the store, so every
# position of every type is reached with the store on the true path. The
# store on the false path must never raise msip. Under Spike's batched
# sampling the interrupts land at batch ends instead, and the program passes
# as well.

#define PASSES  100

# Body instruction n of a body that raises msip at position at
.macro  STEP n, at, op
        .if \n == \at
        sw      s10, 0(s0)
        .else
        \op
        .endif
.endm

# Type 1, five-instruction body
.macro  TYPE_ONE at
        li      s5, PASSES
1:      XORSHIFT(s2)
        andi    t0, s2, 1
        add     s6, s6, t0
        beqz    t0, 2f
        addi    s3, s3, 1
        STEP    0, \at, "add a0, a0, s2"
        STEP    1, \at, "xor a1, a1, a0"
        STEP    2, \at, "srli a2, a1, 3"
        STEP    3, \at, "add a5, a5, a2"
2:      addi    s5, s5, -1
        bnez    s5, 1b
.endm

# Type 2, three instructions and a jumper, then three instructions
.macro  TYPE_TWO at
        li      s5, PASSES
1:      XORSHIFT(s2)
        srli    t0, s2, 1
        andi    t0, t0, 1
        add     s6, s6, t0
        beqz    t0, 2f
        addi    s3, s3, 1
        STEP    0, \at, "add a3, a3, s2"
        STEP    1, \at, "xor a4, a4, a3"
        STEP    2, \at, "slli a5, a4, 1"
        j       3f
2:      STEP    3, \at, "addi a3, a3, -1"
        STEP    4, \at, "or a4, a4, a0"
        STEP    5, \at, "srli a5, a5, 2"
3:      addi    s5, s5, -1
        bnez    s5, 1b
.endm

# Type 3, three instructions, taken path of three instructions placed after
# the loop
.macro  TYPE_THREE at
        li      s5, PASSES
1:      XORSHIFT(s2)
        srli    t0, s2, 2
        andi    t0, t0, 1
        add     s6, s6, t0
        bnez    t0, 4f
        STEP    0, \at, "addi a0, a0, 7"
        STEP    1, \at, "xor a1, a1, a5"
        STEP    2, \at, "add a2, a2, a1"
3:      addi    s5, s5, -1
        bnez    s5, 1b
        j       5f
4:      addi    s3, s3, 1
        STEP    3, \at, "sub a1, a1, a0"
        STEP    4, \at, "slli a4, a4, 1"
        STEP    5, \at, "xor a3, a3, a4"
        j       3b
5:
.endm

# Backward branch repeating a three-instruction body on random bits
.macro  BACKWARD at
        li      s5, PASSES
1:      XORSHIFT(s2)
        srli    t2, s2, 3
2:      STEP    0, \at, "addi a2, a2, 1"
        STEP    1, \at, "xor a3, a3, t2"
        STEP    2, \at, "or a4, a4, a3"
        srli    t2, t2, 1
        andi    t0, t2, 1
        bnez    t0, 2b
        addi    s5, s5, -1
        bnez    s5, 1b
.endm

        .option norvc
        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        SET_HOOK(hook_msip)
        li      t0, MIP_MSIP
        csrw    mie, t0
        li      t0, MSTATUS_MIE
        csrs    mstatus, t0
        li      s0, CLINT_MSIP
        li      s2, 0x1f83d9abfb41bd6b
        li      s3, 0
        li      s6, 0
        li      s8, 0
        li      s10, 1
        TEST_CASE(1)

        .irp at, 0, 1, 2, 3
        TYPE_ONE \at
        .endr
        .irp at, 0, 1, 2, 3, 4, 5
        TYPE_TWO \at
        .endr
        .irp at, 0, 1, 2, 3, 4, 5
        TYPE_THREE \at
        .endr
        .irp at, 0, 1, 2
        BACKWARD \at
        .endr

        TEST_CASE(2)
        csrw    mie, zero
        CHECKR(s3, s6)
        beqz    s8, lv_fail
        CLEAR_HOOK
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Count and clear msip
hook_msip:
        li      t0, CAUSE_INTR | 3
        bne     a0, t0, lv_fail
        li      t0, CLINT_MSIP
        sw      zero, 0(t0)
        ld      t0, FRAME_REG(24)(a3)
        addi    t0, t0, 1
        sd      t0, FRAME_REG(24)(a3)
        mv      a0, a1
        ret
