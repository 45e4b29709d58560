// =============================================================================
// vm_fetch_fault.c : instruction page and access faults under Sv39
// =============================================================================

#include "lv_vm.h"
#include "lv_snippets.h"

#define RAM_GIGA     0x80000000ull

/* One virtual page for each case */
#define VA_GOOD      0x40000000ull
#define VA_NO_EXEC   0x40001000ull
#define VA_MISSING   0x40002000ull
#define VA_SUPER     0x40003000ull
#define VA_USER      0x40004000ull
#define VA_NO_ACCESS 0x40005000ull
#define VA_EDGE      0x40006000ull
#define VA_LOOP      0x40008000ull
#define VA_NO_MEMORY 0x4000a000ull
#define VA_WRITE_ONLY 0x4000b000ull
#define VA_MISALIGN  0x40200000ull
#define VA_NO_TABLE  0x3000000000ull
#define VA_NONCANON  0x0000008000000000ull

#define FRAME(n)     (CODE_AREA + 0x1000 * (n))

static int check(uint64_t result, uint64_t cause, uint64_t epc, uint64_t tval)
{
    return result == RESULT_TRAP(cause) && lv_last_cause == cause &&
           lv_last_epc == epc && lv_last_tval == tval;
}

static uint64_t run(uint64_t va, uint64_t mode, uint64_t satp)
{
    return lv_enter(va, mode, satp, 6, LOWER_STACK);
}

uint64_t test_main(void)
{
    struct vm_space space;
    vm_init(&space, 3);

    /* Frames: sum at 0, cross at the end of 1, loop at the end of 2 */
    code_copy(FRAME(0), snip_sum, snip_sum_end);
    uint64_t cross_start = 4096 - 2 - SNIP_CROSS_AT;
    code_copy(FRAME(1) + cross_start, snip_cross, snip_cross + (4096 - cross_start));
    uint64_t loop_size = snip_loop_edge_end - snip_loop_edge;
    code_copy(FRAME(2) + 4096 - loop_size, snip_loop_edge, snip_loop_edge_end);

    /* Mappings */
    vm_map(&space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    vm_map(&space, VA_GOOD, FRAME(0), 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_NO_EXEC, FRAME(0), 0, PTE_LEAF(PTE_R | PTE_W));
    vm_map(&space, VA_SUPER, FRAME(0), 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_USER, FRAME(0), 0, PTE_LEAF(PTE_X | PTE_U));
    vm_map(&space, VA_NO_ACCESS, FRAME(0), 0, PTE_V | PTE_X | PTE_D);
    vm_map(&space, VA_EDGE, FRAME(1), 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_LOOP, FRAME(2), 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_NO_MEMORY, NO_MEMORY, 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_MISALIGN, FRAME(1), 1, PTE_LEAF(PTE_X));
    vm_map(&space, VA_WRITE_ONLY, FRAME(0), 0, PTE_LEAF(PTE_W | PTE_X));
    *vm_entry(&space, VA_MISSING, 0) = 0;
    uint64_t satp = vm_satp(&space, 4);
    sfence_all();

    /* A mapped page works */
    if (run(VA_GOOD, MODE_S, satp) != 21)
        return 1;

    /* Not executable */
    if (!check(run(VA_NO_EXEC, MODE_S, satp), CAUSE_FETCH_PAGE, VA_NO_EXEC, VA_NO_EXEC))
        return 2;

    /* Invalid leaf, and no table at the top level */
    if (!check(run(VA_MISSING, MODE_S, satp), CAUSE_FETCH_PAGE, VA_MISSING, VA_MISSING))
        return 3;
    if (!check(run(VA_NO_TABLE, MODE_S, satp), CAUSE_FETCH_PAGE, VA_NO_TABLE, VA_NO_TABLE))
        return 4;

    /* U bit against the privilege, both ways */
    if (!check(run(VA_SUPER, MODE_U, satp), CAUSE_FETCH_PAGE, VA_SUPER, VA_SUPER))
        return 5;
    if (!check(run(VA_USER, MODE_S, satp), CAUSE_FETCH_PAGE, VA_USER, VA_USER))
        return 6;
    if (run(VA_USER, MODE_U, satp) != 21)
        return 7;

    /* Accessed bit clear */
    if (!check(run(VA_NO_ACCESS, MODE_S, satp), CAUSE_FETCH_PAGE, VA_NO_ACCESS, VA_NO_ACCESS))
        return 8;

    /* Superpage with a misaligned frame number */
    if (!check(run(VA_MISALIGN, MODE_S, satp), CAUSE_FETCH_PAGE, VA_MISALIGN, VA_MISALIGN))
        return 9;

    /* Non-canonical address */
    if (!check(run(VA_NONCANON, MODE_S, satp), CAUSE_FETCH_PAGE, VA_NONCANON, VA_NONCANON))
        return 10;

    /* Straddling instruction whose second page is missing */
    uint64_t cross_va = VA_EDGE + cross_start;
    if (!check(run(cross_va, MODE_S, satp), CAUSE_FETCH_PAGE,
               VA_EDGE + 4094, VA_EDGE + 4096))
        return 11;

    /* Loop at a page end, next page missing, must not trap */
    if (run(VA_LOOP + 4096 - loop_size, MODE_S, satp) != 60)
        return 12;
    if (lv_last_cause != CAUSE_ECALL_S)
        return 13;

    /* Translated to an address that is not memory */
    if (!check(run(VA_NO_MEMORY, MODE_S, satp), CAUSE_FETCH_ACCESS, VA_NO_MEMORY, VA_NO_MEMORY))
        return 14;

    /* Writable without readable is reserved, even when executable */
    if (!check(run(VA_WRITE_ONLY, MODE_S, satp), CAUSE_FETCH_PAGE, VA_WRITE_ONLY, VA_WRITE_ONLY))
        return 17;

    /* A fault is not cached, so the same pages fault again */
    if (!check(run(VA_WRITE_ONLY, MODE_S, satp), CAUSE_FETCH_PAGE, VA_WRITE_ONLY, VA_WRITE_ONLY))
        return 18;
    if (!check(run(VA_NO_ACCESS, MODE_S, satp), CAUSE_FETCH_PAGE, VA_NO_ACCESS, VA_NO_ACCESS))
        return 19;
    if (!check(run(VA_MISALIGN, MODE_S, satp), CAUSE_FETCH_PAGE, VA_MISALIGN, VA_MISALIGN))
        return 20;

    /* Fetch recovers after the faults */
    if (run(VA_GOOD, MODE_U, satp) != 0x100 + CAUSE_FETCH_PAGE)
        return 15;
    if (run(VA_GOOD, MODE_S, satp) != 21)
        return 16;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
