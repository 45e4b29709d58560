// =============================================================================
// vm_asid.c : ASID switches and SFENCE.VMA by address and by ASID
// =============================================================================

#include "lv_vm.h"
#include "lv_snippets.h"

#define VA_CODE    0x40000000ull
#define VA_GLOBAL  0x40200000ull
#define RAM_GIGA   0x80000000ull

/* Three frames, each a copy of snip_value with its own constant */
#define FRAME(n)   (CODE_AREA + 0x1000 * (n))

#define ASID_ONE   1
#define ASID_TWO   2

static struct snip_params params;

static void place_value(int frame, uint64_t value)
{
    code_copy(FRAME(frame), snip_value, snip_value_end);
    /* Patch the immediate of the leading li, which is an addi from zero */
    volatile uint32_t *word = (volatile uint32_t *)FRAME(frame);
    *word = (uint32_t)((value << 20) | 0x00000513);
    __asm__ volatile ("fence.i" ::: "memory");
}

static uint64_t run(struct vm_space *space, uint64_t asid, uint64_t va)
{
    return lv_enter(va, MODE_S, vm_satp(space, asid), 0, LOWER_STACK);
}

static void fence(uint64_t va, uint64_t asid)
{
    /* A zero argument means x0, which is what selects the fence form */
    if (va == 0 && asid == 0)
        __asm__ volatile ("sfence.vma zero, zero" ::: "memory");
    else if (va == 0)
        __asm__ volatile ("sfence.vma zero, %0" :: "r"(asid) : "memory");
    else if (asid == 0)
        __asm__ volatile ("sfence.vma %0, zero" :: "r"(va) : "memory");
    else
        __asm__ volatile ("sfence.vma %0, %1" :: "r"(va), "r"(asid) : "memory");
}

static uint64_t leaf(uint64_t frame, uint64_t extra)
{
    return ((FRAME(frame) >> 12) << 10) | PTE_LEAF(PTE_X | extra);
}

uint64_t test_main(void)
{
    struct vm_space one, two;
    vm_init(&one, 3);
    vm_init(&two, 3);
    place_value(1, 0x111);
    place_value(2, 0x222);
    place_value(3, 0x333);

    /* Same VA, different frames per ASID, global page shared */
    for (int i = 0; i < 2; i++) {
        struct vm_space *space = i ? &two : &one;
        vm_map(space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
        vm_map(space, VA_GLOBAL, FRAME(3), 0, PTE_LEAF(PTE_X | PTE_G));
    }
    vm_map(&one, VA_CODE, FRAME(1), 0, PTE_LEAF(PTE_X));
    vm_map(&two, VA_CODE, FRAME(2), 0, PTE_LEAF(PTE_X));
    sfence_all();

    /* Alternate between the ASIDs without a fence */
    for (int i = 0; i < 3; i++) {
        if (run(&one, ASID_ONE, VA_CODE) != 0x111)
            return 1;
        if (run(&two, ASID_TWO, VA_CODE) != 0x222)
            return 2;
    }
    if (run(&one, ASID_ONE, VA_GLOBAL) != 0x333 ||
        run(&two, ASID_TWO, VA_GLOBAL) != 0x333)
        return 3;

    /* Fence by address and ASID */
    *vm_entry(&one, VA_CODE, 0) = leaf(3, 0);
    fence(VA_CODE, ASID_ONE);
    if (run(&one, ASID_ONE, VA_CODE) != 0x333)
        return 4;
    if (run(&two, ASID_TWO, VA_CODE) != 0x222)
        return 5;

    /* Fence by ASID only */
    *vm_entry(&two, VA_CODE, 0) = leaf(1, 0);
    fence(0, ASID_TWO);
    if (run(&two, ASID_TWO, VA_CODE) != 0x111)
        return 6;

    /* Fence by address only */
    *vm_entry(&one, VA_CODE, 0) = leaf(2, 0);
    fence(VA_CODE, 0);
    if (run(&one, ASID_ONE, VA_CODE) != 0x222)
        return 7;

    /* Global page moved in both spaces, fenced by address */
    *vm_entry(&one, VA_GLOBAL, 0) = leaf(1, PTE_G);
    *vm_entry(&two, VA_GLOBAL, 0) = leaf(1, PTE_G);
    fence(VA_GLOBAL, 0);
    if (run(&one, ASID_ONE, VA_GLOBAL) != 0x111 ||
        run(&two, ASID_TWO, VA_GLOBAL) != 0x111)
        return 8;

    /* S mode rewrites its own mapping and fences it */
    params.pte_address = (uint64_t)vm_entry(&one, VA_CODE, 0);
    params.pte_value = leaf(1, 0);
    params.target = VA_CODE;
    if (lv_enter((uint64_t)snip_remap, MODE_S, vm_satp(&one, ASID_ONE),
                 (uint64_t)&params, LOWER_STACK) != 0x111)
        return 9;

    /* S mode switches to the other ASID by a satp write */
    params.satp = vm_satp(&two, ASID_TWO);
    if (lv_enter((uint64_t)snip_switch, MODE_S, vm_satp(&one, ASID_ONE),
                 (uint64_t)&params, LOWER_STACK) != 0x111)
        return 10;
    *vm_entry(&two, VA_CODE, 0) = leaf(3, 0);
    fence(VA_CODE, ASID_TWO);
    if (lv_enter((uint64_t)snip_switch, MODE_S, vm_satp(&one, ASID_ONE),
                 (uint64_t)&params, LOWER_STACK) != 0x333)
        return 11;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
