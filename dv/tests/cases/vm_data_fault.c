// =============================================================================
// vm_data_fault.c : load and store page faults under Sv39
// =============================================================================

#include "lv_vm.h"
#include "lv_snippets.h"

#define RAM_GIGA      0x80000000ull

#define VA_CODE       0x40000000ull
#define VA_MISSING    0x40001000ull
#define VA_READ_ONLY  0x40002000ull

#define FRAME(n)      (CODE_AREA + 0x1000 * (n))

/* Offset of the store in snip_remap, after its three loads */
#define REMAP_STORE_AT  12

static struct snip_params params;

static int check(uint64_t result, uint64_t cause, uint64_t epc, uint64_t tval)
{
    return result == RESULT_TRAP(cause) && lv_last_cause == cause &&
           lv_last_epc == epc && lv_last_tval == tval;
}

uint64_t test_main(void)
{
    struct vm_space space;
    vm_init(&space, 3);

    /* snip_remap loads its parameters through a0, then stores to the first */
    code_copy(FRAME(0), snip_remap, snip_remap_end);

    /* Mappings */
    vm_map(&space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    vm_map(&space, VA_CODE, FRAME(0), 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_READ_ONLY, FRAME(1), 0, PTE_LEAF(PTE_R));
    *vm_entry(&space, VA_MISSING, 0) = 0;
    uint64_t satp = vm_satp(&space, 5);
    sfence_all();

    /* Load from a missing page */
    if (!check(lv_enter(VA_CODE, MODE_S, satp, VA_MISSING, LOWER_STACK), CAUSE_LOAD_PAGE,
               VA_CODE, VA_MISSING))
        return 1;

    /* Store to a page that is readable only */
    params.pte_address = VA_READ_ONLY;
    params.pte_value   = 0x5a5a;
    params.target      = VA_CODE;
    if (!check(lv_enter(VA_CODE, MODE_S, satp, (uint64_t)&params, LOWER_STACK), CAUSE_STORE_PAGE,
               VA_CODE + REMAP_STORE_AT, VA_READ_ONLY))
        return 2;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
