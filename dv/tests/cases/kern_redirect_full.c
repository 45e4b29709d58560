// =============================================================================
// kern_redirect_full.c : mispredicts resolved with the FTQ full, M, S and U
// =============================================================================

#include "lv_vm.h"

#define RAM_GIGA  0x80000000ull
#define PASSES    24
#define STRIDE    0x40
#define WORDS     (2 * PASSES)

/* Each half pass loads a random word from the slow range and branches on
 * its low bit, so the branch resolves only when the load returns. The
 * counted loop behind it exhausts the free registers, rename stops, and the
 * predictor fills the FTQ while the branch waits. Site A falls through to a
 * compressed instruction and jumps to a 32-bit one across a line end. Site
 * B is the other way round. The body is built twice: ending in RET for M
 * mode and in ECALL for S and U mode. a0 holds the passes, and the result
 * is the sum of the weights of the paths taken. */
#define REDIRECT_BODY(tag, leave)                                           \
    "        li      t5, 0\n"                                               \
    "        li      t6, 0x8f000000\n"                                      \
    "1:      ld      t0, 0(t6)\n"                                           \
    "        andi    t0, t0, 1\n"                                           \
    "        beqz    t0, " tag "_a_taken\n"                                 \
    "        c.addi  t5, 1\n"                                               \
    "        j       " tag "_a_join\n"                                      \
    "        .balign 64\n"                                                  \
    "        .fill   31, 2, 0x0001\n"                                       \
    tag "_a_taken:\n"                                                       \
    "        .option push\n"                                                \
    "        .option norvc\n"                                               \
    "        addi    t5, t5, 2\n"                                           \
    "        .option pop\n"                                                 \
    tag "_a_join:\n"                                                        \
    "        li      t1, 200\n"                                             \
    "2:      addi    t2, t2, 1\n"                                           \
    "        xor     t3, t3, t2\n"                                          \
    "        addi    t1, t1, -1\n"                                          \
    "        bnez    t1, 2b\n"                                              \
    "        ld      t0, 8(t6)\n"                                           \
    "        andi    t0, t0, 1\n"                                           \
    "        j       " tag "_b_site\n"                                      \
    "        .balign 64\n"                                                  \
    "        .fill   29, 2, 0x0001\n"                                       \
    tag "_b_site:\n"                                                        \
    "        .option push\n"                                                \
    "        .option norvc\n"                                               \
    "        beqz    t0, " tag "_b_taken\n"                                 \
    "        addi    t5, t5, 4\n"                                           \
    "        .option pop\n"                                                 \
    "        j       " tag "_b_join\n"                                      \
    tag "_b_taken:\n"                                                       \
    "        c.addi  t5, 8\n"                                               \
    tag "_b_join:\n"                                                        \
    "        li      t1, 200\n"                                             \
    "3:      addi    t2, t2, 1\n"                                           \
    "        xor     t3, t3, t2\n"                                          \
    "        addi    t1, t1, -1\n"                                          \
    "        bnez    t1, 3b\n"                                              \
    "        addi    t6, t6, 64\n"                                          \
    "        addi    a0, a0, -1\n"                                          \
    "        bnez    a0, 1b\n"                                              \
    "        mv      a0, t5\n"                                              \
    "        " leave "\n"

uint64_t redirect_machine(uint64_t passes);
extern const char redirect_lower[];

__asm__(
    "        .pushsection .text.snippets, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"
    "        .option rvc\n"
    "        .balign 64\n"
    "        .globl  redirect_machine\n"
    "redirect_machine:\n"
    REDIRECT_BODY("m", "ret")
    "        .balign 64\n"
    "        .globl  redirect_lower\n"
    "redirect_lower:\n"
    REDIRECT_BODY("l", "ecall")
    "        .option pop\n"
    "        .popsection\n");

uint64_t test_main(void)
{
    /* Random words in the slow range, one pair per line */
    volatile uint64_t *words = (volatile uint64_t *)SLOW_BASE;
    uint64_t state = 0x2545f4914f6cdd1dull;
    for (int index = 0; index < WORDS; index++) {
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        words[(index / 2) * (STRIDE / 8) + (index % 2)] = state;
    }
    uint64_t sum = 0;
    for (int pass = 0; pass < PASSES; pass++) {
        uint64_t first = words[pass * (STRIDE / 8)];
        uint64_t second = words[pass * (STRIDE / 8) + 1];
        sum += (first & 1) ? 1 : 2;
        sum += (second & 1) ? 4 : 8;
    }

    /* M mode, untranslated */
    if (redirect_machine(PASSES) != sum)
        return 1;

    /* S mode and U mode, each on its own identity gigapage */
    struct vm_space supervisor;
    struct vm_space user;
    vm_init(&supervisor, 3);
    vm_init(&user, 3);
    vm_map(&supervisor, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X));
    vm_map(&user, RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X | PTE_U));
    sfence_all();

    if (lv_enter((uint64_t)redirect_lower, MODE_S, vm_satp(&supervisor, 1), PASSES,
                 LOWER_STACK) != sum)
        return 2;
    if (lv_last_cause != CAUSE_ECALL_S)
        return 3;
    if (lv_enter((uint64_t)redirect_lower, MODE_U, vm_satp(&user, 2), PASSES,
                 LOWER_STACK) != sum)
        return 4;
    if (lv_last_cause != CAUSE_ECALL_U)
        return 5;

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
