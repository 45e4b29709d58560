// =============================================================================
// kern_taken_vm.c : taken chains of every kind in U mode under Sv39
// =============================================================================

#include "lv_vm.h"

#define RAM_GIGA  0x80000000ull
#define SHORT     1000
#define LONG      200

/* The groups of kern_taken_mix, run in U mode from a user gigapage, so that
 * every fetch is translated and hits in the ITLB. taken_short runs one group
 * a0 times and taken_long eight groups a0 times. Each ends in ECALL with the
 * count of adds. lv_fail is out of reach of U mode, so a wrong path ends in
 * an EBREAK instead. */
extern const char taken_short[], taken_long[];

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"
    "        .option rvc\n"
    "        .macro  TAKEN_GROUP name, next\n"
    "        .balign 16\n"
    "\\name\\()_0:\n"
    "        c.addi  s2, 1\n"
    "        c.j     \\name\\()_1\n"
    "        .balign 16\n"
    "        .fill   3, 2, 0x0001\n"
    "\\name\\()_1:\n"
    "        c.addi  s2, 1\n"
    "        .option push\n"
    "        .option norvc\n"
    "        beq     s1, zero, \\name\\()_2\n"
    "        .option pop\n"
    "        .balign 16\n"
    "        .fill   5, 2, 0x0001\n"
    "\\name\\()_2:\n"
    "        c.addi  s2, 1\n"
    "        c.beqz  s1, \\name\\()_3\n"
    "        .balign 16\n"
    "\\name\\()_3:\n"
    "        c.addi  s2, 1\n"
    "        jal     \\name\\()_leaf\n"
    "        j       \\name\\()_4\n"
    "        .balign 16\n"
    "        .fill   1, 2, 0x0001\n"
    "\\name\\()_leaf:\n"
    "        c.addi  s2, 1\n"
    "        ret\n"
    "        .balign 16\n"
    "        .fill   2, 2, 0x0001\n"
    "\\name\\()_4:\n"
    "        c.addi  s2, 1\n"
    "        .option push\n"
    "        .option norvc\n"
    "        bnez    s1, \\name\\()_bad\n"
    "        .option pop\n"
    "        j       \\name\\()_5\n"
    "\\name\\()_bad:\n"
    "        ebreak\n"
    "        .balign 64\n"
    "        .fill   31, 2, 0x0001\n"
    "\\name\\()_5:\n"
    "        .option push\n"
    "        .option norvc\n"
    "        addi    s2, s2, 1\n"
    "        .option pop\n"
    "        j       \\next\n"
    "        .endm\n"
    "        .balign 64\n"
    "taken_short:\n"
    "        li      s1, 0\n"
    "        li      s2, 0\n"
    "        mv      s3, a0\n"
    "        j       short_0\n"
    "        TAKEN_GROUP short, short_end\n"
    "        .balign 16\n"
    "short_end:\n"
    "        addi    s3, s3, -1\n"
    "        bnez    s3, short_0\n"
    "        mv      a0, s2\n"
    "        ecall\n"
    "        .balign 64\n"
    "taken_long:\n"
    "        li      s1, 0\n"
    "        li      s2, 0\n"
    "        mv      s3, a0\n"
    "        j       long0_0\n"
    "        TAKEN_GROUP long0, long1_0\n"
    "        TAKEN_GROUP long1, long2_0\n"
    "        TAKEN_GROUP long2, long3_0\n"
    "        TAKEN_GROUP long3, long4_0\n"
    "        TAKEN_GROUP long4, long5_0\n"
    "        TAKEN_GROUP long5, long6_0\n"
    "        TAKEN_GROUP long6, long7_0\n"
    "        TAKEN_GROUP long7, long_end\n"
    "        .balign 16\n"
    "long_end:\n"
    "        addi    s3, s3, -1\n"
    "        bnez    s3, long0_0\n"
    "        mv      a0, s2\n"
    "        ecall\n"
    "        .option pop\n"
    "        .popsection\n");

uint64_t test_main(void)
{
    struct vm_space user;
    vm_init(&user, 3);
    vm_map(&user, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X | PTE_U));
    uint64_t satp = vm_satp(&user, 3);
    sfence_all();

    if (lv_enter((uint64_t)taken_short, MODE_U, satp, SHORT, LOWER_STACK) != 7 * SHORT)
        return 1;
    if (lv_last_cause != CAUSE_ECALL_U)
        return 2;
    if (lv_enter((uint64_t)taken_long, MODE_U, satp, LONG, LOWER_STACK) != 8 * 7 * LONG)
        return 3;
    if (lv_last_cause != CAUSE_ECALL_U)
        return 4;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
