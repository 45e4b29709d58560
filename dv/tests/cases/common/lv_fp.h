// =============================================================================
// lv_fp.h : floating-point operation checks for test programs
// =============================================================================

#ifndef LV_FP_H
#define LV_FP_H

/* Operand format, set by the program before the include */
#if defined(LV_FP_DOUBLE)
#define FP_MOVE_IN   fmv.d.x
#define FP_MOVE_OUT  fmv.x.d
#elif defined(LV_FP_SINGLE)
#define FP_MOVE_IN   fmv.w.x
#define FP_MOVE_OUT  fmv.x.w
#else
#error "define LV_FP_DOUBLE or LV_FP_SINGLE before lv_fp.h"
#endif

/* Two-operand operation with result and flag check */
        .macro  FBIN op, rm, a, b, res, flags
        li      t0, \a
        FP_MOVE_IN fa0, t0
        li      t0, \b
        FP_MOVE_IN fa1, t0
        csrwi   fflags, 0
        .ifc    \rm, x
        \op    fa2, fa0, fa1
        .else
        \op    fa2, fa0, fa1, \rm
        .endif
        FP_MOVE_OUT a0, fa2
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

/* One-operand operation */
        .macro  FUN op, rm, a, res, flags
        li      t0, \a
        FP_MOVE_IN fa0, t0
        csrwi   fflags, 0
        \op    fa2, fa0, \rm
        FP_MOVE_OUT a0, fa2
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

/* Fused three-operand operation */
        .macro  FTRI op, rm, a, b, c, res, flags
        li      t0, \a
        FP_MOVE_IN fa0, t0
        li      t0, \b
        FP_MOVE_IN fa1, t0
        li      t0, \c
        FP_MOVE_IN fa3, t0
        csrwi   fflags, 0
        \op    fa2, fa0, fa1, fa3, \rm
        FP_MOVE_OUT a0, fa2
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

/* Compare into an integer register */
        .macro  FCMP op, a, b, res, flags
        li      t0, \a
        FP_MOVE_IN fa0, t0
        li      t0, \b
        FP_MOVE_IN fa1, t0
        csrwi   fflags, 0
        \op    a0, fa0, fa1
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

/* Classify */
        .macro  FCLASS op, a, res
        li      t0, \a
        FP_MOVE_IN fa0, t0
        \op    a0, fa0
        CHECK(a0, \res)
        .endm

/* Convert to integer */
        .macro  FCVTI op, rm, a, res, flags
        li      t0, \a
        FP_MOVE_IN fa0, t0
        csrwi   fflags, 0
        \op    a0, fa0, \rm
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

/* Convert from integer, rounding mode x for an exact conversion without one */
        .macro  FCVTF op, rm, a, res, flags
        li      t0, \a
        csrwi   fflags, 0
        .ifc    \rm, x
        \op    fa2, t0
        .else
        \op    fa2, t0, \rm
        .endif
        FP_MOVE_OUT a0, fa2
        CHECK(a0, \res)
        frflags a1
        CHECK(a1, \flags)
        .endm

#endif
