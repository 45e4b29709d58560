// =============================================================================
// pred_diverge_vm.c : trained candidates whose body path loses its page
// =============================================================================

#include "lv_vm.h"

#define VA_CODE      0x40000000ull
#define VA_ENTRY     (VA_CODE + 0x1000)
#define FRAME(n)     (CODE_AREA + 0x1000 * (n))
#define TRAIN_PASSES 200
#define FALSE_PASSES 300
#define ROUNDS       4
#define ASID_RUN     4
#define SEED         0x6a09e667f3bcc909ull
#define TEXT_(x)     #x
/* lui t6 whose upper half is c.addi t5, 1 */
#define LUI_OVER     0x0f050
#define TEXT(x)      TEXT_(x)

/* Three pages of S-mode code. The loop on the middle page holds four
 * candidates on random bits. The type 1 body of pd_one jumps to the page
 * below and back, and the type 3 taken path of pd_three lies on the page
 * above. Bit 0 of a0 masks their random bits, and with it clear pd_one is
 * always taken and pd_three never, so neither outer page is executed and
 * both may be unmapped. a0 returns a count of outer-page entries.
 *
 * With bit 0 clear the type 1 body of pd_two also branches to the halfword
 * before its reconvergence point, where a 32-bit lui holds that point as its
 * upper half. Region marking then runs past it to the guard of pd_next,
 * whose region is in flight when the diverged guard flushes. pd_two sits at
 * the loop head, out of the learner's window after pd_three.
 *
 * Fetch closes a region at the end of the block that holds its
 * reconvergence point and flags no guard in that block, so a jump ends the
 * block after each join that another guard follows. */
extern const char pd_code[], pd_code_end[];

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"
    "        .option norvc\n"
    "        .balign 4096\n"
    "pd_code:\n"

    "pd_one_body:\n"
    "        addi    t3, t3, 1\n"
    "        xor     t4, t4, a0\n"
    "        j       pd_one_join\n"
    "        .fill   (pd_code + 0x1000 - .) / 4, 4, 0x00000013\n"

    "        andi    a2, a0, 1\n"
    "        ori     a0, a0, 0x100\n"
    "        li      a1, " TEXT(TRAIN_PASSES) "\n"
    "        beqz    a2, 1f\n"
    "        li      a1, " TEXT(FALSE_PASSES) "\n"
    "1:      li      t3, 0\n"
    "pd_loop:\n"
    "        slli    t1, a0, 13\n"
    "        xor     a0, a0, t1\n"
    "        srli    t1, a0, 7\n"
    "        xor     a0, a0, t1\n"
    "        slli    t1, a0, 17\n"
    "        xor     a0, a0, t1\n"
    "        srli    t0, a0, 2\n"
    "        andi    t0, t0, 1\n"
    "        xori    t2, a2, 1\n"
    "pd_two_guard:\n"
    "        beqz    t0, pd_two_join\n"
    "        addi    a3, a3, 1\n"
    "        bnez    t2, pd_two_over\n"
    "        xor     a4, a4, a3\n"
    "        j       pd_two_join\n"
    "pd_two_over:\n"
    "        lui     t6, " TEXT(LUI_OVER) "\n"
    "        .set    pd_two_join, pd_two_over + 2\n"
    "        .rept 8\n"
    "        addi    a5, a5, 1\n"
    "        .endr\n"
    "        srli    t0, a0, 3\n"
    "        andi    t0, t0, 1\n"
    "pd_next_guard:\n"
    "        beqz    t0, pd_next_join\n"
    "        addi    a4, a4, 1\n"
    "        xor     a5, a5, a4\n"
    "pd_next_join:\n"
    "        j       pd_one_head\n"
    "pd_one_head:\n"
    "        and     t0, a0, a2\n"
    "pd_one_guard:\n"
    "        beqz    t0, pd_one_join\n"
    "        j       pd_one_body\n"
    "pd_one_join:\n"
    "        j       pd_three_head\n"
    "pd_three_head:\n"
    "        srli    t0, a0, 1\n"
    "        and     t0, t0, a2\n"
    "pd_three_guard:\n"
    "        bnez    t0, pd_three_taken\n"
    "        xor     t4, t4, a0\n"
    "pd_three_join:\n"
    "        addi    a1, a1, -1\n"
    "        bnez    a1, pd_loop\n"
    "        mv      a0, t3\n"
    "        ecall\n"
    "        .fill   (pd_code + 0x2000 - .) / 4, 4, 0x00000013\n"

    "pd_three_taken:\n"
    "        addi    t3, t3, 2\n"
    "        srli    t4, t4, 1\n"
    "        j       pd_three_join\n"
    "pd_code_end:\n"

    "        .option pop\n"
    "        .popsection\n");

static uint64_t run(struct vm_space *space, uint64_t mask)
{
    return lv_enter(VA_ENTRY, MODE_S, vm_satp(space, ASID_RUN), (SEED & ~1ull) | mask,
                    LOWER_STACK);
}

uint64_t test_main(void)
{
    struct vm_space space;
    vm_init(&space, 3);
    code_copy(FRAME(0), pd_code, pd_code_end);
    for (int page = 0; page < 3; page++)
        vm_map(&space, VA_CODE + 0x1000 * page, FRAME(page), 0, PTE_LEAF(PTE_X));

    /* Each round trains both candidates with the outer pages mapped, then
     * removes them and runs the loop with both bodies on the false path. A
     * fetch there must end the region without a trap. The false-path run
     * lasts longer than an epoch of the throttle, so it meets an epoch in
     * which the entries may predicate. */
    volatile uint64_t *below = vm_entry(&space, VA_CODE, 0);
    volatile uint64_t *above = vm_entry(&space, VA_CODE + 0x2000, 0);
    for (int round = 0; round < ROUNDS; round++) {
        *below = ((FRAME(0) >> 12) << 10) | PTE_LEAF(PTE_X);
        *above = ((FRAME(2) >> 12) << 10) | PTE_LEAF(PTE_X);
        sfence_all();
        uint64_t entered = run(&space, 1);
        if (entered == 0 || entered >= 3 * TRAIN_PASSES)
            return 1;
        *below = 0;
        *above = 0;
        sfence_all();
        if (run(&space, 0) != 0)
            return 2;
    }

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
