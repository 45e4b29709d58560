// =============================================================================
// uc_remap.c : hot pages remapped, switched and refused to U mode
// =============================================================================

#include "lv_vm.h"

#define RAM_GIGA    0x80000000ull
#define VA_HOT      0x40000000ull
#define VA_GLOBAL   0x40001000ull
#define VA_USER     0x40002000ull
#define FRAME(n)    (CODE_AREA + 0x1000 * (n))
#define STUB_OFFSET 0x200

#define CALLS       16
#define ROUNDS      6
#define ROUND_CALLS 6

/* Fence forms of drv_remap and drv_switch */
#define FENCE_NONE     0
#define FENCE_ADDRESS  1
#define FENCE_ASID     2
#define FENCE_ALL      3
#define FENCE_BOTH     4

/* Frame code */
extern const char code_sum[], code_sum_end[];
extern const char code_mix[], code_mix_end[];
extern const char code_square[], code_square_end[];
extern const char code_rotate[], code_rotate_end[];
extern const char code_stub[], code_stub_end[];

/* S-mode drivers */
extern const char drv_remap[], drv_switch[], drv_user[];

struct remap_params {
    uint64_t va;
    uint64_t pte_address;
    uint64_t pte_old;
    uint64_t pte_new;
    uint64_t fence;
    uint64_t asid;
    uint64_t calls;
    uint64_t sum_before;
    uint64_t sum_after;
    uint64_t sum_back;
};

struct switch_params {
    uint64_t va;
    uint64_t va_global;
    uint64_t satp_a;
    uint64_t satp_b;
    uint64_t rounds;
    uint64_t calls;
    uint64_t fence;
    uint64_t sum_a;
    uint64_t sum_b;
    uint64_t sum_global;
};

struct user_params {
    uint64_t va_super;
    uint64_t va_user;
    uint64_t calls;
    uint64_t sum;
    uint64_t cause;
    uint64_t tval;
    uint64_t epc;
    uint64_t arg;
};

__asm__(
    "        .pushsection .text.uc_remap, \"ax\"\n"
    "        .option push\n"
    "        .option norelax\n"

/* Frame code */
    "        .balign 4\n"
    "code_sum:\n"
    "        c.li    a1, 0\n"
    "1:      c.add   a1, a0\n"
    "        xori    a1, a1, 0x35\n"
    "        c.addi  a0, -1\n"
    "        c.bnez  a0, 1b\n"
    "        c.mv    a0, a1\n"
    "        ret\n"
    "code_sum_end:\n"

    "        .balign 4\n"
    "code_mix:\n"
    "        li      a1, 7\n"
    "1:      slli    a2, a1, 3\n"
    "        add     a1, a2, a0\n"
    "        andi    a2, a0, 1\n"
    "        beqz    a2, 2f\n"
    "        xori    a1, a1, 0x5a\n"
    "2:      addi    a0, a0, -1\n"
    "        bnez    a0, 1b\n"
    "        mv      a0, a1\n"
    "        ret\n"
    "code_mix_end:\n"

    "        .balign 4\n"
    "code_square:\n"
    "        li      a1, 0\n"
    "        li      a2, 0\n"
    "1:      c.addi  a2, 1\n"
    "        mul     t0, a2, a2\n"
    "        c.add   a1, t0\n"
    "        bne     a2, a0, 1b\n"
    "        sub     a0, a1, a0\n"
    "        c.jr    ra\n"
    "code_square_end:\n"

    "        .balign 4\n"
    "code_rotate:\n"
    "        li      a1, 0x1234\n"
    "1:      slli    t0, a1, 5\n"
    "        srli    t1, a1, 59\n"
    "        or      a1, t0, t1\n"
    "        c.xor   a1, a0\n"
    "        c.addi  a0, -1\n"
    "        c.bnez  a0, 1b\n"
    "        c.mv    a0, a1\n"
    "        ret\n"
    "code_rotate_end:\n"

    "        .balign 4\n"
    "code_stub:\n"
    "        ecall\n"
    "code_stub_end:\n"

/* Calls of the hot page */
    "        .macro  RUN acc\n"
    "        li      s4, 0\n"
    "8:      andi    a0, s4, 15\n"
    "        addi    a0, a0, 1\n"
    "        jalr    ra, 0(s1)\n"
    "        FOLD    \\acc\n"
    "        addi    s4, s4, 1\n"
    "        bne     s4, s2, 8b\n"
    "        .endm\n"

    "        .macro  FOLD acc\n"
    "        slli    t0, \\acc, 5\n"
    "        srli    t1, \\acc, 59\n"
    "        or      \\acc, t0, t1\n"
    "        xor     \\acc, \\acc, a0\n"
    "        .endm\n"

/* Remap under one fence form */
    "        .balign 4\n"
    "drv_remap:\n"
    "        mv      s0, a0\n"
    "        ld      s1, 0(s0)\n"
    "        ld      s2, 48(s0)\n"
    "        li      s3, 0\n"
    "        RUN     s3\n"
    "        sd      s3, 56(s0)\n"
    "        ld      t0, 8(s0)\n"
    "        ld      t1, 24(s0)\n"
    "        sd      t1, 0(t0)\n"
    "        jal     ra, remap_fence\n"
    "        li      s3, 0\n"
    "        RUN     s3\n"
    "        sd      s3, 64(s0)\n"
    "        ld      t0, 8(s0)\n"
    "        ld      t1, 16(s0)\n"
    "        sd      t1, 0(t0)\n"
    "        jal     ra, remap_fence\n"
    "        li      s3, 0\n"
    "        RUN     s3\n"
    "        sd      s3, 72(s0)\n"
    "        li      a0, 0\n"
    "        ecall\n"

    "remap_fence:\n"
    "        ld      t2, 32(s0)\n"
    "        ld      t3, 40(s0)\n"
    "        li      t4, 1\n"
    "        bne     t2, t4, 1f\n"
    "        sfence.vma s1, zero\n"
    "        ret\n"
    "1:      li      t4, 2\n"
    "        bne     t2, t4, 2f\n"
    "        sfence.vma zero, t3\n"
    "        ret\n"
    "2:      li      t4, 3\n"
    "        bne     t2, t4, 3f\n"
    "        sfence.vma zero, zero\n"
    "        ret\n"
    "3:      sfence.vma s1, t3\n"
    "        ret\n"

/* Switches between two spaces */
    "        .balign 4\n"
    "drv_switch:\n"
    "        mv      s0, a0\n"
    "        ld      s1, 0(s0)\n"
    "        ld      s8, 8(s0)\n"
    "        ld      s9, 32(s0)\n"
    "        ld      s2, 40(s0)\n"
    "        ld      s10, 48(s0)\n"
    "        li      s5, 0\n"
    "        li      s6, 0\n"
    "        li      s7, 0\n"
    "        li      s11, 0\n"
    "1:      ld      t0, 16(s0)\n"
    "        csrw    satp, t0\n"
    "        jal     ra, switch_fence\n"
    "        RUN     s5\n"
    "        jal     ra, switch_global\n"
    "        ld      t0, 24(s0)\n"
    "        csrw    satp, t0\n"
    "        jal     ra, switch_fence\n"
    "        RUN     s6\n"
    "        jal     ra, switch_global\n"
    "        addi    s11, s11, 1\n"
    "        bne     s11, s9, 1b\n"
    "        sd      s5, 56(s0)\n"
    "        sd      s6, 64(s0)\n"
    "        sd      s7, 72(s0)\n"
    "        li      a0, 0\n"
    "        ecall\n"

    "switch_fence:\n"
    "        beqz    s10, 1f\n"
    "        li      t4, 2\n"
    "        beq     s10, t4, 2f\n"
    "        sfence.vma zero, zero\n"
    "1:      ret\n"
    "2:      srli    t1, t0, 44\n"
    "        li      t2, 0xffff\n"
    "        and     t1, t1, t2\n"
    "        sfence.vma zero, t1\n"
    "        ret\n"

    "switch_global:\n"
    "        mv      s3, ra\n"
    "        andi    a0, s11, 15\n"
    "        addi    a0, a0, 1\n"
    "        jalr    ra, 0(s8)\n"
    "        FOLD    s7\n"
    "        jr      s3\n"

/* S-only page run hot, then entered from U mode. user_fault resumes the same
 * frame through its user alias, whose stub ends the run. */
    "        .balign 4\n"
    "drv_user:\n"
    "        mv      s0, a0\n"
    "        ld      s1, 0(s0)\n"
    "        ld      s2, 16(s0)\n"
    "        li      s3, 0\n"
    "        RUN     s3\n"
    "        sd      s3, 24(s0)\n"
    "        la      t0, user_fault\n"
    "        csrw    stvec, t0\n"
    "        csrw    sepc, s1\n"
    "        li      t0, 0x100\n"
    "        csrc    sstatus, t0\n"
    "        ld      a0, 56(s0)\n"
    "        sret\n"

    "        .balign 4\n"
    "user_fault:\n"
    "        csrr    t0, scause\n"
    "        csrr    t1, stval\n"
    "        csrr    t2, sepc\n"
    "        sd      t0, 32(s0)\n"
    "        sd      t1, 40(s0)\n"
    "        sd      t2, 48(s0)\n"
    "        li      t3, 12\n"
    "        bne     t0, t3, 1f\n"
    "        bne     t1, s1, 1f\n"
    "        bne     t2, s1, 1f\n"
    "        ld      t0, 8(s0)\n"
    "        csrw    sepc, t0\n"
    "        addi    ra, t0, 0x200\n"
    "        li      t0, 0x100\n"
    "        csrc    sstatus, t0\n"
    "        ld      a0, 56(s0)\n"
    "        sret\n"
    "1:      li      a0, 0xbad\n"
    "        ecall\n"

    "        .option pop\n"
    "        .popsection\n");

// =============================================================================
// Reference values
// =============================================================================

typedef uint64_t (*frame_fn)(uint64_t n);

static uint64_t ref_sum(uint64_t n)
{
    uint64_t acc = 0;
    for (; n; n--)
        acc = (acc + n) ^ 0x35;
    return acc;
}

static uint64_t ref_mix(uint64_t n)
{
    uint64_t acc = 7;
    for (; n; n--) {
        acc = acc * 8 + n;
        if (n & 1)
            acc ^= 0x5a;
    }
    return acc;
}

static uint64_t ref_square(uint64_t n)
{
    uint64_t acc = 0;
    for (uint64_t j = 1; j <= n; j++)
        acc += j * j;
    return acc - n;
}

static uint64_t ref_rotate(uint64_t n)
{
    uint64_t acc = 0x1234;
    for (; n; n--)
        acc = ((acc << 5) | (acc >> 59)) ^ n;
    return acc;
}

static uint64_t fold(uint64_t acc, uint64_t value)
{
    return ((acc << 5) | (acc >> 59)) ^ value;
}

static uint64_t ref_run(frame_fn fn, uint64_t acc, uint64_t calls)
{
    for (uint64_t i = 0; i < calls; i++)
        acc = fold(acc, fn((i & 15) + 1));
    return acc;
}

// =============================================================================
// Spaces
// =============================================================================

/* Frames 0 to 3 hold sum, mix, square and rotate */
static const frame_fn frame_ref[4] = { ref_sum, ref_mix, ref_square, ref_rotate };

static struct vm_space spaces[4];
static const uint64_t space_asid[4] = { 1, 2, 3, 3 };
static const int space_frame[4] = { 0, 1, 2, 0 };

static struct remap_params remap;
static struct switch_params sw;
static struct user_params user;

static uint64_t leaf(int frame, uint64_t bits)
{
    return ((FRAME(frame) >> 12) << 10) | PTE_LEAF(bits);
}

static uint64_t satp_of(int space)
{
    return vm_satp(&spaces[space], space_asid[space]);
}

static void place_frame(int frame, const char *start, const char *end)
{
    code_copy(FRAME(frame), start, end);
    code_copy(FRAME(frame) + STUB_OFFSET, code_stub, code_stub_end);
}

static uint64_t run_remap(int new_frame, uint64_t fence)
{
    int old_frame = space_frame[0];
    remap.va = VA_HOT;
    remap.pte_address = (uint64_t)vm_entry(&spaces[0], VA_HOT, 0);
    remap.pte_old = leaf(old_frame, PTE_X);
    remap.pte_new = leaf(new_frame, PTE_X);
    remap.fence = fence;
    remap.asid = space_asid[0];
    remap.calls = CALLS;
    if (lv_enter((uint64_t)drv_remap, MODE_S, satp_of(0), (uint64_t)&remap, LOWER_STACK) != 0)
        return 1;
    if (remap.sum_before != ref_run(frame_ref[old_frame], 0, CALLS) ||
        remap.sum_after != ref_run(frame_ref[new_frame], 0, CALLS) ||
        remap.sum_back != ref_run(frame_ref[old_frame], 0, CALLS))
        return 2;
    return 0;
}

static uint64_t run_switch(int space_a, int space_b, uint64_t fence)
{
    sw.va = VA_HOT;
    sw.va_global = VA_GLOBAL;
    sw.satp_a = satp_of(space_a);
    sw.satp_b = satp_of(space_b);
    sw.rounds = ROUNDS;
    sw.calls = ROUND_CALLS;
    sw.fence = fence;
    if (lv_enter((uint64_t)drv_switch, MODE_S, sw.satp_a, (uint64_t)&sw, LOWER_STACK) != 0)
        return 1;

    uint64_t sum_a = 0, sum_b = 0, sum_global = 0;
    for (uint64_t round = 0; round < ROUNDS; round++) {
        sum_a = ref_run(frame_ref[space_frame[space_a]], sum_a, ROUND_CALLS);
        sum_global = fold(sum_global, ref_rotate((round & 15) + 1));
        sum_b = ref_run(frame_ref[space_frame[space_b]], sum_b, ROUND_CALLS);
        sum_global = fold(sum_global, ref_rotate((round & 15) + 1));
    }
    if (sw.sum_a != sum_a || sw.sum_b != sum_b || sw.sum_global != sum_global)
        return 2;
    return 0;
}

static uint64_t run_user(uint64_t arg)
{
    user.va_super = VA_HOT;
    user.va_user = VA_USER;
    user.calls = CALLS;
    user.arg = arg;
    uint64_t result = lv_enter((uint64_t)drv_user, MODE_S, satp_of(0), (uint64_t)&user,
                               LOWER_STACK);
    if (user.cause != CAUSE_FETCH_PAGE || user.tval != VA_HOT || user.epc != VA_HOT)
        return 1;
    if (result != ref_sum(arg) || lv_last_cause != CAUSE_ECALL_U)
        return 2;
    if (user.sum != ref_run(ref_sum, 0, CALLS))
        return 3;
    return 0;
}

uint64_t test_main(void)
{
    place_frame(0, code_sum, code_sum_end);
    place_frame(1, code_mix, code_mix_end);
    place_frame(2, code_square, code_square_end);
    place_frame(3, code_rotate, code_rotate_end);

    /* RAM and the rotate frame are global and the same in every space. The
     * hot page is not global, and spaces 2 and 3 share ASID 3. */
    for (int i = 0; i < 4; i++) {
        vm_init(&spaces[i], 3);
        vm_map(&spaces[i], RAM_GIGA, RAM_GIGA, 2, PTE_LEAF(PTE_R | PTE_W | PTE_X | PTE_G));
        vm_map(&spaces[i], VA_GLOBAL, FRAME(3), 0, PTE_LEAF(PTE_X | PTE_G));
        vm_map(&spaces[i], VA_HOT, FRAME(space_frame[i]), 0, PTE_LEAF(PTE_X));
    }
    vm_map(&spaces[0], VA_USER, FRAME(0), 0, PTE_LEAF(PTE_X | PTE_U));
    sfence_all();

    /* Hot page remapped under each fence form */
    if (run_remap(1, FENCE_ADDRESS))
        return 1;
    if (run_remap(2, FENCE_ASID))
        return 2;
    if (run_remap(1, FENCE_ALL))
        return 3;
    if (run_remap(3, FENCE_BOTH))
        return 4;

    /* Distinct ASIDs without and with fences, then a shared ASID, which
     * needs a fence at every switch */
    if (run_switch(0, 1, FENCE_NONE))
        return 5;
    if (run_switch(1, 2, FENCE_NONE))
        return 6;
    if (run_switch(0, 2, FENCE_ASID))
        return 7;
    if (run_switch(1, 0, FENCE_ALL))
        return 8;
    if (run_switch(2, 3, FENCE_ASID))
        return 9;
    if (run_switch(3, 2, FENCE_ALL))
        return 10;

    /* U-mode fetch of the S-only page right after it ran hot in S mode */
    csr_write(medeleg, 1ull << CAUSE_FETCH_PAGE);
    for (uint64_t arg = 3; arg < 15; arg += 4) {
        if (run_user(arg))
            return 11 + arg / 4;
    }
    csr_write(medeleg, 0);

    __asm__ volatile ("csrw satp, zero" ::: "memory");
    sfence_all();
    return 0;
}
