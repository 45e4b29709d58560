// =============================================================================
// vm_page_jump.c : taken straddling jump at a page end under Sv39
// =============================================================================

#include "lv_vm.h"

#define RAM_GIGA  0x80000000ull
#define VA_A      0x40000000ull
#define VA_B      (VA_A + 0x1000)
#define FRAME_A   CODE_AREA
#define FRAME_B   (CODE_AREA + 0x1000)
#define TRAIN     40
#define SHORT     4

/* Loop of a0 passes whose closing jump is the last instruction of its page,
 * in a block that the page cuts short. The result is the pass count. The
 * exit branch waits for three divides, so that the fetch of a jump on its
 * false path has its walk answered before the branch resolves. */
extern const char snip_page_jump[], snip_page_jump_at[], snip_page_jump_end[];

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"
    "        .option norvc\n"
    "        .balign 4\n"
    "snip_page_jump:\n"
    "        li      a1, 0\n"
    "        li      a4, 1\n"
    "        j       2f\n"
    "1:      mv      a0, a1\n"
    "        ecall\n"
    "2:      addi    a1, a1, 1\n"
    "        addi    a0, a0, -1\n"
    "        divu    t2, a0, a4\n"
    "        divu    t2, t2, a4\n"
    "        divu    t2, t2, a4\n"
    "        beqz    t2, 1b\n"
    "snip_page_jump_at:\n"
    "        j       2b\n"
    "snip_page_jump_end:\n"
    "        .option pop\n"
    "        .popsection\n");

static int check(uint64_t result, uint64_t cause, uint64_t epc, uint64_t tval)
{
    return result == RESULT_TRAP(cause) && lv_last_cause == cause &&
           lv_last_epc == epc && lv_last_tval == tval;
}

uint64_t test_main(void)
{
    struct vm_space space;
    vm_init(&space, 3);

    /* The jump starts at the last halfword of page A */
    uint64_t at = snip_page_jump_at - snip_page_jump;
    uint64_t start = 4096 - 2 - at;
    code_copy(FRAME_A + start, snip_page_jump, snip_page_jump_end);
    uint64_t entry = VA_A + start;

    vm_map(&space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    vm_map(&space, VA_A, FRAME_A, 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_B, FRAME_B, 0, PTE_LEAF(PTE_X));
    uint64_t satp = vm_satp(&space, 2);
    sfence_all();

    /* Both pages mapped: the jump is predicted and its rest fetched */
    if (lv_enter(entry, MODE_S, satp, TRAIN, LOWER_STACK) != TRAIN)
        return 1;
    if (lv_enter(entry, MODE_S, satp, TRAIN, LOWER_STACK) != TRAIN)
        return 2;

    /* Page B gone. One pass leaves the loop before the jump, which is
     * fetched on the false path only and must not trap. */
    *vm_entry(&space, VA_B, 0) = 0;
    sfence_all();
    for (int round = 0; round < SHORT; round++) {
        if (lv_enter(entry, MODE_S, satp, 1, LOWER_STACK) != 1)
            return 3;
        if (lv_last_cause != CAUSE_ECALL_S)
            return 4;
    }

    /* Two passes reach the jump on the true path, which traps at the page
     * of its second half */
    if (!check(lv_enter(entry, MODE_S, satp, 2, LOWER_STACK), CAUSE_FETCH_PAGE,
               VA_A + 4094, VA_B))
        return 6;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
