// =============================================================================
// flush_walk.c : flushes against a faulting walk of the fall-through page
// =============================================================================

#include "lv_vm.h"

#define RAM_GIGA    0x80000000ull

/* Code pages are mapped every other page, the page after each is left out */
#define VA_JUMPS    0x40000000ull
#define VA_CALLS    0x40100000ull
#define VA_FAULTS   0x40180000ull
#define VA_EXIT     0x401f0000ull
#define COPIES      20
#define FAULTS      4
#define FRAME(n)    (CODE_AREA + 0x1000 * (n))

/* Encodings */
#define LD_T1_A0     0x00053303u   /* ld    t1, 0(a0)   */
#define ADDI_A0_8    0x00850513u   /* addi  a0, a0, 8   */
#define ADDI_A0_1    0x00150513u   /* addi  a0, a0, 1   */
#define MV_T1_T1     0x00030313u   /* addi  t1, t1, 0   */
#define JR_T1        0x00030067u   /* jalr  zero, 0(t1) */
#define ECALL        0x00000073u
#define JAL_ZERO     0x0000006fu   /* jal   zero, 0     */

static uint64_t table[COPIES];

static uint32_t jal(uint64_t from, uint64_t to)
{
    uint64_t offset = to - from;
    return (uint32_t)(((offset >> 20) & 1) << 31 | ((offset >> 1) & 0x3ff) << 21 |
                      ((offset >> 11) & 1) << 20 | ((offset >> 12) & 0xff) << 12) | JAL_ZERO;
}

/* Place words so that the last one ends exactly at the end of the page */
static uint64_t place_at_end(uint64_t frame, const uint32_t *words, int count)
{
    uint64_t offset = 4096 - 4 * (uint64_t)count;
    volatile uint32_t *to = (volatile uint32_t *)(frame + offset);
    for (int i = 0; i < count; i++)
        to[i] = words[i];
    return offset;
}

/* Executable code page. Pages that are not mapped stay invalid, because
 * new tables are cleared. */
static uint64_t code_page(struct vm_space *space, uint64_t va, int frame,
                          const uint32_t *words, int count)
{
    uint64_t offset = place_at_end(FRAME(frame), words, count);
    vm_map(space, va, FRAME(frame), 0, PTE_LEAF(PTE_X));
    return va + offset;
}

uint64_t test_main(void)
{
    struct vm_space space;
    uint32_t words[COPIES + 4];
    uint64_t jumps[COPIES];
    uint64_t calls[COPIES];

    vm_init(&space, 3);
    vm_map(&space, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));

    /* Jump chain: load the next entry, a delay of k moves, jump. The jump is
     * the last word of its page and nothing predicts it, so fetch runs on
     * into the missing page while the jump waits for its target. */
    for (int copy = 0; copy < COPIES; copy++) {
        int count = 0;
        words[count++] = LD_T1_A0;
        words[count++] = ADDI_A0_8;
        for (int delay = 0; delay < copy; delay++)
            words[count++] = MV_T1_T1;
        words[count++] = JR_T1;
        jumps[copy] = code_page(&space, VA_JUMPS + 0x2000ull * copy, copy, words, count);
    }
    words[0] = ECALL;
    uint64_t exit = code_page(&space, VA_EXIT, COPIES, words, 1);
    for (int copy = 0; copy < COPIES; copy++)
        table[copy] = copy + 1 < COPIES ? jumps[copy + 1] : exit;

    /* ECALL as the last word of its page, after k dependent adds */
    for (int copy = 0; copy < COPIES; copy++) {
        int count = 0;
        for (int delay = 0; delay < copy; delay++)
            words[count++] = ADDI_A0_1;
        words[count++] = ECALL;
        calls[copy] = code_page(&space, VA_CALLS + 0x2000ull * copy, COPIES + 1 + copy,
                                words, count);
    }

    /* Jump chain whose following pages are readable but not executable.
     * Each jump is the last word of its page, behind an ECALL, and has no
     * BTB slot, so the fetch of the next page is answered with a page fault
     * from the ITLB in the cycle of the predecode redirect. */
    uint64_t faults[FAULTS];
    for (int copy = 0; copy < FAULTS; copy++) {
        uint64_t va = VA_FAULTS + 0x2000ull * copy;
        faults[copy] = va + 0xffc;
        vm_map(&space, va + 0x1000, FRAME(0), 0, PTE_LEAF(PTE_R));
    }
    for (int copy = 0; copy < FAULTS; copy++) {
        words[0] = ECALL;
        words[1] = jal(faults[copy], copy + 1 < FAULTS ? faults[copy + 1] : exit);
        code_page(&space, VA_FAULTS + 0x2000ull * copy, 2 * COPIES + 1 + copy, words, 2);
    }
    __asm__ volatile ("fence.i" ::: "memory");

    uint64_t satp = vm_satp(&space, 5);
    sfence_all();

    /* The ITLB keeps a leaf that fails only its permissions, so fetching each
     * page once leaves its translation there. The ECALL in front of each
     * jump brings its line and page in without retiring the jump. */
    uint64_t traps = lv_trap_count;
    for (int copy = 0; copy < FAULTS; copy++) {
        uint64_t page = VA_FAULTS + 0x2000ull * copy + 0x1000;
        if (lv_enter(page, MODE_S, satp, 0, LOWER_STACK) != RESULT_TRAP(CAUSE_FETCH_PAGE))
            return 1;
        if (lv_last_epc != page || lv_last_tval != page)
            return 2;
        if (lv_enter(faults[copy] - 4, MODE_S, satp, 5, LOWER_STACK) != 5)
            return 3;
    }
    if (lv_enter(faults[0], MODE_S, satp, 77, LOWER_STACK) != 77)
        return 4;
    if (lv_trap_count != traps + 2 * FAULTS + 1 || lv_last_epc != exit)
        return 5;

    /* Mispredicted jumps */
    traps = lv_trap_count;
    uint64_t end = (uint64_t)&table[COPIES];
    if (lv_enter(jumps[0], MODE_S, satp, (uint64_t)&table[0], LOWER_STACK) != end)
        return 6;
    if (lv_trap_count != traps + 1 || lv_last_cause != CAUSE_ECALL_S)
        return 7;

    /* Traps */
    for (int copy = 0; copy < COPIES; copy++) {
        if (lv_enter(calls[copy], MODE_S, satp, 100, LOWER_STACK) != 100 + (uint64_t)copy)
            return 8;
        if (lv_last_cause != CAUSE_ECALL_S || lv_last_epc != calls[copy] + 4 * (uint64_t)copy)
            return 9;
    }
    if (lv_trap_count != traps + 1 + COPIES)
        return 10;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
