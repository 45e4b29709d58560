// =============================================================================
// lv_test.h : shared constants and check macros for test programs
// =============================================================================

#ifndef LV_TEST_H
#define LV_TEST_H

/* Memory map */
#define RAM_BASE        0x80000000
#define SLOW_BASE       0x8F000000
#define CLINT_MSIP      0x02000000
#define CLINT_MTIMECMP  0x02004000
#define NO_MEMORY       0x40000000

/* mstatus fields */
#define MSTATUS_SIE     0x2
#define MSTATUS_MIE     0x8
#define MSTATUS_SPIE    0x20
#define MSTATUS_MPIE    0x80
#define MSTATUS_SPP     0x100
#define MSTATUS_MPP     0x1800
#define MSTATUS_MPP_S   0x0800
#define MSTATUS_FS      0x6000
#define MSTATUS_SUM     0x40000
#define MSTATUS_MXR     0x80000

/* Interrupt bits */
#define MIP_SSIP        0x2
#define MIP_MSIP        0x8
#define MIP_MTIP        0x80

/* Exception causes */
#define CAUSE_FETCH_MISALIGNED  0
#define CAUSE_FETCH_ACCESS      1
#define CAUSE_ILLEGAL           2
#define CAUSE_BREAKPOINT        3
#define CAUSE_LOAD_MISALIGNED   4
#define CAUSE_LOAD_ACCESS       5
#define CAUSE_STORE_MISALIGNED  6
#define CAUSE_STORE_ACCESS      7
#define CAUSE_ECALL_U           8
#define CAUSE_ECALL_S           9
#define CAUSE_ECALL_M           11
#define CAUSE_FETCH_PAGE        12
#define CAUSE_LOAD_PAGE         13
#define CAUSE_STORE_PAGE        15
#define CAUSE_INTR              0x8000000000000000

/* Page-table entry bits */
#define PTE_V   0x01
#define PTE_R   0x02
#define PTE_W   0x04
#define PTE_X   0x08
#define PTE_U   0x10
#define PTE_G   0x20
#define PTE_A   0x40
#define PTE_D   0x80
#define PTE_LEAF_RWX  (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

#define SATP_SV39  (8 << 60)
#define SATP_SV48  (9 << 60)

/* Trap frame layout, one doubleword for each integer register */
#define FRAME_SIZE  (32 * 8)
#define FRAME_REG(n)  ((n) * 8)

#ifdef __ASSEMBLER__

/* Case number register, reported as the failure code */
#define TEST_CASE(n)  li gp, n

/* Forced 32-bit encoding */
#define FULL(...)  .option push; .option norvc; __VA_ARGS__; .option pop

/* Register checks, t6 is the scratch register */
#define CHECK(reg, value)  li t6, value; bne reg, t6, lv_fail
#define CHECKR(reg_a, reg_b)  bne reg_a, reg_b, lv_fail

/* Trap hook install and removal */
#define SET_HOOK(label)  la t6, label; la t5, lv_trap_hook; sd t6, 0(t5)
#define CLEAR_HOOK       la t5, lv_trap_hook; sd zero, 0(t5)

/* Checks of the last trap seen by lv_hook_record */
#define CHECK_CAUSE(value)  ld t5, lv_last_cause; CHECK(t5, value)
#define CHECK_TVAL(value)   ld t5, lv_last_tval; CHECK(t5, value)
#define CHECK_TRAPS(value)  ld t5, lv_trap_count; CHECK(t5, value)
#define CHECK_TVAL_REG(reg) ld t5, lv_last_tval; CHECKR(t5, reg)
#define CHECK_EPC_REG(reg)  ld t5, lv_last_epc; CHECKR(t5, reg)

/* Xorshift step of a 64-bit random state, through a scratch register */
#define XORSHIFT_WITH(reg, scratch)        \
        slli    scratch, reg, 13;          \
        xor     reg, reg, scratch;         \
        srli    scratch, reg, 7;           \
        xor     reg, reg, scratch;         \
        slli    scratch, reg, 17;          \
        xor     reg, reg, scratch
#define XORSHIFT(reg)  XORSHIFT_WITH(reg, t1)

/* Bit n of the random state in s2, into t0 */
#define BIT(n)  srli t0, s2, n; andi t0, t0, 1

/* Pad with c.nop so that the next byte sits exactly back bytes before an
 * align-byte boundary. The pad is never executed, the code jumps over it. */
#define PAD_BEFORE(align, back)  .balign align; .fill ((align) - (back)) / 2, 2, 0x0001

/* Pad with c.nop up to base + offset, base being an earlier label */
#define PAD_TO(base, offset)  .fill ((base) + (offset) - .) / 2, 2, 0x0001

#else

#include <stdint.h>

typedef uint64_t (*lv_hook_t)(uint64_t cause, uint64_t epc, uint64_t tval,
                              uint64_t *frame);

extern volatile lv_hook_t lv_trap_hook;
void lv_exit(uint64_t code) __attribute__((noreturn));

#define csr_read(name) ({ uint64_t v_; \
    __asm__ volatile ("csrr %0, " #name : "=r"(v_)); v_; })
#define csr_write(name, v) __asm__ volatile ("csrw " #name ", %0" :: "r"(v))

#endif

#endif
