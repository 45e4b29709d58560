// =============================================================================
// vm_sv48.c : Sv48 fetch including a 512 GiB page
// =============================================================================

#include "lv_paging.h"

uint64_t test_main(void)
{
    uint64_t step = paging_checks(4, 9);
    if (step)
        return step;

    /* Identity through one 512 GiB page at address zero */
    struct vm_space tera;
    vm_init(&tera, 4);
    vm_map(&tera, 0, 0, 3, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    sfence_all();
    if (lv_enter((uint64_t)snip_sum, MODE_S, vm_satp(&tera, 2), 20,
                 LOWER_STACK) != 210)
        return 10;

    /* Same page for U mode */
    struct vm_space tera_user;
    vm_init(&tera_user, 4);
    vm_map(&tera_user, 0, 0, 3, PTE_LEAF(PTE_R | PTE_X | PTE_U));
    sfence_all();
    if (lv_enter((uint64_t)snip_sum, MODE_U, vm_satp(&tera_user, 3), 4,
                 LOWER_STACK) != 10)
        return 11;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
