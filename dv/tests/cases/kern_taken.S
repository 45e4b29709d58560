# =============================================================================
# kern_taken.S : chains of short blocks ending in taken jumps
# =============================================================================

#include "lv_test.h"

# The first chain has 8 jumps a pass and fits the L0 BTB. The second has 64
# and is served from the main BTB. Every block holds one add and one jump,
# with heads at mixed halfword offsets.

        .macro  CHAIN_BLOCK name, next, offset
        .balign 16
        .fill   \offset / 2, 2, 0x0001
\name:
        c.addi  s2, 1
        j       \next
        .endm

        .text
        .globl  test_main
test_main:
        li      s2, 0
        li      s3, 1000
        TEST_CASE(1)
        j       short_0

# Eight-jump chain
        CHAIN_BLOCK short_0, short_1, 2
        CHAIN_BLOCK short_1, short_2, 6
        CHAIN_BLOCK short_2, short_3, 0
        CHAIN_BLOCK short_3, short_4, 10
        CHAIN_BLOCK short_4, short_5, 4
        CHAIN_BLOCK short_5, short_6, 8
        CHAIN_BLOCK short_6, short_7, 2
        .balign 16
short_7:
        addi    s3, s3, -1
        bnez    s3, short_0

        li      t0, 7 * 1000
        bne     s2, t0, lv_fail

# Sixty-four-jump chain
        TEST_CASE(2)
        li      s2, 0
        li      s3, 200
        j       long_0

        CHAIN_BLOCK long_0, long_1, 0
        CHAIN_BLOCK long_1, long_2, 6
        CHAIN_BLOCK long_2, long_3, 12
        CHAIN_BLOCK long_3, long_4, 4
        CHAIN_BLOCK long_4, long_5, 10
        CHAIN_BLOCK long_5, long_6, 2
        CHAIN_BLOCK long_6, long_7, 8
        CHAIN_BLOCK long_7, long_8, 0
        CHAIN_BLOCK long_8, long_9, 6
        CHAIN_BLOCK long_9, long_10, 12
        CHAIN_BLOCK long_10, long_11, 4
        CHAIN_BLOCK long_11, long_12, 10
        CHAIN_BLOCK long_12, long_13, 2
        CHAIN_BLOCK long_13, long_14, 8
        CHAIN_BLOCK long_14, long_15, 0
        CHAIN_BLOCK long_15, long_16, 6
        CHAIN_BLOCK long_16, long_17, 12
        CHAIN_BLOCK long_17, long_18, 4
        CHAIN_BLOCK long_18, long_19, 10
        CHAIN_BLOCK long_19, long_20, 2
        CHAIN_BLOCK long_20, long_21, 8
        CHAIN_BLOCK long_21, long_22, 0
        CHAIN_BLOCK long_22, long_23, 6
        CHAIN_BLOCK long_23, long_24, 12
        CHAIN_BLOCK long_24, long_25, 4
        CHAIN_BLOCK long_25, long_26, 10
        CHAIN_BLOCK long_26, long_27, 2
        CHAIN_BLOCK long_27, long_28, 8
        CHAIN_BLOCK long_28, long_29, 0
        CHAIN_BLOCK long_29, long_30, 6
        CHAIN_BLOCK long_30, long_31, 12
        CHAIN_BLOCK long_31, long_32, 4
        CHAIN_BLOCK long_32, long_33, 10
        CHAIN_BLOCK long_33, long_34, 2
        CHAIN_BLOCK long_34, long_35, 8
        CHAIN_BLOCK long_35, long_36, 0
        CHAIN_BLOCK long_36, long_37, 6
        CHAIN_BLOCK long_37, long_38, 12
        CHAIN_BLOCK long_38, long_39, 4
        CHAIN_BLOCK long_39, long_40, 10
        CHAIN_BLOCK long_40, long_41, 2
        CHAIN_BLOCK long_41, long_42, 8
        CHAIN_BLOCK long_42, long_43, 0
        CHAIN_BLOCK long_43, long_44, 6
        CHAIN_BLOCK long_44, long_45, 12
        CHAIN_BLOCK long_45, long_46, 4
        CHAIN_BLOCK long_46, long_47, 10
        CHAIN_BLOCK long_47, long_48, 2
        CHAIN_BLOCK long_48, long_49, 8
        CHAIN_BLOCK long_49, long_50, 0
        CHAIN_BLOCK long_50, long_51, 6
        CHAIN_BLOCK long_51, long_52, 12
        CHAIN_BLOCK long_52, long_53, 4
        CHAIN_BLOCK long_53, long_54, 10
        CHAIN_BLOCK long_54, long_55, 2
        CHAIN_BLOCK long_55, long_56, 8
        CHAIN_BLOCK long_56, long_57, 0
        CHAIN_BLOCK long_57, long_58, 6
        CHAIN_BLOCK long_58, long_59, 12
        CHAIN_BLOCK long_59, long_60, 4
        CHAIN_BLOCK long_60, long_61, 10
        CHAIN_BLOCK long_61, long_62, 2
        CHAIN_BLOCK long_62, long_63, 8
        .balign 16
long_63:
        addi    s3, s3, -1
        bnez    s3, long_0

        li      t0, 63 * 200
        bne     s2, t0, lv_fail
        li      a0, 0
        ret
