// =============================================================================
// pred_vm.c : trained candidates after a satp switch and a page removal
// =============================================================================

#include "lv_vm.h"

#define VA_CODE    0x40000000ull
#define FRAME(n)   (CODE_AREA + 0x1000 * (n))
#define PASSES     500
#define ROUNDS     4
#define TEXT_(x)   #x
#define TEXT(x)    TEXT_(x)
#define SEED       0x9b05688c2b3e6c1full

#define ASID_ONE   1
#define ASID_TWO   2
#define ASID_EDGE  3

/* Snippets run PASSES passes in S mode. Bit 0 of a0 masks the random bit and
 * the rest seeds the random words, and a0 returns a count of body entries.
 * The guard of pv_one and pv_two sits at the same offset with different
 * targets.
 *
 * pv_edge puts its guard near the end of a page and its taken path at the
 * start of the next one, which jumps back (type 3). With a2 = 0 the guard
 * is never taken, so that page is never executed and may be unmapped. */
extern const char pv_one[], pv_one_end[];
extern const char pv_two[], pv_two_end[];
extern const char pv_edge[], pv_edge_end[];

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"
    "        .option norvc\n"

    "        .balign 4\n"
    "pv_one:\n"
    "        andi    a2, a0, 1\n"
    "        ori     a0, a0, 0x100\n"
    "        li      a1, " TEXT(PASSES) "\n"
    "        li      t3, 0\n"
    "1:      slli    t1, a0, 13\n"
    "        xor     a0, a0, t1\n"
    "        srli    t1, a0, 7\n"
    "        xor     a0, a0, t1\n"
    "        slli    t1, a0, 17\n"
    "        xor     a0, a0, t1\n"
    "        and     t0, a0, a2\n"
    "        beqz    t0, 2f\n"
    "        addi    t3, t3, 1\n"
    "        xor     t4, t4, a0\n"
    "2:      addi    a1, a1, -1\n"
    "        bnez    a1, 1b\n"
    "        mv      a0, t3\n"
    "        ecall\n"
    "pv_one_end:\n"

    "        .balign 4\n"
    "pv_two:\n"
    "        andi    a2, a0, 1\n"
    "        ori     a0, a0, 0x100\n"
    "        li      a1, " TEXT(PASSES) "\n"
    "        li      t3, 0\n"
    "1:      slli    t1, a0, 13\n"
    "        xor     a0, a0, t1\n"
    "        srli    t1, a0, 7\n"
    "        xor     a0, a0, t1\n"
    "        slli    t1, a0, 17\n"
    "        xor     a0, a0, t1\n"
    "        and     t0, a0, a2\n"
    "        beqz    t0, 2f\n"
    "        xor     t4, t4, a0\n"
    "        srli    t4, t4, 1\n"
    "        addi    t3, t3, 2\n"
    "        or      t4, t4, a0\n"
    "2:      addi    a1, a1, -1\n"
    "        bnez    a1, 1b\n"
    "        mv      a0, t3\n"
    "        ecall\n"
    "pv_two_end:\n"

    "        .balign 4096\n"
    "pv_edge:\n"
    "        andi    a2, a0, 1\n"
    "        ori     a0, a0, 0x100\n"
    "        li      a1, " TEXT(PASSES) "\n"
    "        li      t3, 0\n"
    "        j       1f\n"
    "        .fill   (pv_edge + 0xfe0 - 28 - .) / 4, 4, 0x00000013\n"
    "1:      slli    t1, a0, 13\n"
    "        xor     a0, a0, t1\n"
    "        srli    t1, a0, 7\n"
    "        xor     a0, a0, t1\n"
    "        slli    t1, a0, 17\n"
    "        xor     a0, a0, t1\n"
    "        and     t0, a0, a2\n"
    "        bnez    t0, 3f\n"
    "        xor     t4, t4, a0\n"
    "        addi    t4, t4, 1\n"
    "2:      addi    a1, a1, -1\n"
    "        bnez    a1, 1b\n"
    "        mv      a0, t3\n"
    "        ecall\n"
    "        .fill   (pv_edge + 0x1000 - .) / 4, 4, 0x00000013\n"
    "3:      addi    t3, t3, 1\n"
    "        srli    t4, t4, 1\n"
    "        j       2b\n"
    "pv_edge_end:\n"

    "        .option pop\n"
    "        .popsection\n");

static uint64_t run(struct vm_space *space, uint64_t asid, uint64_t mask)
{
    return lv_enter(VA_CODE, MODE_S, vm_satp(space, asid), (SEED & ~1ull) | mask,
                    LOWER_STACK);
}

uint64_t test_main(void)
{
    struct vm_space one, two, edge;
    vm_init(&one, 3);
    vm_init(&two, 3);
    vm_init(&edge, 3);
    code_copy(FRAME(0), pv_one, pv_one_end);
    code_copy(FRAME(1), pv_two, pv_two_end);
    code_copy(FRAME(2), pv_edge, pv_edge_end);

    vm_map(&one, VA_CODE, FRAME(0), 0, PTE_LEAF(PTE_X));
    vm_map(&two, VA_CODE, FRAME(1), 0, PTE_LEAF(PTE_X));
    vm_map(&edge, VA_CODE, FRAME(2), 0, PTE_LEAF(PTE_X));
    vm_map(&edge, VA_CODE + 0x1000, FRAME(3), 0, PTE_LEAF(PTE_X));
    sfence_all();

    /* Both spaces alternate without a fence, each through a satp write */
    uint64_t total = 0;
    for (int i = 0; i < 4; i++) {
        uint64_t first = run(&one, ASID_ONE, 1);
        uint64_t second = run(&two, ASID_TWO, 1);
        if (first == 0 || first >= PASSES || second == 0 || second >= 2 * PASSES)
            return 1;
        total += first + second;
    }
    if (total == 0)
        return 2;

    /* The page edge candidate trains on random bits with both pages mapped.
     * Then the taken path's page goes away and the guard is never taken, so
     * fetching that page on the false path must not trap. Each round starts
     * the unmapped run from a predictor trained on random directions. */
    volatile uint64_t *taken_page = vm_entry(&edge, VA_CODE + 0x1000, 0);
    for (int i = 0; i < ROUNDS; i++) {
        *taken_page = ((FRAME(3) >> 12) << 10) | PTE_LEAF(PTE_X);
        sfence_all();
        uint64_t taken = run(&edge, ASID_EDGE, 1);
        if (taken == 0 || taken >= PASSES)
            return 3;
        *taken_page = 0;
        sfence_all();
        if (run(&edge, ASID_EDGE, 0) != 0)
            return 4;
    }

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
