# =============================================================================
# isa_csr.S : CSR access forms and FP status registers
# =============================================================================

#include "lv_test.h"

        .text
        .globl  test_main
test_main:

# Register forms
        TEST_CASE(1)
        li      a0, 0x5a5a
        csrw    mscratch, a0
        csrr    a1, mscratch
        CHECK(a1, 0x5a5a)
        li      a2, 0x0f0f
        csrrs   a3, mscratch, a2
        CHECK(a3, 0x5a5a)
        csrr    a4, mscratch
        CHECK(a4, 0x5f5f)
        li      a2, 0x00ff
        csrrc   a3, mscratch, a2
        CHECK(a3, 0x5f5f)
        csrr    a4, mscratch
        CHECK(a4, 0x5f00)
        csrrw   a5, mscratch, zero
        CHECK(a5, 0x5f00)

# Immediate forms
        TEST_CASE(2)
        csrrwi  a0, mscratch, 0x15
        CHECK(a0, 0)
        csrrsi  a1, mscratch, 0x0a
        CHECK(a1, 0x15)
        csrrci  a2, mscratch, 0x01
        CHECK(a2, 0x1f)
        csrr    a3, mscratch
        CHECK(a3, 0x1e)

# Machine identity
        TEST_CASE(3)
        csrr    a0, misa
        srli    a1, a0, 62
        CHECK(a1, 2)
        li      t0, 0x112d
        and     a2, a0, t0
        CHECK(a2, 0x112d)
        csrr    a3, mhartid
        CHECK(a3, 0)

# Trap vector readback
        TEST_CASE(4)
        csrr    s0, mtvec
        la      a0, scratch_vector
        csrw    mtvec, a0
        csrr    a1, mtvec
        CHECKR(a0, a1)
        csrw    mtvec, s0

# Floating-point status
        TEST_CASE(5)
        csrwi   fcsr, 0
        fsrmi   a0, 3
        CHECK(a0, 0)
        frrm    a1
        CHECK(a1, 3)
        csrr    a2, fcsr
        CHECK(a2, 0x60)
        fsflagsi a3, 0x1f
        CHECK(a3, 0)
        frflags a4
        CHECK(a4, 0x1f)
        csrr    a5, fcsr
        CHECK(a5, 0x7f)
        csrwi   fcsr, 0

# Flags raised by an inexact divide
        TEST_CASE(6)
        li      a0, 1
        li      a1, 3
        fcvt.d.l fa0, a0
        fcvt.d.l fa1, a1
        fdiv.d  fa2, fa0, fa1
        frflags a2
        CHECK(a2, 0x01)
        fdiv.d  fa3, fa0, fa4
        frflags a2
        CHECK(a2, 0x09)
        csrwi   fflags, 0

# Scratch readback after a write in the same group
        TEST_CASE(7)
        li      a0, 1
        csrw    sscratch, a0
        csrr    a1, sscratch
        addi    a1, a1, 1
        csrw    sscratch, a1
        csrr    a2, sscratch
        CHECK(a2, 2)

        li      a0, 0
        ret

        .balign 4
scratch_vector:
        j       lv_fail
