// =============================================================================
// lv_vm.h : page-table building helpers for translated test runs
// =============================================================================

#ifndef LV_VM_H
#define LV_VM_H

#include "lv_test.h"

/* Physical areas above the program image */
#define PT_POOL      0x80800000ull
#define PT_POOL_END  0x80a00000ull
#define CODE_AREA    0x80400000ull
#define LOWER_STACK  0x80c00000ull

#define MODE_U  0
#define MODE_S  1
#define RESULT_TRAP(cause)  (0x100 + (cause))

#define PTE_LEAF(perm)  ((perm) | PTE_V | PTE_A | PTE_D)

struct vm_space {
    uint64_t *root;
    int levels;
};

uint64_t lv_enter(uint64_t pc, uint64_t mode, uint64_t satp, uint64_t arg,
                  uint64_t sp);

extern volatile uint64_t lv_last_cause;
extern volatile uint64_t lv_last_epc;
extern volatile uint64_t lv_last_tval;
extern volatile uint64_t lv_trap_count;

static uint64_t pt_next = PT_POOL;

static uint64_t *pt_alloc(void)
{
    uint64_t *page = (uint64_t *)pt_next;
    pt_next += 4096;
    if (pt_next > PT_POOL_END)
        lv_exit(0x7e);
    for (int i = 0; i < 512; i++)
        page[i] = 0;
    return page;
}

static void vm_init(struct vm_space *space, int levels)
{
    space->levels = levels;
    space->root = pt_alloc();
}

/* Entry for va at level (0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB) */
static volatile uint64_t *vm_entry(struct vm_space *space, uint64_t va,
                                   int level)
{
    uint64_t *table = space->root;
    for (int current = space->levels - 1; current > level; current--) {
        uint64_t index = (va >> (12 + 9 * current)) & 511;
        if (!(table[index] & PTE_V)) {
            uint64_t *next = pt_alloc();
            table[index] = (((uint64_t)next >> 12) << 10) | PTE_V;
        }
        table = (uint64_t *)((table[index] >> 10) << 12);
    }
    return &table[(va >> (12 + 9 * level)) & 511];
}

static void vm_map(struct vm_space *space, uint64_t va, uint64_t pa,
                   int level, uint64_t bits)
{
    *vm_entry(space, va, level) = ((pa >> 12) << 10) | bits;
}

static uint64_t vm_satp(struct vm_space *space, uint64_t asid)
{
    uint64_t mode = space->levels == 3 ? 8 : 9;
    return (mode << 60) | (asid << 44) | ((uint64_t)space->root >> 12);
}

/* Copy code between two labels, then make it visible to fetch */
static void code_copy(uint64_t pa, const void *start, const void *end)
{
    const volatile uint16_t *from = start;
    volatile uint16_t *to = (volatile uint16_t *)pa;
    while ((const void *)from < end)
        *to++ = *from++;
    __asm__ volatile ("fence.i" ::: "memory");
}

static inline void sfence_all(void)
{
    __asm__ volatile ("sfence.vma" ::: "memory");
}

#endif
