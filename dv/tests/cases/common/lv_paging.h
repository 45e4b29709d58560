// =============================================================================
// lv_paging.h : translated fetch checks shared by Sv39 and Sv48
// =============================================================================

#ifndef LV_PAGING_H
#define LV_PAGING_H

#include "lv_vm.h"
#include "lv_snippets.h"

/* Virtual layout */
#define VA_MEGA     0x40000000ull
#define VA_PAGE_A   0x40200000ull
#define VA_PAGE_B   0x40201000ull
#define VA_USER     0x40400000ull
#define VA_HIGH     0xffffffffc0000000ull

/* Physical frames, the page pair in swapped order */
#define PA_MEGA     CODE_AREA
#define PA_FRAME_A  (CODE_AREA + 0x201000)
#define PA_FRAME_B  (CODE_AREA + 0x200000)

#define RAM_GIGA    0x80000000ull
#define SNIP_OFFSET 0x100

/* Copy snip_cross so that its 32-bit instruction sits across the end of
 * VA_PAGE_A, with each halfword written through its own frame. */
static void place_cross(void)
{
    const volatile uint16_t *from = (const volatile uint16_t *)snip_cross;
    uint64_t offset = 4096 - 2 - SNIP_CROSS_AT;
    for (uint64_t at = 0; from + at / 2 < (const uint16_t *)snip_cross_end; at += 2) {
        uint64_t page_offset = offset + at;
        uint64_t pa = page_offset < 4096 ? PA_FRAME_A + page_offset
                                         : PA_FRAME_B + page_offset - 4096;
        *(volatile uint16_t *)pa = from[at / 2];
    }
    __asm__ volatile ("fence.i" ::: "memory");
}

static uint64_t identity(const char *label)
{
    return (uint64_t)label;
}

/* Returns 0 on pass, otherwise the failing step */
static uint64_t paging_checks(int levels, uint64_t asid)
{
    struct vm_space space;
    vm_init(&space, levels);

    /* Mappings */
    vm_map(&space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    vm_map(&space, VA_HIGH, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_X));
    vm_map(&space, VA_MEGA, PA_MEGA, 1, PTE_LEAF(PTE_R | PTE_X));
    vm_map(&space, VA_USER, PA_MEGA, 1, PTE_LEAF(PTE_R | PTE_X | PTE_U));
    vm_map(&space, VA_PAGE_A, PA_FRAME_A, 0, PTE_LEAF(PTE_X));
    vm_map(&space, VA_PAGE_B, PA_FRAME_B, 0, PTE_LEAF(PTE_X));
    code_copy(PA_MEGA + SNIP_OFFSET, snip_sum, snip_sum_end);
    place_cross();
    uint64_t satp = vm_satp(&space, asid);
    sfence_all();

    /* Gigapage, identity */
    if (lv_enter(identity(snip_sum), MODE_S, satp, 10, LOWER_STACK) != 55)
        return 1;

    /* Megapage at another address */
    if (lv_enter(VA_MEGA + SNIP_OFFSET, MODE_S, satp, 100, LOWER_STACK) != 5050)
        return 2;

    /* 32-bit instruction across two 4 KiB pages in swapped frames */
    if (lv_enter(VA_PAGE_A + 4096 - 2 - SNIP_CROSS_AT, MODE_S, satp, 0,
                 LOWER_STACK) != 0x106)
        return 3;

    /* U mode through a user megapage */
    if (lv_enter(VA_USER + SNIP_OFFSET, MODE_U, satp, 7, LOWER_STACK) != 28)
        return 4;

    /* Upper half of the address space */
    if (lv_enter(VA_HIGH + identity(snip_sum) - RAM_GIGA, MODE_S, satp, 12,
                 LOWER_STACK) != 78)
        return 5;

    /* Same code again after the translations are warm */
    if (lv_enter(VA_MEGA + SNIP_OFFSET, MODE_S, satp, 9, LOWER_STACK) != 45)
        return 6;

    return 0;
}

#endif
