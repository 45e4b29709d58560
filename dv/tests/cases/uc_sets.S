# =============================================================================
# uc_sets.S : short blocks crowded onto few sets
# =============================================================================

#include "lv_test.h"

# Every block folds its number into s4 (s4 * 33 + id). Block k of the third
# group is placed k * 32 bytes into its KiB on a 32 KiB boundary, so that
# bits 9:5 equal bits 14:10 and their XOR is the same for every block.

#define REPEATS      10
#define RANDOM_RUNS  80
#define CHAINS       7

        .macro  BODY
        .set    block_id, block_id + 1
        FULL(slli  t0, s4, 5)
        c.add   s4, t0
        FULL(addi  s4, s4, block_id)
        .endm

        .macro  SLOT stride, skew
        .balign \stride
        .fill   ((slot_index * \skew) & 0x3e0) / 2, 2, 0x0001
        .set    slot_index, slot_index + 1
        .endm

        .macro  CHAIN name, count, stride, skew
        .set    \name\()_first, block_id + 1
        SLOT    \stride, \skew
\name:
        .rept   \count - 1
        BODY
        j       1f
        SLOT    \stride, \skew
1:
        .endr
        BODY
        ret
        .endm

        .set    block_id, 0
        .set    slot_index, 0

        .text
        .globl  test_main
test_main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

# Fixed schedule
        TEST_CASE(1)
        li      s4, 0
        li      s5, REPEATS
1:      la      s6, schedule
2:      lbu     a0, 0(s6)
        li      t0, 0xff
        beq     a0, t0, 3f
        call    run_chain
        addi    s6, s6, 1
        j       2b
3:      addi    s5, s5, -1
        bnez    s5, 1b

        li      a1, 0
        li      s5, REPEATS
1:      la      s6, schedule
2:      lbu     a0, 0(s6)
        li      t0, 0xff
        beq     a0, t0, 3f
        call    fold_chain
        addi    s6, s6, 1
        j       2b
3:      addi    s5, s5, -1
        bnez    s5, 1b
        CHECKR(s4, a1)

# Random schedule
        TEST_CASE(2)
        li      s4, 0
        li      s2, 0x9b05688c2b3e6c1f
        li      s5, RANDOM_RUNS
1:      XORSHIFT(s2)
        srli    a0, s2, 7
        li      t0, CHAINS
        remu    a0, a0, t0
        call    run_chain
        addi    s5, s5, -1
        bnez    s5, 1b

        li      a1, 0
        li      s2, 0x9b05688c2b3e6c1f
        li      s5, RANDOM_RUNS
1:      XORSHIFT(s2)
        srli    a0, s2, 7
        li      t0, CHAINS
        remu    a0, a0, t0
        call    fold_chain
        addi    s5, s5, -1
        bnez    s5, 1b
        CHECKR(s4, a1)

        ld      ra, 8(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

# Run one chain
run_chain:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        slli    t0, a0, 3
        la      t1, chain_entry
        add     t1, t1, t0
        ld      t1, 0(t1)
        jalr    ra, 0(t1)
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

# Model of one chain
fold_chain:
        slli    t0, a0, 3
        la      t1, chain_first
        add     t1, t1, t0
        ld      t2, 0(t1)
        la      t1, chain_count
        add     t1, t1, t0
        ld      t3, 0(t1)
1:      slli    t0, a1, 5
        add     a1, a1, t0
        add     a1, a1, t2
        addi    t2, t2, 1
        addi    t3, t3, -1
        bnez    t3, 1b
        ret

# =============================================================================
# Chains
# =============================================================================

# 1 KiB stride
        CHAIN   chain_a, 6, 1024, 0
        CHAIN   chain_b, 6, 1024, 0
        CHAIN   chain_c, 12, 1024, 0

# 4 KiB stride
        CHAIN   chain_d, 6, 4096, 0
        CHAIN   chain_e, 8, 4096, 0

# 1 KiB stride, skewed
        .balign 32768
        .set    slot_index, 0
        CHAIN   chain_f, 6, 1024, 32
        CHAIN   chain_g, 6, 1024, 32

        .section .rodata
        .balign 8
chain_entry:
        .dword  chain_a, chain_b, chain_c, chain_d, chain_e, chain_f, chain_g
chain_first:
        .dword  chain_a_first, chain_b_first, chain_c_first, chain_d_first
        .dword  chain_e_first, chain_f_first, chain_g_first
chain_count:
        .dword  6, 6, 12, 6, 8, 6, 6

# Chains in pairs and between others of the same set
schedule:
        .byte   0, 0, 1, 1, 0, 2, 0, 3, 3, 4, 4, 3, 5, 5, 6, 6, 5, 2, 1, 0
        .byte   0xff
