// =============================================================================
// lv_snippets.h : position-independent code pieces for translated runs
// =============================================================================

#ifndef LV_SNIPPETS_H
#define LV_SNIPPETS_H

/* Every piece ends with an ECALL whose a0 is the result. */
extern const char snip_sum[], snip_sum_end[];
extern const char snip_cross[], snip_cross_end[];
extern const char snip_loop_edge[], snip_loop_edge_end[];
extern const char snip_value[], snip_value_end[];
extern const char snip_remap[], snip_remap_end[];
extern const char snip_switch[], snip_switch_end[];

/* Parameter block of snip_remap and snip_switch, passed in a0 */
struct snip_params {
    uint64_t pte_address;
    uint64_t pte_value;
    uint64_t target;
    uint64_t satp;
};

/* Offset of the straddling instruction inside snip_cross */
#define SNIP_CROSS_AT  4

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"

/* Sum of 1 to a0 */
    "        .balign 4\n"
    "snip_sum:\n"
    "        mv      t0, a0\n"
    "        li      a0, 0\n"
    "1:      add     a0, a0, t0\n"
    "        addi    t0, t0, -1\n"
    "        bnez    t0, 1b\n"
    "        ecall\n"
    "snip_sum_end:\n"

/* 32-bit instruction at offset 4, placed across a page end */
    "        .balign 4\n"
    "snip_cross:\n"
    "        .option rvc\n"
    "        c.li    a0, 0\n"
    "        c.addi  a0, 5\n"
    "        .option norvc\n"
    "        addi    a0, a0, 0x100\n"
    "        .option rvc\n"
    "        c.addi  a0, 1\n"
    "        .option norvc\n"
    "        ecall\n"
    "snip_cross_end:\n"

/* Loop whose closing branch is the last instruction of its page. The next
 * page is never executed and may be unmapped. */
    "        .balign 4\n"
    "snip_loop_edge:\n"
    "        li      t0, 20\n"
    "        li      t1, 0\n"
    "        j       2f\n"
    "3:      ecall\n"
    "2:      addi    t1, t1, 3\n"
    "        addi    t0, t0, -1\n"
    "        mv      a0, t1\n"
    "        beqz    t0, 3b\n"
    "        j       2b\n"
    "snip_loop_edge_end:\n"

/* Returns the constant in its first instruction */
    "        .balign 4\n"
    "snip_value:\n"
    "        li      a0, 0x111\n"
    "        ecall\n"
    "snip_value_end:\n"

/* S mode: rewrite one PTE, fence its address, jump to the target */
    "        .balign 4\n"
    "snip_remap:\n"
    "        ld      t1, 0(a0)\n"
    "        ld      t2, 8(a0)\n"
    "        ld      t3, 16(a0)\n"
    "        sd      t2, 0(t1)\n"
    "        sfence.vma t3, zero\n"
    "        jr      t3\n"
    "snip_remap_end:\n"

/* S mode: switch satp to another ASID, jump to the target */
    "        .balign 4\n"
    "snip_switch:\n"
    "        ld      t1, 24(a0)\n"
    "        ld      t3, 16(a0)\n"
    "        csrw    satp, t1\n"
    "        jr      t3\n"
    "snip_switch_end:\n"

    "        .option pop\n"
    "        .popsection\n");

#endif
