# =============================================================================
# uc_fencei.S : hot code rewritten again and again under FENCE.I
# =============================================================================

#include "lv_test.h"

# The template of a round is drawn at random, so a round can also rewrite the
# buffer with the code it already holds.

#define ROUNDS     48
#define CALLS      12
#define TEMPLATES  7

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        li      s2, 0x510e527fade682d1
        la      s0, code_buffer
        li      s9, 0
        li      s10, 0
        li      s11, 0

round:
        addi    gp, s9, 1

# Pick and copy a template
        XORSHIFT(s2)
        srli    t0, s2, 11
        li      t1, TEMPLATES
        remu    t0, t0, t1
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

# Hot calls of the copy, then of the template on the same inputs
        mv      a0, s0
        call    checksum
        mv      s3, a0
        mv      a0, s1
        call    checksum
        bne     s3, a0, lv_fail
        add     s10, s10, s3
        add     s11, s11, a0

        addi    s9, s9, 1
        li      t0, ROUNDS
        bltu    s9, t0, round

        li      gp, 100
        bne     s10, s11, lv_fail
        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Calls of the code at a0 on inputs from s2. s2 is restored on return, so
# that the template in place sees the same inputs as the copy.
checksum:
        addi    sp, sp, -48
        sd      ra, 40(sp)
        sd      s2, 32(sp)
        sd      s4, 24(sp)
        sd      s5, 16(sp)
        sd      s6, 8(sp)
        mv      s4, a0
        li      s5, CALLS
        li      s6, 0
1:      XORSHIFT(s2)
        andi    a0, s2, 15
        jalr    ra, 0(s4)
        slli    t0, s6, 5
        srli    t1, s6, 59
        or      s6, t0, t1
        xor     s6, s6, a0
        addi    s5, s5, -1
        bnez    s5, 1b
        mv      a0, s6
        ld      ra, 40(sp)
        ld      s2, 32(sp)
        ld      s4, 24(sp)
        ld      s5, 16(sp)
        ld      s6, 8(sp)
        addi    sp, sp, 48
        ret

# =============================================================================
# Templates
# =============================================================================

# Position independent, a0 to a5, t0 and t1 only

# Compressed loop
        .balign 64
tmpl_sum:
        c.li    a1, 0
        c.beqz  a0, 2f
1:      c.add   a1, a0
        FULL(xori  a1, a1, 0x35)
        c.addi  a0, -1
        c.bnez  a0, 1b
2:      c.mv    a0, a1
        c.jr    ra
tmpl_sum_end:

# Same shape and lengths, other operations
        .balign 64
tmpl_sub:
        c.li    a1, 1
        c.beqz  a0, 2f
1:      c.sub   a1, a0
        FULL(ori   a1, a1, 0x35)
        c.addi  a0, -1
        c.bnez  a0, 1b
2:      c.mv    a0, a1
        c.jr    ra
tmpl_sub_end:

# Full-length loop with an alternating branch and a forward jump
        .balign 64
tmpl_full:
        FULL(li    a1, 7)
        FULL(beqz  a0, 3f)
1:      FULL(slli  a2, a1, 3)
        FULL(add   a1, a2, a0)
        FULL(andi  a2, a0, 1)
        FULL(bnez  a2, 2f)
        FULL(xori  a1, a1, 0x5a)
2:      FULL(addi  a0, a0, -1)
        FULL(bnez  a0, 1b)
        FULL(j     3f)
        FULL(addi  a1, a1, 1)
3:      FULL(mv    a0, a1)
        FULL(ret)
tmpl_full_end:

# Inner call through t0 to a tail at odd halfwords
        .balign 64
tmpl_call:
        c.li    a1, 3
        c.beqz  a0, 2f
1:      FULL(jal   t0, 5f)
        c.addi  a0, -1
        c.bnez  a0, 1b
2:      c.mv    a0, a1
        c.jr    ra
5:      c.slli  a1, 1
        FULL(add   a1, a1, a0)
        FULL(xori  a1, a1, 0x2c3)
        FULL(jalr  zero, 0(t0))
tmpl_call_end:

# Straight code with a short forward jump
        .balign 64
tmpl_line:
        c.addi  a0, 9
        c.slli  a0, 2
        FULL(xori  a0, a0, 0x123)
        c.j     1f
        c.addi  a0, 1
1:      FULL(addi  a0, a0, -77)
        c.jr    ra
tmpl_line_end:

# Loop whose 32-bit add straddles the first 32-byte block end
        .balign 64
tmpl_edge:
        c.li    a1, 0
        c.beqz  a0, 2f
1:      .rept   12
        c.addi  a1, 1
        .endr
        c.addi  a0, -1
        FULL(addi  a1, a1, 0x40)
        c.bnez  a0, 1b
2:      c.mv    a0, a1
        c.jr    ra
tmpl_edge_end:

# 32-bit code where tmpl_sum has compressed pairs, loop exit by a taken branch
        .balign 64
tmpl_wide:
        FULL(li    a1, 0)
        FULL(li    a3, 0)
1:      FULL(beq   a3, a0, 2f)
        c.addi  a3, 1
        FULL(mul   a2, a3, a3)
        c.add   a1, a2
        c.j     1b
2:      FULL(sub   a0, a1, a0)
        FULL(jalr  zero, 0(ra))
tmpl_wide_end:

        .section .rodata
        .balign 8
templates:
        .dword  tmpl_sum, tmpl_sum_end
        .dword  tmpl_sub, tmpl_sub_end
        .dword  tmpl_full, tmpl_full_end
        .dword  tmpl_call, tmpl_call_end
        .dword  tmpl_line, tmpl_line_end
        .dword  tmpl_edge, tmpl_edge_end
        .dword  tmpl_wide, tmpl_wide_end

        .data
        .balign 64
code_buffer:
        .skip   128
