# =============================================================================
# isa_fp_d.S : RV64D arithmetic, rounding, conversions and classes
# =============================================================================

#include "lv_test.h"

#define LV_FP_DOUBLE
#include "lv_fp.h"

        .text
        .globl  test_main
test_main:

# Addition ties in every rounding mode
        TEST_CASE(1)
        FBIN    fadd.d, rne, 0x3ff0000000000000, 0x3ca0000000000000, 0x3ff0000000000000, 1
        FBIN    fadd.d, rne, 0xbff0000000000000, 0xbca0000000000000, 0xbff0000000000000, 1
        FBIN    fadd.d, rne, 0x3ff0000000000000, 0x3cb8000000000000, 0x3ff0000000000002, 1
        FBIN    fadd.d, rtz, 0x3ff0000000000000, 0x3ca0000000000000, 0x3ff0000000000000, 1
        FBIN    fadd.d, rtz, 0xbff0000000000000, 0xbca0000000000000, 0xbff0000000000000, 1
        FBIN    fadd.d, rtz, 0x3ff0000000000000, 0x3cb8000000000000, 0x3ff0000000000001, 1
        FBIN    fadd.d, rdn, 0x3ff0000000000000, 0x3ca0000000000000, 0x3ff0000000000000, 1
        FBIN    fadd.d, rdn, 0xbff0000000000000, 0xbca0000000000000, 0xbff0000000000001, 1
        FBIN    fadd.d, rdn, 0x3ff0000000000000, 0x3cb8000000000000, 0x3ff0000000000001, 1
        FBIN    fadd.d, rup, 0x3ff0000000000000, 0x3ca0000000000000, 0x3ff0000000000001, 1
        FBIN    fadd.d, rup, 0xbff0000000000000, 0xbca0000000000000, 0xbff0000000000000, 1
        FBIN    fadd.d, rup, 0x3ff0000000000000, 0x3cb8000000000000, 0x3ff0000000000002, 1
        FBIN    fadd.d, rmm, 0x3ff0000000000000, 0x3ca0000000000000, 0x3ff0000000000001, 1
        FBIN    fadd.d, rmm, 0xbff0000000000000, 0xbca0000000000000, 0xbff0000000000001, 1
        FBIN    fadd.d, rmm, 0x3ff0000000000000, 0x3cb8000000000000, 0x3ff0000000000002, 1

# Subtraction and multiplication
        TEST_CASE(2)
        FBIN    fsub.d, rne, 0x4024000000000000, 0x3fd5555555555555, 0x4023555555555555, 1
        FBIN    fmul.d, rne, 0x401c000000000000, 0x3fd5555555555555, 0x4002aaaaaaaaaaaa, 1
        FBIN    fsub.d, rtz, 0x4024000000000000, 0x3fd5555555555555, 0x4023555555555555, 1
        FBIN    fmul.d, rtz, 0x401c000000000000, 0x3fd5555555555555, 0x4002aaaaaaaaaaaa, 1
        FBIN    fsub.d, rdn, 0x4024000000000000, 0x3fd5555555555555, 0x4023555555555555, 1
        FBIN    fmul.d, rdn, 0x401c000000000000, 0x3fd5555555555555, 0x4002aaaaaaaaaaaa, 1
        FBIN    fsub.d, rup, 0x4024000000000000, 0x3fd5555555555555, 0x4023555555555556, 1
        FBIN    fmul.d, rup, 0x401c000000000000, 0x3fd5555555555555, 0x4002aaaaaaaaaaab, 1
        FBIN    fsub.d, rmm, 0x4024000000000000, 0x3fd5555555555555, 0x4023555555555555, 1
        FBIN    fmul.d, rmm, 0x401c000000000000, 0x3fd5555555555555, 0x4002aaaaaaaaaaaa, 1

# Division in every rounding mode
        TEST_CASE(3)
        FBIN    fdiv.d, rne, 0x3ff0000000000000, 0x4008000000000000, 0x3fd5555555555555, 1
        FBIN    fdiv.d, rne, 0xc000000000000000, 0x4008000000000000, 0xbfe5555555555555, 1
        FBIN    fdiv.d, rne, 0x4024000000000000, 0x401c000000000000, 0x3ff6db6db6db6db7, 1
        FBIN    fdiv.d, rtz, 0x3ff0000000000000, 0x4008000000000000, 0x3fd5555555555555, 1
        FBIN    fdiv.d, rtz, 0xc000000000000000, 0x4008000000000000, 0xbfe5555555555555, 1
        FBIN    fdiv.d, rtz, 0x4024000000000000, 0x401c000000000000, 0x3ff6db6db6db6db6, 1
        FBIN    fdiv.d, rdn, 0x3ff0000000000000, 0x4008000000000000, 0x3fd5555555555555, 1
        FBIN    fdiv.d, rdn, 0xc000000000000000, 0x4008000000000000, 0xbfe5555555555556, 1
        FBIN    fdiv.d, rdn, 0x4024000000000000, 0x401c000000000000, 0x3ff6db6db6db6db6, 1
        FBIN    fdiv.d, rup, 0x3ff0000000000000, 0x4008000000000000, 0x3fd5555555555556, 1
        FBIN    fdiv.d, rup, 0xc000000000000000, 0x4008000000000000, 0xbfe5555555555555, 1
        FBIN    fdiv.d, rup, 0x4024000000000000, 0x401c000000000000, 0x3ff6db6db6db6db7, 1
        FBIN    fdiv.d, rmm, 0x3ff0000000000000, 0x4008000000000000, 0x3fd5555555555555, 1
        FBIN    fdiv.d, rmm, 0xc000000000000000, 0x4008000000000000, 0xbfe5555555555555, 1
        FBIN    fdiv.d, rmm, 0x4024000000000000, 0x401c000000000000, 0x3ff6db6db6db6db7, 1

# Division by zero and invalid
        TEST_CASE(4)
        FBIN    fdiv.d, rne, 0x3ff0000000000000, 0x0, 0x7ff0000000000000, 8
        FBIN    fdiv.d, rne, 0xbff0000000000000, 0x0, 0xfff0000000000000, 8
        FBIN    fdiv.d, rne, 0x0, 0x0, 0x7ff8000000000000, 16
        FBIN    fsub.d, rne, 0x7ff0000000000000, 0x7ff0000000000000, 0x7ff8000000000000, 16
        FBIN    fmul.d, rne, 0x7ff0000000000000, 0x0, 0x7ff8000000000000, 16
        FBIN    fadd.d, rne, 0x7ff0000000000001, 0x3ff0000000000000, 0x7ff8000000000000, 16
        FBIN    fadd.d, rne, 0x7fefffffffffffff, 0x7fefffffffffffff, 0x7ff0000000000000, 5
        FBIN    fadd.d, rtz, 0x7fefffffffffffff, 0x7fefffffffffffff, 0x7fefffffffffffff, 5
        FBIN    fadd.d, rdn, 0x7fefffffffffffff, 0x7fefffffffffffff, 0x7fefffffffffffff, 5
        FBIN    fadd.d, rup, 0x7fefffffffffffff, 0x7fefffffffffffff, 0x7ff0000000000000, 5
        FBIN    fadd.d, rmm, 0x7fefffffffffffff, 0x7fefffffffffffff, 0x7ff0000000000000, 5

# Square root in every rounding mode
        TEST_CASE(5)
        FUN     fsqrt.d, rne, 0x4000000000000000, 0x3ff6a09e667f3bcd, 1
        FUN     fsqrt.d, rne, 0x4008000000000000, 0x3ffbb67ae8584caa, 1
        FUN     fsqrt.d, rtz, 0x4000000000000000, 0x3ff6a09e667f3bcc, 1
        FUN     fsqrt.d, rtz, 0x4008000000000000, 0x3ffbb67ae8584caa, 1
        FUN     fsqrt.d, rdn, 0x4000000000000000, 0x3ff6a09e667f3bcc, 1
        FUN     fsqrt.d, rdn, 0x4008000000000000, 0x3ffbb67ae8584caa, 1
        FUN     fsqrt.d, rup, 0x4000000000000000, 0x3ff6a09e667f3bcd, 1
        FUN     fsqrt.d, rup, 0x4008000000000000, 0x3ffbb67ae8584cab, 1
        FUN     fsqrt.d, rmm, 0x4000000000000000, 0x3ff6a09e667f3bcd, 1
        FUN     fsqrt.d, rmm, 0x4008000000000000, 0x3ffbb67ae8584caa, 1
        FUN     fsqrt.d, rne, 0xbff0000000000000, 0x7ff8000000000000, 16
        FUN     fsqrt.d, rne, 0x8000000000000000, 0x8000000000000000, 0

# Fused multiply-add family
        TEST_CASE(6)
        FTRI    fmadd.d, rne, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbc90000000000000, 0
        FTRI    fmsub.d, rne, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x4000000000000000, 1
        FTRI    fnmsub.d, rne, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xc000000000000000, 1
        FTRI    fnmadd.d, rne, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3c90000000000000, 0
        FTRI    fmadd.d, rtz, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbc90000000000000, 0
        FTRI    fmsub.d, rtz, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3fffffffffffffff, 1
        FTRI    fnmsub.d, rtz, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbfffffffffffffff, 1
        FTRI    fnmadd.d, rtz, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3c90000000000000, 0
        FTRI    fmadd.d, rdn, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbc90000000000000, 0
        FTRI    fmsub.d, rdn, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3fffffffffffffff, 1
        FTRI    fnmsub.d, rdn, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xc000000000000000, 1
        FTRI    fnmadd.d, rdn, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3c90000000000000, 0
        FTRI    fmadd.d, rup, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbc90000000000000, 0
        FTRI    fmsub.d, rup, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x4000000000000000, 1
        FTRI    fnmsub.d, rup, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbfffffffffffffff, 1
        FTRI    fnmadd.d, rup, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3c90000000000000, 0
        FTRI    fmadd.d, rmm, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xbc90000000000000, 0
        FTRI    fmsub.d, rmm, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x4000000000000000, 1
        FTRI    fnmsub.d, rmm, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0xc000000000000000, 1
        FTRI    fnmadd.d, rmm, 0x4008000000000000, 0x3fd5555555555555, 0xbff0000000000000, 0x3c90000000000000, 0

# Sign injection
        TEST_CASE(7)
        FBIN    fsgnj.d, x, 0x3ff0000000000000, 0xbff0000000000000, 0xbff0000000000000, 0
        FBIN    fsgnjn.d, x, 0x3ff0000000000000, 0xbff0000000000000, 0x3ff0000000000000, 0
        FBIN    fsgnjx.d, x, 0xbff0000000000000, 0xbff0000000000000, 0x3ff0000000000000, 0
        FBIN    fsgnj.d, x, 0x7ff0000000000001, 0x0, 0x7ff0000000000001, 0

# Minimum and maximum with NaN and signed zero
        TEST_CASE(8)
        FBIN    fmin.d, x, 0x7ff8000000000000, 0x3ff0000000000000, 0x3ff0000000000000, 0
        FBIN    fmin.d, x, 0x3ff0000000000000, 0x7ff0000000000001, 0x3ff0000000000000, 16
        FBIN    fmin.d, x, 0x7ff8000000000000, 0x7ff8000000000000, 0x7ff8000000000000, 0
        FBIN    fmin.d, x, 0x7ff0000000000001, 0x7ff8000000000000, 0x7ff8000000000000, 16
        FBIN    fmin.d, x, 0x8000000000000000, 0x0, 0x8000000000000000, 0
        FBIN    fmin.d, x, 0x0, 0x8000000000000000, 0x8000000000000000, 0
        FBIN    fmin.d, x, 0xfff0000000000000, 0x3ff0000000000000, 0xfff0000000000000, 0
        FBIN    fmax.d, x, 0x7ff8000000000000, 0x3ff0000000000000, 0x3ff0000000000000, 0
        FBIN    fmax.d, x, 0x3ff0000000000000, 0x7ff0000000000001, 0x3ff0000000000000, 16
        FBIN    fmax.d, x, 0x7ff8000000000000, 0x7ff8000000000000, 0x7ff8000000000000, 0
        FBIN    fmax.d, x, 0x7ff0000000000001, 0x7ff8000000000000, 0x7ff8000000000000, 16
        FBIN    fmax.d, x, 0x8000000000000000, 0x0, 0x0, 0
        FBIN    fmax.d, x, 0x0, 0x8000000000000000, 0x0, 0
        FBIN    fmax.d, x, 0xfff0000000000000, 0x3ff0000000000000, 0x3ff0000000000000, 0

# Compares
        TEST_CASE(9)
        FCMP    feq.d, 0x3ff0000000000000, 0x3ff0000000000000, 1, 0
        FCMP    feq.d, 0x7ff8000000000000, 0x3ff0000000000000, 0, 0
        FCMP    feq.d, 0x7ff0000000000001, 0x3ff0000000000000, 0, 16
        FCMP    flt.d, 0x7ff8000000000000, 0x3ff0000000000000, 0, 16
        FCMP    fle.d, 0x3ff0000000000000, 0x7ff8000000000000, 0, 16
        FCMP    flt.d, 0xbff0000000000000, 0x3ff0000000000000, 1, 0
        FCMP    fle.d, 0x8000000000000000, 0x0, 1, 0
        FCMP    flt.d, 0x8000000000000000, 0x0, 0, 0
        FCMP    feq.d, 0x8000000000000000, 0x0, 1, 0

# Classification
        TEST_CASE(10)
        FCLASS  fclass.d, 0xfff0000000000000, 1
        FCLASS  fclass.d, 0xbff0000000000000, 2
        FCLASS  fclass.d, 0x8000000000000001, 4
        FCLASS  fclass.d, 0x8000000000000000, 8
        FCLASS  fclass.d, 0x0, 16
        FCLASS  fclass.d, 0x1, 32
        FCLASS  fclass.d, 0x3ff0000000000000, 64
        FCLASS  fclass.d, 0x7ff0000000000000, 128
        FCLASS  fclass.d, 0x7ff0000000000001, 256
        FCLASS  fclass.d, 0x7ff8000000000000, 512

# Conversions to integer in every rounding mode
        TEST_CASE(11)
        FCVTI   fcvt.w.d, rne, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.l.d, rne, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.wu.d, rne, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.lu.d, rne, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.w.d, rne, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.d, rne, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.d, rne, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.lu.d, rne, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.w.d, rne, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.l.d, rne, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.wu.d, rne, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.lu.d, rne, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.w.d, rtz, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.l.d, rtz, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.wu.d, rtz, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.lu.d, rtz, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.w.d, rtz, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.d, rtz, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.d, rtz, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.lu.d, rtz, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.w.d, rtz, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.l.d, rtz, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.wu.d, rtz, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.lu.d, rtz, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.w.d, rdn, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.l.d, rdn, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.wu.d, rdn, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.lu.d, rdn, 0x4004000000000000, 0x2, 1
        FCVTI   fcvt.w.d, rdn, 0xc004000000000000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.l.d, rdn, 0xc004000000000000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.wu.d, rdn, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.lu.d, rdn, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.w.d, rdn, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.l.d, rdn, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.wu.d, rdn, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.lu.d, rdn, 0x400c000000000000, 0x3, 1
        FCVTI   fcvt.w.d, rup, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.l.d, rup, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.wu.d, rup, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.lu.d, rup, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.w.d, rup, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.l.d, rup, 0xc004000000000000, 0xfffffffffffffffe, 1
        FCVTI   fcvt.wu.d, rup, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.lu.d, rup, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.w.d, rup, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.l.d, rup, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.wu.d, rup, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.lu.d, rup, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.w.d, rmm, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.l.d, rmm, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.wu.d, rmm, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.lu.d, rmm, 0x4004000000000000, 0x3, 1
        FCVTI   fcvt.w.d, rmm, 0xc004000000000000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.l.d, rmm, 0xc004000000000000, 0xfffffffffffffffd, 1
        FCVTI   fcvt.wu.d, rmm, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.lu.d, rmm, 0xc004000000000000, 0x0, 16
        FCVTI   fcvt.w.d, rmm, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.l.d, rmm, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.wu.d, rmm, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.lu.d, rmm, 0x400c000000000000, 0x4, 1
        FCVTI   fcvt.w.d, rtz, 0x7ff8000000000000, 0x7fffffff, 16
        FCVTI   fcvt.l.d, rtz, 0xfff0000000000000, 0x8000000000000000, 16
        FCVTI   fcvt.wu.d, rtz, 0x7ff0000000000000, 0xffffffffffffffff, 16

# Conversions from integer
        TEST_CASE(12)
        FCVTF   fcvt.d.w, x, 0xfffffffffffffff9, 0xc01c000000000000, 0
        FCVTF   fcvt.d.wu, x, 0xffffffff, 0x41efffffffe00000, 0
        FCVTF   fcvt.d.l, rne, 0x4000000000000001, 0x43d0000000000000, 1
        FCVTF   fcvt.d.lu, rne, 0xffffffffffffffff, 0x43f0000000000000, 1
        FCVTF   fcvt.d.l, rne, 0xbffffffffffffffd, 0xc3d0000000000000, 1
        FCVTF   fcvt.d.w, x, 0xfffffffffffffff9, 0xc01c000000000000, 0
        FCVTF   fcvt.d.wu, x, 0xffffffff, 0x41efffffffe00000, 0
        FCVTF   fcvt.d.l, rtz, 0x4000000000000001, 0x43d0000000000000, 1
        FCVTF   fcvt.d.lu, rtz, 0xffffffffffffffff, 0x43efffffffffffff, 1
        FCVTF   fcvt.d.l, rtz, 0xbffffffffffffffd, 0xc3d0000000000000, 1
        FCVTF   fcvt.d.w, x, 0xfffffffffffffff9, 0xc01c000000000000, 0
        FCVTF   fcvt.d.wu, x, 0xffffffff, 0x41efffffffe00000, 0
        FCVTF   fcvt.d.l, rdn, 0x4000000000000001, 0x43d0000000000000, 1
        FCVTF   fcvt.d.lu, rdn, 0xffffffffffffffff, 0x43efffffffffffff, 1
        FCVTF   fcvt.d.l, rdn, 0xbffffffffffffffd, 0xc3d0000000000001, 1
        FCVTF   fcvt.d.w, x, 0xfffffffffffffff9, 0xc01c000000000000, 0
        FCVTF   fcvt.d.wu, x, 0xffffffff, 0x41efffffffe00000, 0
        FCVTF   fcvt.d.l, rup, 0x4000000000000001, 0x43d0000000000001, 1
        FCVTF   fcvt.d.lu, rup, 0xffffffffffffffff, 0x43f0000000000000, 1
        FCVTF   fcvt.d.l, rup, 0xbffffffffffffffd, 0xc3d0000000000000, 1
        FCVTF   fcvt.d.w, x, 0xfffffffffffffff9, 0xc01c000000000000, 0
        FCVTF   fcvt.d.wu, x, 0xffffffff, 0x41efffffffe00000, 0
        FCVTF   fcvt.d.l, rmm, 0x4000000000000001, 0x43d0000000000000, 1
        FCVTF   fcvt.d.lu, rmm, 0xffffffffffffffff, 0x43f0000000000000, 1
        FCVTF   fcvt.d.l, rmm, 0xbffffffffffffffd, 0xc3d0000000000000, 1

# Narrowing and widening
        TEST_CASE(13)
        li      t0, 0x3fd5555555555555
        fmv.d.x fa0, t0
        fcvt.s.d fa1, fa0, rne
        fmv.x.w a0, fa1
        CHECK(a0, 0x3eaaaaab)
        fcvt.s.d fa1, fa0, rtz
        fmv.x.w a0, fa1
        CHECK(a0, 0x3eaaaaaa)
        fcvt.d.s fa2, fa1
        fmv.x.d a0, fa2
        CHECK(a0, 0x3fd5555540000000)

# Dynamic rounding mode from frm
        TEST_CASE(14)
        li      t0, 0x3ff0000000000000
        fmv.d.x fa0, t0
        li      t0, 0x4008000000000000
        fmv.d.x fa1, t0
        fsrmi   3
        fdiv.d  fa2, fa0, fa1
        fmv.x.d a0, fa2
        CHECK(a0, 0x3fd5555555555556)
        fsrmi   1
        fdiv.d  fa2, fa0, fa1
        fmv.x.d a0, fa2
        CHECK(a0, 0x3fd5555555555555)
        fsrmi   0

# Reserved rounding modes are illegal
        TEST_CASE(15)
        SET_HOOK(lv_hook_record)
        fsrmi   5
        fadd.d  fa2, fa0, fa1
        CHECK_TRAPS(1)
        CHECK_CAUSE(CAUSE_ILLEGAL)
        fsrmi   0
        .insn   r OP_FP, 5, 1, fa2, fa0, fa1
        CHECK_TRAPS(2)
        CHECK_CAUSE(CAUSE_ILLEGAL)
        CLEAR_HOOK

# Loads and stores, full and compressed
        TEST_CASE(16)
        la      s0, fp_buffer
        li      t0, 0x3ff8000000000000
        fmv.d.x fs0, t0
        fsd     fs0, 0(s0)
        fld     fs1, 0(s0)
        c.fsd   fs1, 8(s0)
        c.fld   fa5, 8(s0)
        addi    sp, sp, -16
        c.fsdsp fa5, 0(sp)
        c.fldsp fa4, 0(sp)
        addi    sp, sp, 16
        fmv.x.d a0, fa4
        CHECK(a0, 0x3ff8000000000000)
        ld      a1, 8(s0)
        CHECK(a1, 0x3ff8000000000000)

# Moves between register files
        TEST_CASE(17)
        li      t0, 0xfff0000000000001
        fmv.d.x ft0, t0
        fmv.x.d a0, ft0
        CHECKR(a0, t0)
        fmv.d   ft1, ft0
        fneg.d  ft2, ft1
        fabs.d  ft3, ft1
        fmv.x.d a1, ft2
        CHECK(a1, 0x7ff0000000000001)
        fmv.x.d a2, ft3
        CHECK(a2, 0x7ff0000000000001)

        li      a0, 0
        ret

        .bss
        .balign 16
fp_buffer:
        .skip   64
