# =============================================================================
# uc_lengthen.S : blocks cut short on some passes only
# =============================================================================

#include "lv_test.h"

#define PASSES       260
#define JUMP_PASSES  200
#define ALIASES      6
#define ALIAS_BASE   0x81000000
#define ALIAS_STEP   0x200000
#define OFFSET_MASK  0x1fffff
#define RET_WORD     0x00008067
#define ROUNDS       12
#define CALLS        4

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

# =============================================================================
# Data-dependent block ends
# =============================================================================

        TEST_CASE(1)
        li      s2, 0x3c6ef372fe94f82b
        li      s3, PASSES
        li      s4, 0
        li      s5, 0
        li      s6, 0
        li      s7, 0
        li      s9, 0
        j       site_one

# Random bit, compressed branch to the next block start
        .balign 32
site_one:
        FULL(andi  a1, s2, 1)
        c.add   s4, a1
        c.bnez  a1, site_two
        .rept   12
        c.addi  s5, 1
        .endr

# Every second pass, 32-bit branch into the next block
        .balign 32
site_two:
        FULL(andi  a2, s9, 1)
        FULL(bnez  a2, two_cut)
        .rept   11
        c.addi  s6, 2
        .endr
        FULL(addi  s6, s6, 16)
        c.addi  s6, 1
two_cut:
        c.addi  s7, 1
        j       site_three

# Every third pass, 32-bit branch near the block end
        .balign 32
site_three:
        li      t0, 3
        remu    a3, s9, t0
        .rept   8
        c.addi  s7, 1
        .endr
        FULL(beqz  a3, three_cut)
        c.addi  s7, 3
        c.addi  s7, 4
three_cut:
        j       site_four

# Taken on one pass in four at random, compressed branch at offset 2
        .balign 32
site_four:
        c.mv    a4, s2
        c.srli  a4, 1
        c.andi  a4, 3
        c.beqz  a4, four_cut
        .rept   12
        c.addi  s4, 2
        .endr
four_cut:

        XORSHIFT(s2)
        addi    s9, s9, 1
        addi    s3, s3, -1
        bnez    s3, site_one

# Model without branches
        TEST_CASE(2)
        li      s2, 0x3c6ef372fe94f82b
        li      s3, 0
        li      a4, 0
        li      a5, 0
        li      a6, 0
        li      a7, 0
1:      andi    a1, s2, 1
        add     a4, a4, a1
        xori    t0, a1, 1
        li      t1, 12
        mul     t0, t0, t1
        add     a5, a5, t0
        andi    a2, s3, 1
        xori    t0, a2, 1
        li      t1, 39
        mul     t0, t0, t1
        add     a6, a6, t0
        addi    a7, a7, 9
        li      t0, 3
        remu    a3, s3, t0
        snez    t0, a3
        li      t1, 7
        mul     t0, t0, t1
        add     a7, a7, t0
        srli    a3, s2, 1
        andi    a3, a3, 3
        snez    t0, a3
        li      t1, 24
        mul     t0, t0, t1
        add     a4, a4, t0
        XORSHIFT(s2)
        addi    s3, s3, 1
        li      t0, PASSES
        bltu    s3, t0, 1b
        CHECKR(s4, a4)
        CHECKR(s5, a5)
        CHECKR(s6, a6)
        CHECKR(s7, a7)

# =============================================================================
# Direct jump missed by the BTB
# =============================================================================

# Returns on the BTB set of jump_site, called on random passes to push its
# entry out
        TEST_CASE(3)
        la      a0, jump_site
        andi    a0, a0, -32
        li      t0, OFFSET_MASK
        and     a0, a0, t0
        li      t0, ALIAS_BASE
        add     s10, a0, t0
        li      t1, ALIASES
        li      t2, RET_WORD
        li      t3, ALIAS_STEP
        mv      t0, s10
1:      sw      t2, 0(t0)
        add     t0, t0, t3
        addi    t1, t1, -1
        bnez    t1, 1b
        fence.i

        li      s2, 0x1f83d9abfb41bd6b
        li      s3, JUMP_PASSES
        li      s4, 0
        li      s5, 0
        li      s8, 0
jump_loop:
        XORSHIFT(s2)
        andi    t0, s2, 1
        add     s5, s5, t0
        beqz    t0, 2f
        li      t1, ALIASES
        li      t3, ALIAS_STEP
        mv      t4, s10
1:      jalr    ra, 0(t4)
        add     t4, t4, t3
        addi    t1, t1, -1
        bnez    t1, 1b
2:      j       jump_site
jump_back:
        addi    s3, s3, -1
        bnez    s3, jump_loop
        li      t0, JUMP_PASSES
        CHECKR(s4, t0)
        li      t0, JUMP_PASSES / 2 - 40
        blt     s5, t0, lv_fail
        li      t0, JUMP_PASSES / 2 + 40
        bgt     s5, t0, lv_fail

# =============================================================================
# Taken branches rewritten as plain instructions
# =============================================================================

# Templates rewritten in place
        TEST_CASE(4)
        li      s9, 0
        la      s0, code_buffer
round:
        addi    gp, s9, 10
        li      t0, 6
        remu    t0, s9, t0
        la      t1, round_order
        add     t1, t1, t0
        lbu     t0, 0(t1)
        slli    t0, t0, 4
        la      t1, templates
        add     t1, t1, t0
        ld      s1, 0(t1)
        ld      t2, 8(t1)
        mv      t3, s1
        mv      t4, s0
1:      lhu     t5, 0(t3)
        sh      t5, 0(t4)
        addi    t3, t3, 2
        addi    t4, t4, 2
        bltu    t3, t2, 1b
        fence.i

        mv      a0, s0
        call    checksum
        mv      s3, a0
        mv      a0, s1
        call    checksum
        bne     s3, a0, lv_fail
        addi    s9, s9, 1
        li      t0, ROUNDS
        bltu    s9, t0, round

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Calls of the code at a0 on loop counts 12 to 19
checksum:
        addi    sp, sp, -32
        sd      ra, 24(sp)
        sd      s4, 16(sp)
        sd      s5, 8(sp)
        sd      s6, 0(sp)
        mv      s4, a0
        li      s5, 0
        li      s6, 0
1:      andi    a0, s5, 7
        addi    a0, a0, 12
        jalr    ra, 0(s4)
        slli    t0, s6, 7
        srli    t1, s6, 57
        or      s6, t0, t1
        xor     s6, s6, a0
        addi    s5, s5, 1
        li      t0, CALLS
        bltu    s5, t0, 1b
        mv      a0, s6
        ld      ra, 24(sp)
        ld      s4, 16(sp)
        ld      s5, 8(sp)
        ld      s6, 0(sp)
        addi    sp, sp, 32
        ret

# Block with a direct jump in its middle, target in another block
        .balign 32
jump_site:
        c.addi  s4, 1
        FULL(xori  s8, s8, 0x55)
        FULL(j     jump_target)
        c.addi  s4, 7
        FULL(xori  s8, s8, 0x7)
        .balign 64
jump_target:
        c.addi  s8, 3
        j       jump_back

# =============================================================================
# Templates
# =============================================================================

# tmpl_plain has additions where tmpl_taken has its jumps and its branch, with
# the same lengths, and tmpl_mixed keeps the compressed jump and the branch.
        .balign 64
tmpl_taken:
        c.li    a1, 0
        c.li    a2, 0
1:      c.addi  a0, -1
        c.j     2f
        c.addi  a1, 5
2:      FULL(j     3f)
        FULL(addi  a1, a1, 7)
3:      FULL(beq   a0, a0, 4f)
        c.addi  a1, 3
4:      c.bnez  a0, 1b
        c.slli  a2, 20
        c.add   a1, a2
        c.mv    a0, a1
        c.jr    ra
tmpl_taken_end:

        .balign 64
tmpl_plain:
        c.li    a1, 0
        c.li    a2, 0
1:      c.addi  a0, -1
        c.addi  a2, 1
        c.addi  a1, 5
        FULL(addi  a2, a2, 2)
        FULL(addi  a1, a1, 7)
        FULL(xori  a1, a1, 0x11)
        c.addi  a1, 3
        c.bnez  a0, 1b
        c.slli  a2, 20
        c.add   a1, a2
        c.mv    a0, a1
        c.jr    ra
tmpl_plain_end:

        .balign 64
tmpl_mixed:
        c.li    a1, 0
        c.li    a2, 0
1:      c.addi  a0, -1
        c.j     2f
        c.addi  a1, 5
2:      FULL(addi  a2, a2, 2)
        FULL(addi  a1, a1, 7)
3:      FULL(beq   a0, a0, 4f)
        c.addi  a1, 3
4:      c.bnez  a0, 1b
        c.slli  a2, 20
        c.add   a1, a2
        c.mv    a0, a1
        c.jr    ra
tmpl_mixed_end:

        .section .rodata
        .balign 8
templates:
        .dword  tmpl_taken, tmpl_taken_end
        .dword  tmpl_plain, tmpl_plain_end
        .dword  tmpl_mixed, tmpl_mixed_end

# Every change between two templates, both ways
round_order:
        .byte   0, 1, 0, 2, 1, 2

        .data
        .balign 64
code_buffer:
        .skip   128
