# =============================================================================
# edge_jal.S : first runs of jumps straddling a block end
# =============================================================================

#include "lv_test.h"

#ifndef PASSES
#define PASSES  24
#endif

# Every site is reached by a taken jump to its first byte, so a fetch block
# starts there, and its JAL on halfword 15 straddles into the next block. The
# JAL skips the rest of that block and lands on the block after it, the next
# sequential block of the one it skips. Eight sites of a group share one
# main BTB set (PC[10:1] xor PC[20:11]), so with four ways a pass evicts each
# before its next run and every pass runs the JALs unpredicted. The groups
# start at four offsets of a line. s1 and s3 count the code before and after
# each JAL, s4 the skipped halfwords, which are never run.

# The code is placed 64 KiB aligned so that bits 15:11 of a site's address
# are its chunk number
        .section .text.sites, "ax"
        .balign 65536
sites:

# Site of group g in chunk k, set bits 10:1 equal to base ^ k
        .macro  JAL_SITE group, base, k, next
        .org    (\k) * 0x800 + (((\base) ^ (\k)) << 1)
site_\group\()_\k:
        .rept   15
        c.addi  s1, 1
        .endr
        FULL(jal   x0, land_\group\()_\k)
        .rept   15
        c.addi  s4, 1
        .endr
land_\group\()_\k:
        c.addi  s3, 1
        j       \next
        .endm

        .macro  JAL_CHUNK k, next
        JAL_SITE 0, 0x040, \k, site_0_\next
        JAL_SITE 1, 0x148, \k, site_1_\next
        JAL_SITE 2, 0x250, \k, site_2_\next
        JAL_SITE 3, 0x358, \k, site_3_\next
        .endm

        JAL_CHUNK 0, 1
        JAL_CHUNK 1, 2
        JAL_CHUNK 2, 3
        JAL_CHUNK 3, 4
        JAL_CHUNK 4, 5
        JAL_CHUNK 5, 6
        JAL_CHUNK 6, 7
        JAL_SITE 0, 0x040, 7, site_1_0
        JAL_SITE 1, 0x148, 7, site_2_0
        JAL_SITE 2, 0x250, 7, site_3_0
        JAL_SITE 3, 0x358, 7, pass_end

        .text
        .globl  test_main
test_main:
        mv      s8, ra
        li      s1, 0
        li      s3, 0
        li      s4, 0
        li      s6, PASSES
        TEST_CASE(1)

pass_loop:
#ifdef COLD
        fence.i
#endif
        j       site_0_0
pass_end:
        addi    s6, s6, -1
        bnez    s6, pass_loop

# 32 sites a pass
        TEST_CASE(2)
        CHECK(s1, 15 * 32 * PASSES)
        CHECK(s3, 32 * PASSES)
        CHECK(s4, 0)
        mv      ra, s8
        li      a0, 0
        ret
