# =============================================================================
# isa_fp_s.S : RV64F arithmetic, rounding, NaN boxing and classes
# =============================================================================

#include "lv_test.h"

#define LV_FP_SINGLE
#include "lv_fp.h"

        .text
        .globl  test_main
test_main:

# Addition ties in every rounding mode
        TEST_CASE(1)
        FBIN    fadd.s, rne, 0x3f800000, 0x33800000, 0x3f800000, 1
        FBIN    fadd.s, rne, 0xffffffffbf800000, 0xffffffffb3800000, 0xffffffffbf800000, 1
        FBIN    fadd.s, rne, 0x3f800000, 0x34400000, 0x3f800002, 1
        FBIN    fadd.s, rtz, 0x3f800000, 0x33800000, 0x3f800000, 1
        FBIN    fadd.s, rtz, 0xffffffffbf800000, 0xffffffffb3800000, 0xffffffffbf800000, 1
        FBIN    fadd.s, rtz, 0x3f800000, 0x34400000, 0x3f800001, 1
        FBIN    fadd.s, rdn, 0x3f800000, 0x33800000, 0x3f800000, 1
        FBIN    fadd.s, rdn, 0xffffffffbf800000, 0xffffffffb3800000, 0xffffffffbf800001, 1
        FBIN    fadd.s, rdn, 0x3f800000, 0x34400000, 0x3f800001, 1
        FBIN    fadd.s, rup, 0x3f800000, 0x33800000, 0x3f800001, 1
        FBIN    fadd.s, rup, 0xffffffffbf800000, 0xffffffffb3800000, 0xffffffffbf800000, 1
        FBIN    fadd.s, rup, 0x3f800000, 0x34400000, 0x3f800002, 1
        FBIN    fadd.s, rmm, 0x3f800000, 0x33800000, 0x3f800001, 1
        FBIN    fadd.s, rmm, 0xffffffffbf800000, 0xffffffffb3800000, 0xffffffffbf800001, 1
        FBIN    fadd.s, rmm, 0x3f800000, 0x34400000, 0x3f800002, 1

# Subtraction and multiplication
        TEST_CASE(2)
        FBIN    fsub.s, rne, 0x41200000, 0x3eaaaaab, 0x411aaaab, 1
        FBIN    fmul.s, rne, 0x40e00000, 0x3eaaaaab, 0x40155556, 1
        FBIN    fsub.s, rtz, 0x41200000, 0x3eaaaaab, 0x411aaaaa, 1
        FBIN    fmul.s, rtz, 0x40e00000, 0x3eaaaaab, 0x40155555, 1
        FBIN    fsub.s, rdn, 0x41200000, 0x3eaaaaab, 0x411aaaaa, 1
        FBIN    fmul.s, rdn, 0x40e00000, 0x3eaaaaab, 0x40155555, 1
        FBIN    fsub.s, rup, 0x41200000, 0x3eaaaaab, 0x411aaaab, 1
        FBIN    fmul.s, rup, 0x40e00000, 0x3eaaaaab, 0x40155556, 1
        FBIN    fsub.s, rmm, 0x41200000, 0x3eaaaaab, 0x411aaaab, 1
        FBIN    fmul.s, rmm, 0x40e00000, 0x3eaaaaab, 0x40155556, 1

# Division in every rounding mode
        TEST_CASE(3)
        FBIN    fdiv.s, rne, 0x3f800000, 0x40400000, 0x3eaaaaab, 1
        FBIN    fdiv.s, rne, 0xffffffffc0000000, 0x40400000, 0xffffffffbf2aaaab, 1
        FBIN    fdiv.s, rne, 0x41200000, 0x40e00000, 0x3fb6db6e, 1
        FBIN    fdiv.s, rtz, 0x3f800000, 0x40400000, 0x3eaaaaaa, 1
        FBIN    fdiv.s, rtz, 0xffffffffc0000000, 0x40400000, 0xffffffffbf2aaaaa, 1
        FBIN    fdiv.s, rtz, 0x41200000, 0x40e00000, 0x3fb6db6d, 1
        FBIN    fdiv.s, rdn, 0x3f800000, 0x40400000, 0x3eaaaaaa, 1
        FBIN    fdiv.s, rdn, 0xffffffffc0000000, 0x40400000, 0xffffffffbf2aaaab, 1
        FBIN    fdiv.s, rdn, 0x41200000, 0x40e00000, 0x3fb6db6d, 1
        FBIN    fdiv.s, rup, 0x3f800000, 0x40400000, 0x3eaaaaab, 1
        FBIN    fdiv.s, rup, 0xffffffffc0000000, 0x40400000, 0xffffffffbf2aaaaa, 1
        FBIN    fdiv.s, rup, 0x41200000, 0x40e00000, 0x3fb6db6e, 1
        FBIN    fdiv.s, rmm, 0x3f800000, 0x40400000, 0x3eaaaaab, 1
        FBIN    fdiv.s, rmm, 0xffffffffc0000000, 0x40400000, 0xffffffffbf2aaaab, 1
        FBIN    fdiv.s, rmm, 0x41200000, 0x40e00000, 0x3fb6db6e, 1

# Division by zero and invalid
        TEST_CASE(4)
        FBIN    fdiv.s, rne, 0x3f800000, 0x0, 0x7f800000, 8
        FBIN    fdiv.s, rne, 0xffffffffbf800000, 0x0, 0xffffffffff800000, 8
        FBIN    fdiv.s, rne, 0x0, 0x0, 0x7fc00000, 16
        FBIN    fsub.s, rne, 0x7f800000, 0x7f800000, 0x7fc00000, 16
        FBIN    fmul.s, rne, 0x7f800000, 0x0, 0x7fc00000, 16
        FBIN    fadd.s, rne, 0x7f800001, 0x3f800000, 0x7fc00000, 16
        FBIN    fadd.s, rne, 0x7f7fffff, 0x7f7fffff, 0x7f800000, 5
        FBIN    fadd.s, rtz, 0x7f7fffff, 0x7f7fffff, 0x7f7fffff, 5
        FBIN    fadd.s, rdn, 0x7f7fffff, 0x7f7fffff, 0x7f7fffff, 5
        FBIN    fadd.s, rup, 0x7f7fffff, 0x7f7fffff, 0x7f800000, 5
        FBIN    fadd.s, rmm, 0x7f7fffff, 0x7f7fffff, 0x7f800000, 5

# Square root in every rounding mode
        TEST_CASE(5)
        FUN     fsqrt.s, rne, 0x40000000, 0x3fb504f3, 1
        FUN     fsqrt.s, rne, 0x40400000, 0x3fddb3d7, 1
        FUN     fsqrt.s, rtz, 0x40000000, 0x3fb504f3, 1
        FUN     fsqrt.s, rtz, 0x40400000, 0x3fddb3d7, 1
        FUN     fsqrt.s, rdn, 0x40000000, 0x3fb504f3, 1
        FUN     fsqrt.s, rdn, 0x40400000, 0x3fddb3d7, 1
        FUN     fsqrt.s, rup, 0x40000000, 0x3fb504f4, 1
        FUN     fsqrt.s, rup, 0x40400000, 0x3fddb3d8, 1
        FUN     fsqrt.s, rmm, 0x40000000, 0x3fb504f3, 1
        FUN     fsqrt.s, rmm, 0x40400000, 0x3fddb3d7, 1
        FUN     fsqrt.s, rne, 0xffffffffbf800000, 0x7fc00000, 16
        FUN     fsqrt.s, rne, 0xffffffff80000000, 0xffffffff80000000, 0

# Fused multiply-add family
        TEST_CASE(6)
        FTRI    fmadd.s, rne, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x33000000, 0
        FTRI    fmsub.s, rne, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x40000000, 1
        FTRI    fnmsub.s, rne, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffc0000000, 1
        FTRI    fnmadd.s, rne, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffb3000000, 0
        FTRI    fmadd.s, rtz, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x33000000, 0
        FTRI    fmsub.s, rtz, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x40000000, 1
        FTRI    fnmsub.s, rtz, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffc0000000, 1
        FTRI    fnmadd.s, rtz, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffb3000000, 0
        FTRI    fmadd.s, rdn, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x33000000, 0
        FTRI    fmsub.s, rdn, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x40000000, 1
        FTRI    fnmsub.s, rdn, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffc0000001, 1
        FTRI    fnmadd.s, rdn, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffb3000000, 0
        FTRI    fmadd.s, rup, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x33000000, 0
        FTRI    fmsub.s, rup, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x40000001, 1
        FTRI    fnmsub.s, rup, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffc0000000, 1
        FTRI    fnmadd.s, rup, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffb3000000, 0
        FTRI    fmadd.s, rmm, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x33000000, 0
        FTRI    fmsub.s, rmm, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0x40000000, 1
        FTRI    fnmsub.s, rmm, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffc0000000, 1
        FTRI    fnmadd.s, rmm, 0x40400000, 0x3eaaaaab, 0xffffffffbf800000, 0xffffffffb3000000, 0

# Sign injection
        TEST_CASE(7)
        FBIN    fsgnj.s, x, 0x3f800000, 0xffffffffbf800000, 0xffffffffbf800000, 0
        FBIN    fsgnjn.s, x, 0x3f800000, 0xffffffffbf800000, 0x3f800000, 0
        FBIN    fsgnjx.s, x, 0xffffffffbf800000, 0xffffffffbf800000, 0x3f800000, 0
        FBIN    fsgnj.s, x, 0x7f800001, 0x0, 0x7f800001, 0

# Minimum and maximum with NaN and signed zero
        TEST_CASE(8)
        FBIN    fmin.s, x, 0x7fc00000, 0x3f800000, 0x3f800000, 0
        FBIN    fmin.s, x, 0x3f800000, 0x7f800001, 0x3f800000, 16
        FBIN    fmin.s, x, 0x7fc00000, 0x7fc00000, 0x7fc00000, 0
        FBIN    fmin.s, x, 0x7f800001, 0x7fc00000, 0x7fc00000, 16
        FBIN    fmin.s, x, 0xffffffff80000000, 0x0, 0xffffffff80000000, 0
        FBIN    fmin.s, x, 0x0, 0xffffffff80000000, 0xffffffff80000000, 0
        FBIN    fmin.s, x, 0xffffffffff800000, 0x3f800000, 0xffffffffff800000, 0
        FBIN    fmax.s, x, 0x7fc00000, 0x3f800000, 0x3f800000, 0
        FBIN    fmax.s, x, 0x3f800000, 0x7f800001, 0x3f800000, 16
        FBIN    fmax.s, x, 0x7fc00000, 0x7fc00000, 0x7fc00000, 0
        FBIN    fmax.s, x, 0x7f800001, 0x7fc00000, 0x7fc00000, 16
        FBIN    fmax.s, x, 0xffffffff80000000, 0x0, 0x0, 0
        FBIN    fmax.s, x, 0x0, 0xffffffff80000000, 0x0, 0
        FBIN    fmax.s, x, 0xffffffffff800000, 0x3f800000, 0x3f800000, 0

# Compares
        TEST_CASE(9)
        FCMP    feq.s, 0x3f800000, 0x3f800000, 1, 0
        FCMP    feq.s, 0x7fc00000, 0x3f800000, 0, 0
        FCMP    feq.s, 0x7f800001, 0x3f800000, 0, 16
        FCMP    flt.s, 0x7fc00000, 0x3f800000, 0, 16
        FCMP    fle.s, 0x3f800000, 0x7fc00000, 0, 16
        FCMP    flt.s, 0xffffffffbf800000, 0x3f800000, 1, 0
        FCMP    fle.s, 0xffffffff80000000, 0x0, 1, 0
        FCMP    flt.s, 0xffffffff80000000, 0x0, 0, 0
        FCMP    feq.s, 0xffffffff80000000, 0x0, 1, 0

# Classification
        TEST_CASE(10)
        FCLASS  fclass.s, 0xffffffffff800000, 1
        FCLASS  fclass.s, 0xffffffffbf800000, 2
        FCLASS  fclass.s, 0xffffffff80000001, 4
        FCLASS  fclass.s, 0xffffffff80000000, 8
        FCLASS  fclass.s, 0x0, 16
        FCLASS  fclass.s, 0x1, 32
        FCLASS  fclass.s, 0x3f800000, 64
        FCLASS  fclass.s, 0x7f800000, 128
        FCLASS  fclass.s, 0x7f800001, 256
        FCLASS  fclass.s, 0x7fc00000, 512

# Conversions to integer in every rounding mode
        TEST_CASE(11)
        FCVTI   fcvt.w.s, rne, 0x40200000, 0x2, 1
        FCVTI   fcvt.l.s, rne, 0x40200000, 0x2, 1
        FCVTI   fcvt.wu.s, rne, 0x40200000, 0x2, 1
        FCVTI   fcvt.lu.s, rne, 0x40200000, 0x2, 1
        FCVTI   fcvt.w.s, rne, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.s, rne, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.s, rne, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.lu.s, rne, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.w.s, rne, 0x40600000, 0x4, 1
        FCVTI   fcvt.l.s, rne, 0x40600000, 0x4, 1
        FCVTI   fcvt.wu.s, rne, 0x40600000, 0x4, 1
        FCVTI   fcvt.lu.s, rne, 0x40600000, 0x4, 1
        FCVTI   fcvt.w.s, rtz, 0x40200000, 0x2, 1
        FCVTI   fcvt.l.s, rtz, 0x40200000, 0x2, 1
        FCVTI   fcvt.wu.s, rtz, 0x40200000, 0x2, 1
        FCVTI   fcvt.lu.s, rtz, 0x40200000, 0x2, 1
        FCVTI   fcvt.w.s, rtz, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.s, rtz, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.s, rtz, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.lu.s, rtz, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.w.s, rtz, 0x40600000, 0x3, 1
        FCVTI   fcvt.l.s, rtz, 0x40600000, 0x3, 1
        FCVTI   fcvt.wu.s, rtz, 0x40600000, 0x3, 1
        FCVTI   fcvt.lu.s, rtz, 0x40600000, 0x3, 1
        FCVTI   fcvt.w.s, rdn, 0x40200000, 0x2, 1
        FCVTI   fcvt.l.s, rdn, 0x40200000, 0x2, 1
        FCVTI   fcvt.wu.s, rdn, 0x40200000, 0x2, 1
        FCVTI   fcvt.lu.s, rdn, 0x40200000, 0x2, 1
        FCVTI   fcvt.w.s, rdn, 0xffffffffc0200000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.l.s, rdn, 0xffffffffc0200000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.wu.s, rdn, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.lu.s, rdn, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.w.s, rdn, 0x40600000, 0x3, 1
        FCVTI   fcvt.l.s, rdn, 0x40600000, 0x3, 1
        FCVTI   fcvt.wu.s, rdn, 0x40600000, 0x3, 1
        FCVTI   fcvt.lu.s, rdn, 0x40600000, 0x3, 1
        FCVTI   fcvt.w.s, rup, 0x40200000, 0x3, 1
        FCVTI   fcvt.l.s, rup, 0x40200000, 0x3, 1
        FCVTI   fcvt.wu.s, rup, 0x40200000, 0x3, 1
        FCVTI   fcvt.lu.s, rup, 0x40200000, 0x3, 1
        FCVTI   fcvt.w.s, rup, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.s, rup, 0xffffffffc0200000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.s, rup, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.lu.s, rup, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.w.s, rup, 0x40600000, 0x4, 1
        FCVTI   fcvt.l.s, rup, 0x40600000, 0x4, 1
        FCVTI   fcvt.wu.s, rup, 0x40600000, 0x4, 1
        FCVTI   fcvt.lu.s, rup, 0x40600000, 0x4, 1
        FCVTI   fcvt.w.s, rmm, 0x40200000, 0x3, 1
        FCVTI   fcvt.l.s, rmm, 0x40200000, 0x3, 1
        FCVTI   fcvt.wu.s, rmm, 0x40200000, 0x3, 1
        FCVTI   fcvt.lu.s, rmm, 0x40200000, 0x3, 1
        FCVTI   fcvt.w.s, rmm, 0xffffffffc0200000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.l.s, rmm, 0xffffffffc0200000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.wu.s, rmm, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.lu.s, rmm, 0xffffffffc0200000, 0x0, 16
        FCVTI   fcvt.w.s, rmm, 0x40600000, 0x4, 1
        FCVTI   fcvt.l.s, rmm, 0x40600000, 0x4, 1
        FCVTI   fcvt.wu.s, rmm, 0x40600000, 0x4, 1
        FCVTI   fcvt.lu.s, rmm, 0x40600000, 0x4, 1
        FCVTI   fcvt.w.s, rtz, 0x7fc00000, 0x7fffffff, 16
        FCVTI   fcvt.l.s, rtz, 0xffffffffff800000, 0x8000000000000000, 16
        FCVTI   fcvt.wu.s, rtz, 0x7f800000, 0xffffffffffffffff, 16

# Conversions from integer
        TEST_CASE(12)
        FCVTF   fcvt.s.w, rne, 0xfffffffffffffff9, 0xffffffffc0e00000, 0
        FCVTF   fcvt.s.wu, rne, 0xffffffff, 0x4f800000, 1
        FCVTF   fcvt.s.l, rne, 0x4000000000000001, 0x5e800000, 1
        FCVTF   fcvt.s.lu, rne, 0xffffffffffffffff, 0x5f800000, 1
        FCVTF   fcvt.s.l, rne, 0xbffffffffffffffd, 0xffffffffde800000, 1
        FCVTF   fcvt.s.w, rtz, 0xfffffffffffffff9, 0xffffffffc0e00000, 0
        FCVTF   fcvt.s.wu, rtz, 0xffffffff, 0x4f7fffff, 1
        FCVTF   fcvt.s.l, rtz, 0x4000000000000001, 0x5e800000, 1
        FCVTF   fcvt.s.lu, rtz, 0xffffffffffffffff, 0x5f7fffff, 1
        FCVTF   fcvt.s.l, rtz, 0xbffffffffffffffd, 0xffffffffde800000, 1
        FCVTF   fcvt.s.w, rdn, 0xfffffffffffffff9, 0xffffffffc0e00000, 0
        FCVTF   fcvt.s.wu, rdn, 0xffffffff, 0x4f7fffff, 1
        FCVTF   fcvt.s.l, rdn, 0x4000000000000001, 0x5e800000, 1
        FCVTF   fcvt.s.lu, rdn, 0xffffffffffffffff, 0x5f7fffff, 1
        FCVTF   fcvt.s.l, rdn, 0xbffffffffffffffd, 0xffffffffde800001, 1
        FCVTF   fcvt.s.w, rup, 0xfffffffffffffff9, 0xffffffffc0e00000, 0
        FCVTF   fcvt.s.wu, rup, 0xffffffff, 0x4f800000, 1
        FCVTF   fcvt.s.l, rup, 0x4000000000000001, 0x5e800001, 1
        FCVTF   fcvt.s.lu, rup, 0xffffffffffffffff, 0x5f800000, 1
        FCVTF   fcvt.s.l, rup, 0xbffffffffffffffd, 0xffffffffde800000, 1
        FCVTF   fcvt.s.w, rmm, 0xfffffffffffffff9, 0xffffffffc0e00000, 0
        FCVTF   fcvt.s.wu, rmm, 0xffffffff, 0x4f800000, 1
        FCVTF   fcvt.s.l, rmm, 0x4000000000000001, 0x5e800000, 1
        FCVTF   fcvt.s.lu, rmm, 0xffffffffffffffff, 0x5f800000, 1
        FCVTF   fcvt.s.l, rmm, 0xbffffffffffffffd, 0xffffffffde800000, 1

# NaN boxing of single values
        TEST_CASE(13)
        li      t0, 0x3f800000
        fmv.d.x fa0, t0
        csrwi   fflags, 0
        fadd.s  fa2, fa0, fa0
        fmv.x.w a0, fa2
        CHECK(a0, 0x7fc00000)
        frflags a1
        CHECK(a1, 0)
        fmv.x.w a2, fa0
        CHECK(a2, 0x3f800000)
        fmv.w.x fa1, t0
        fmv.x.d a3, fa1
        CHECK(a3, 0xffffffff3f800000)

# Loads and stores
        TEST_CASE(14)
        la      s0, fp_buffer
        li      t0, 0xc0200000
        sw      t0, 0(s0)
        flw     fs0, 0(s0)
        fmv.x.d a0, fs0
        CHECK(a0, 0xffffffffc0200000)
        fmv.x.w a1, fs0
        CHECK(a1, 0xffffffffc0200000)
        fsw     fs0, 4(s0)
        lwu     a2, 4(s0)
        CHECK(a2, 0xc0200000)
        li      t0, 0x1122334455667788
        fmv.d.x fs1, t0
        fsw     fs1, 8(s0)
        lwu     a3, 8(s0)
        CHECK(a3, 0x55667788)

# Mixed single and double chain
        TEST_CASE(15)
        li      t0, 3
        fcvt.s.w fa0, t0
        fcvt.d.s fa1, fa0
        fmul.d  fa2, fa1, fa1
        fcvt.s.d fa3, fa2
        fadd.s  fa4, fa3, fa0
        fcvt.w.s a0, fa4
        CHECK(a0, 12)

        li      a0, 0
        ret

        .bss
        .balign 16
fp_buffer:
        .skip   64
