# =============================================================================
# kern_redirect_ftq.S : mispredicts while a slow load holds the ROB head
# =============================================================================

#include "lv_test.h"

# Each pass starts with a load from the slow range, which the testbench
# back end serves with a long latency. The short-block loop behind it fills
# the ROB, so rename stalls and the FTQ fills, while the random branch in
# the loop keeps resolving mispredicted. The loaded values are written
# first, so memory contents never depend on the loader.

#define PASSES      20
#define INNER       80
#define SLOW_STRIDE 0x1040

        .text
        .globl  test_main
test_main:

# Slow-range values
        li      s7, SLOW_BASE
        li      t0, 0
        li      t1, PASSES
1:      mul     t2, t0, t0
        addi    t2, t2, 7
        sd      t2, 0(s7)
        li      t3, SLOW_STRIDE
        add     s7, s7, t3
        addi    t0, t0, 1
        bne     t0, t1, 1b

        li      s2, 0x2545f4914f6cdd1d
        li      s3, 0
        li      s6, 0
        li      s9, 0
        li      s7, SLOW_BASE
        li      s10, PASSES
        TEST_CASE(1)

# Slow load, then a loop that does not depend on it
pass:
        ld      s11, 0(s7)
        li      s8, INNER
inner:
        XORSHIFT(s2)
        andi    t2, s2, 1
        add     s6, s6, t2
        beqz    t2, skip
        addi    s3, s3, 1
skip:
        addi    s8, s8, -1
        bnez    s8, inner

# Fold the slow value in, next address
        add     s9, s9, s11
        li      t3, SLOW_STRIDE
        add     s7, s7, t3
        addi    s10, s10, -1
        bnez    s10, pass

# Sum of i*i + 7 for i below PASSES
        CHECKR(s3, s6)
        TEST_CASE(2)
        li      t0, (PASSES - 1) * PASSES * (2 * PASSES - 1) / 6 + 7 * PASSES
        CHECKR(s9, t0)
        li      a0, 0
        ret
