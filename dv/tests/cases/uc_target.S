# =============================================================================
# uc_target.S : direct jump target and next block rewritten together
# =============================================================================

#include "lv_test.h"

# The JAL at offset 28 of every image goes to offset 32, 64 or 60. Each target
# holds a 32-bit instruction where the other images have compressed code, so a
# change of image moves the target and the instruction boundaries together.

#define ROUNDS     40
#define CALLS      16
#define IMAGE_SIZE 72
#define ADDI_A0    0x00050513
#define XORI_A0    0x00054513

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0xcbbb9d5dc1059ed8
        la      s0, code_buffer
        li      s9, 0

round:
        addi    gp, s9, 1

# Copy the image
        li      t0, 9
        remu    t0, s9, t0
        la      t1, image_order
        add     t1, t1, t0
        lbu     t0, 0(t1)
        li      t1, 24
        mul     t0, t0, t1
        la      t1, images
        add     s1, t1, t0
        ld      t3, 0(s1)
        addi    t2, t3, IMAGE_SIZE
        mv      t4, s0
1:      lhu     t5, 0(t3)
        sh      t5, 0(t4)
        addi    t3, t3, 2
        addi    t4, t4, 2
        bltu    t3, t2, 1b

# Patch the 32-bit instruction, one halfword at a time
        XORSHIFT(s2)
        srli    s3, s2, 20
        andi    s3, s3, 0x7ff
        andi    t0, s2, 1
        slli    t0, t0, 11
        sub     s3, s3, t0
        andi    s4, s9, 1
        li      t0, ADDI_A0
        beqz    s4, 2f
        li      t0, XORI_A0
2:      slli    t1, s3, 20
        or      t0, t0, t1
        ld      t1, 8(s1)
        add     t1, t1, s0
        sh      t0, 0(t1)
        srli    t0, t0, 16
        sh      t0, 2(t1)
        fence.i

# Hot calls against the model
        ld      s5, 16(s1)
        li      s6, 0
3:      mv      a0, s6
        jalr    ra, 0(s0)
        slli    t0, s6, 1
        addi    t0, t0, 14
        add     t0, t0, s5
        beqz    s4, 4f
        xor     t0, t0, s3
        j       5f
4:      add     t0, t0, s3
5:      bne     a0, t0, lv_fail
        addi    s6, s6, 1
        li      t0, CALLS
        bltu    s6, t0, 3b

        addi    s9, s9, 1
        li      t0, ROUNDS
        bltu    s9, t0, round

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# =============================================================================
# Images
# =============================================================================

# Hot block, a0 = 2 * a0 + 14, then the jump
        .macro  HEAD target
        c.slli  a0, 1
        FULL(addi  a0, a0, 3)
        .rept   11
        c.addi  a0, 1
        .endr
        FULL(jal   zero, \target)
        .endm

        .balign 64
image_a:
        HEAD    1f
1:      c.addi  a0, 7
        FULL(addi  a0, a0, 0)
        c.jr    ra
        PAD_TO(image_a, 64)
        c.addi  a0, 3
        c.addi  a0, 2
        c.addi  a0, 1
        c.jr    ra
        PAD_TO(image_a, IMAGE_SIZE)

        .balign 64
image_b:
        HEAD    1f
        c.addi  a0, 7
        c.addi  a0, 2
        c.addi  a0, 1
        c.jr    ra
        PAD_TO(image_b, 64)
1:      c.addi  a0, 3
        FULL(addi  a0, a0, 0)
        c.jr    ra
        PAD_TO(image_b, IMAGE_SIZE)

        .balign 64
image_c:
        HEAD    1f
        PAD_TO(image_c, 60)
1:      c.addi  a0, 9
        FULL(addi  a0, a0, 0)
        c.jr    ra
        PAD_TO(image_c, IMAGE_SIZE)

# Start, offset of the 32-bit instruction, added constant
        .section .rodata
        .balign 8
images:
        .dword  image_a, 34, 7
        .dword  image_b, 66, 3
        .dword  image_c, 62, 9

# Every change between two images, both ways
image_order:
        .byte   0, 1, 0, 2, 1, 2, 2, 0, 1

        .data
        .balign 64
code_buffer:
        .skip   IMAGE_SIZE
