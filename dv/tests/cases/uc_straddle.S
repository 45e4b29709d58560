# =============================================================================
# uc_straddle.S : hot straddling instructions at block, line and page ends
# =============================================================================

#include "lv_test.h"


#define PASSES      120
#define VA_KERNEL   0x40200000
#define ASID        1
#define LOWER_SP    0x80c00000
#define GIGA_LEAF   (((RAM_BASE >> 12) << 10) | PTE_LEAF_RWX)
#define CODE_LEAF   (PTE_V | PTE_R | PTE_X | PTE_A | PTE_D)

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

        li      a0, PASSES
        call    straddle_model
        mv      s1, a0

# Untranslated, M mode
        TEST_CASE(1)
        li      a0, PASSES
        call    straddle_run
        CHECKR(a0, s1)

# Tables: identity gigapage, and the kernel pages at VA_KERNEL
        la      s3, pt_root
        la      t0, pt_mid
        la      t1, pt_leaf
        li      t2, GIGA_LEAF
        sd      t2, 16(s3)
        srli    t2, t0, 12
        slli    t2, t2, 10
        ori     t2, t2, PTE_V
        sd      t2, 8(s3)
        srli    t2, t1, 12
        slli    t2, t2, 10
        ori     t2, t2, PTE_V
        sd      t2, 8(t0)
        la      t3, kernel_page
        li      t4, 3
1:      srli    t2, t3, 12
        slli    t2, t2, 10
        ori     t2, t2, CODE_LEAF
        sd      t2, 0(t1)
        addi    t1, t1, 8
        li      t5, 4096
        add     t3, t3, t5
        addi    t4, t4, -1
        bnez    t4, 1b
        srli    s4, s3, 12
        li      t0, (SATP_SV39 | (ASID << 44))
        or      s4, s4, t0
        sfence.vma

# S mode through the gigapage
        TEST_CASE(2)
        la      a0, straddle_entry
        li      a1, 1
        mv      a2, s4
        li      a3, PASSES
        li      a4, LOWER_SP
        call    lv_enter
        CHECKR(a0, s1)

# S mode through the 4 KiB pages, twice
        TEST_CASE(3)
        la      t0, kernel_page
        la      a0, straddle_entry
        sub     a0, a0, t0
        li      t0, VA_KERNEL
        add     s5, a0, t0
        mv      a0, s5
        li      a1, 1
        mv      a2, s4
        li      a3, PASSES
        li      a4, LOWER_SP
        call    lv_enter
        CHECKR(a0, s1)
        TEST_CASE(4)
        mv      a0, s5
        li      a1, 1
        mv      a2, s4
        li      a3, PASSES
        li      a4, LOWER_SP
        call    lv_enter
        CHECKR(a0, s1)

# Untranslated again after the translated runs
        TEST_CASE(5)
        csrw    satp, zero
        sfence.vma
        li      a0, PASSES
        call    straddle_run
        CHECKR(a0, s1)

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# =============================================================================
# Model
# =============================================================================

# Pass count in a7, count modulo 3 in a4
straddle_model:
        mv      a6, a0
        li      a1, 0
        li      a7, 0
        li      a4, 0
1:
# Site one
        addi    a1, a1, 14
        andi    t0, a7, 1
        li      t1, 0x101
        beqz    t0, 2f
        li      t1, 0x55
2:      add     a1, a1, t1

# Site two
        addi    a1, a1, 19
        srli    t0, a7, 1
        andi    t0, t0, 1
        bnez    t0, 3f
        xori    a1, a1, 0x3c
3:      addi    a1, a1, 0x206

# Site three
        andi    t0, a7, 4
        beqz    t0, 4f
        slli    a1, a1, 1
        addi    a1, a1, 0x303
        j       6f
4:      addi    a1, a1, 5
        xori    a1, a1, 0x99
        addi    a1, a1, 13
        li      t1, 0x303
        bnez    a4, 5f
        li      t1, 0x66
5:      add     a1, a1, t1
6:      addi    a1, a1, 8

# Site four
        addi    a1, a1, 67
        andi    t0, a7, 2
        beqz    t0, 7f
        xori    a1, a1, 0x404
        j       8f
7:      addi    a1, a1, 114
8:      addi    a1, a1, 9

        addi    a4, a4, 1
        li      t0, 3
        bne     a4, t0, 9f
        li      a4, 0
9:      addi    a7, a7, 1
        bne     a7, a6, 1b
        mv      a0, a1
        ret

# =============================================================================
# Kernel
# =============================================================================

# Position independent, a0 to a7, t0 and t1 only
        .balign 4096
kernel_page:
straddle_entry:
        call    straddle_run
        ecall

straddle_run:
        mv      a6, a0
        li      a1, 0
        li      a7, 0
        li      a4, 0
        j       site_one

# Branch on bit 0 at offset 28, straddle across the block end at 32
        .balign 64
site_one:
        FULL(andi  a2, a7, 1)
        .rept   12
        c.addi  a1, 1
        .endr
        c.bnez  a2, one_taken
        FULL(addi  a1, a1, 0x101)
one_resume:
        c.addi  a1, 2
        j       site_two
one_taken:
        FULL(addi  a1, a1, 0x55)
        j       one_resume

# Branch on bit 1 at offset 58, straddle across the line end
        PAD_BEFORE(64, 24)
site_two:
        FULL(srli  a2, a7, 1)
        FULL(andi  a2, a2, 1)
        .rept   4
        c.addi  a1, 4
        .endr
        c.addi  a1, 3
        FULL(beqz  a2, two_taken)
two_straddle:
        FULL(addi  a1, a1, 0x202)
        c.addi  a1, 4
        FULL(andi  a2, a7, 4)
        j       site_three
two_taken:
        FULL(xori  a1, a1, 0x3c)
        j       two_straddle

# Straddle across the page end
        PAD_BEFORE(4096, 16)
site_three:
        c.bnez  a2, three_direct
        c.addi  a1, 5
        FULL(xori  a1, a1, 0x99)
        c.addi  a1, 6
        c.addi  a1, 7
        c.beqz  a4, three_skip
three_straddle:
        FULL(addi  a1, a1, 0x303)
three_resume:
        c.addi  a1, 8
        j       site_four
three_direct:
        c.slli  a1, 1
        j       three_straddle
three_skip:
        FULL(addi  a1, a1, 0x66)
        j       three_resume

# Odd halfwords over a block end and a line end
        PAD_BEFORE(64, 40)
site_four:
        c.addi  a1, 1
        FULL(andi  a2, a7, 2)
        FULL(addi  a1, a1, 21)
        FULL(addi  a1, a1, 22)
        FULL(addi  a1, a1, 23)
        c.bnez  a2, four_exit
        c.addi  a1, 2
        FULL(addi  a1, a1, 24)
        FULL(addi  a1, a1, 25)
        FULL(addi  a1, a1, 26)
        FULL(addi  a1, a1, 27)
        FULL(addi  a1, a1, 10)
four_join:
        c.addi  a1, 9

        addi    a4, a4, 1
        li      t0, 3
        bne     a4, t0, 1f
        li      a4, 0
1:      addi    a7, a7, 1
        beq     a7, a6, 2f
        j       site_one
2:      mv      a0, a1
        ret
four_exit:
        FULL(xori  a1, a1, 0x404)
        j       four_join

        .bss
        .balign 4096
pt_root:
        .skip   4096
pt_mid:
        .skip   4096
pt_leaf:
        .skip   4096
