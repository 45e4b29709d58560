// =============================================================================
// vm_sv39.c : Sv39 fetch through 4 KiB, 2 MiB and 1 GiB pages
// =============================================================================

#include "lv_paging.h"

uint64_t test_main(void)
{
    uint64_t step = paging_checks(3, 5);
    if (step)
        return step;

    /* Bare mode again */
    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
