# =============================================================================
# boot.S : reset entry, trap handler and exit through tohost
# =============================================================================

#include "lv_test.h"

        .section .text.init, "ax"
        .option norelax
        .globl _start
_start:
# Clear every integer register
        li      x1, 0
        li      x2, 0
        li      x3, 0
        li      x4, 0
        li      x5, 0
        li      x6, 0
        li      x7, 0
        li      x8, 0
        li      x9, 0
        li      x10, 0
        li      x11, 0
        li      x12, 0
        li      x13, 0
        li      x14, 0
        li      x15, 0
        li      x16, 0
        li      x17, 0
        li      x18, 0
        li      x19, 0
        li      x20, 0
        li      x21, 0
        li      x22, 0
        li      x23, 0
        li      x24, 0
        li      x25, 0
        li      x26, 0
        li      x27, 0
        li      x28, 0
        li      x29, 0
        li      x30, 0
        li      x31, 0

# Machine state
        la      t0, lv_trap_entry
        csrw    mtvec, t0
        la      t0, lv_trap_stack_top
        csrw    mscratch, t0
        csrw    mie, zero
        csrw    medeleg, zero
        csrw    mideleg, zero
        csrw    satp, zero
        li      t0, MSTATUS_FS
        csrs    mstatus, t0
        csrwi   fcsr, 0

# Clear every FP register
        fmv.d.x f0, zero
        fmv.d.x f1, zero
        fmv.d.x f2, zero
        fmv.d.x f3, zero
        fmv.d.x f4, zero
        fmv.d.x f5, zero
        fmv.d.x f6, zero
        fmv.d.x f7, zero
        fmv.d.x f8, zero
        fmv.d.x f9, zero
        fmv.d.x f10, zero
        fmv.d.x f11, zero
        fmv.d.x f12, zero
        fmv.d.x f13, zero
        fmv.d.x f14, zero
        fmv.d.x f15, zero
        fmv.d.x f16, zero
        fmv.d.x f17, zero
        fmv.d.x f18, zero
        fmv.d.x f19, zero
        fmv.d.x f20, zero
        fmv.d.x f21, zero
        fmv.d.x f22, zero
        fmv.d.x f23, zero
        fmv.d.x f24, zero
        fmv.d.x f25, zero
        fmv.d.x f26, zero
        fmv.d.x f27, zero
        fmv.d.x f28, zero
        fmv.d.x f29, zero
        fmv.d.x f30, zero
        fmv.d.x f31, zero

# Clear bss
        la      t0, __bss_start
        la      t1, __bss_end
1:      bgeu    t0, t1, 2f
        sd      zero, 0(t0)
        addi    t0, t0, 8
        j       1b
2:

# Run the test
        la      sp, lv_stack_top
        li      t0, 0
        li      t1, 0
        call    test_main
        j       lv_exit

# =============================================================================
# Exit
# =============================================================================

# Failure with the case number in gp
        .globl  lv_fail
lv_fail:
        mv      a0, gp
        bnez    a0, lv_exit
        li      a0, 0x7f

# a0 is zero on pass, otherwise the failure code
        .globl  lv_exit
lv_exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
1:      j       1b

# =============================================================================
# Trap handler
# =============================================================================

# Every trap reaches M mode unless delegated. A hook installed by the test
# gets the cause, epc, tval and frame, and returns the new epc. Without a
# hook the trap is unexpected and ends the run with 0x80 plus the cause.
        .balign 4
        .globl  lv_trap_entry
lv_trap_entry:
        csrrw   sp, mscratch, sp
        addi    sp, sp, -FRAME_SIZE

# Save context
        sd      x1, FRAME_REG(1)(sp)
        sd      x3, FRAME_REG(3)(sp)
        sd      x4, FRAME_REG(4)(sp)
        sd      x5, FRAME_REG(5)(sp)
        sd      x6, FRAME_REG(6)(sp)
        sd      x7, FRAME_REG(7)(sp)
        sd      x8, FRAME_REG(8)(sp)
        sd      x9, FRAME_REG(9)(sp)
        sd      x10, FRAME_REG(10)(sp)
        sd      x11, FRAME_REG(11)(sp)
        sd      x12, FRAME_REG(12)(sp)
        sd      x13, FRAME_REG(13)(sp)
        sd      x14, FRAME_REG(14)(sp)
        sd      x15, FRAME_REG(15)(sp)
        sd      x16, FRAME_REG(16)(sp)
        sd      x17, FRAME_REG(17)(sp)
        sd      x18, FRAME_REG(18)(sp)
        sd      x19, FRAME_REG(19)(sp)
        sd      x20, FRAME_REG(20)(sp)
        sd      x21, FRAME_REG(21)(sp)
        sd      x22, FRAME_REG(22)(sp)
        sd      x23, FRAME_REG(23)(sp)
        sd      x24, FRAME_REG(24)(sp)
        sd      x25, FRAME_REG(25)(sp)
        sd      x26, FRAME_REG(26)(sp)
        sd      x27, FRAME_REG(27)(sp)
        sd      x28, FRAME_REG(28)(sp)
        sd      x29, FRAME_REG(29)(sp)
        sd      x30, FRAME_REG(30)(sp)
        sd      x31, FRAME_REG(31)(sp)
        csrr    t0, mscratch
        sd      t0, FRAME_REG(2)(sp)
        addi    t0, sp, FRAME_SIZE
        csrw    mscratch, t0

# Dispatch to the hook
        la      t0, lv_trap_hook
        ld      t0, 0(t0)
        beqz    t0, lv_trap_unexpected
        csrr    a0, mcause
        csrr    a1, mepc
        csrr    a2, mtval
        mv      a3, sp
        jalr    t0
        csrw    mepc, a0

# Restore context
        ld      x1, FRAME_REG(1)(sp)
        ld      x3, FRAME_REG(3)(sp)
        ld      x4, FRAME_REG(4)(sp)
        ld      x5, FRAME_REG(5)(sp)
        ld      x6, FRAME_REG(6)(sp)
        ld      x7, FRAME_REG(7)(sp)
        ld      x8, FRAME_REG(8)(sp)
        ld      x9, FRAME_REG(9)(sp)
        ld      x10, FRAME_REG(10)(sp)
        ld      x11, FRAME_REG(11)(sp)
        ld      x12, FRAME_REG(12)(sp)
        ld      x13, FRAME_REG(13)(sp)
        ld      x14, FRAME_REG(14)(sp)
        ld      x15, FRAME_REG(15)(sp)
        ld      x16, FRAME_REG(16)(sp)
        ld      x17, FRAME_REG(17)(sp)
        ld      x18, FRAME_REG(18)(sp)
        ld      x19, FRAME_REG(19)(sp)
        ld      x20, FRAME_REG(20)(sp)
        ld      x21, FRAME_REG(21)(sp)
        ld      x22, FRAME_REG(22)(sp)
        ld      x23, FRAME_REG(23)(sp)
        ld      x24, FRAME_REG(24)(sp)
        ld      x25, FRAME_REG(25)(sp)
        ld      x26, FRAME_REG(26)(sp)
        ld      x27, FRAME_REG(27)(sp)
        ld      x28, FRAME_REG(28)(sp)
        ld      x29, FRAME_REG(29)(sp)
        ld      x30, FRAME_REG(30)(sp)
        ld      x31, FRAME_REG(31)(sp)
        ld      sp, FRAME_REG(2)(sp)
        mret

lv_trap_unexpected:
        csrr    a0, mcause
        andi    a0, a0, 0x3f
        ori     a0, a0, 0x80
        j       lv_exit

# =============================================================================
# Common hooks
# =============================================================================

# Record the trap and step over the trapping instruction. The epc must be
# readable at its own address, so translated code is identity mapped. An
# interrupt or a fetch fault returns the epc unchanged.
        .globl  lv_hook_record
lv_hook_record:
        la      t0, lv_last_cause
        sd      a0, 0(t0)
        sd      a1, 8(t0)
        sd      a2, 16(t0)
        ld      t1, 24(t0)
        addi    t1, t1, 1
        sd      t1, 24(t0)
        bltz    a0, 1f
        li      t1, CAUSE_FETCH_ACCESS
        bleu    a0, t1, 1f
        li      t1, CAUSE_FETCH_PAGE
        beq     a0, t1, 1f
        lhu     t1, 0(a1)
        andi    t1, t1, 3
        addi    a0, a1, 2
        li      t2, 3
        bne     t1, t2, 2f
        addi    a0, a0, 2
2:      ret
1:      mv      a0, a1
        ret

# =============================================================================
# Lower-mode runs
# =============================================================================

# lv_enter runs code in S or U mode until its first trap and returns to its
# caller in M mode. a0 is the entry PC, a1 the mode (0 U, 1 S), a2 satp, a3
# the argument passed in a0 and a4 the stack pointer. The result is the a0
# of an ECALL, or 0x100 plus the cause of any other trap. The trap is also
# recorded as by lv_hook_record. No fence is made here, because the caller
# decides which translations it keeps.
        .globl  lv_enter
lv_enter:
        la      t0, lv_enter_context
        sd      ra, 0(t0)
        sd      sp, 8(t0)
        sd      gp, 16(t0)
        sd      tp, 24(t0)
        sd      s0, 32(t0)
        sd      s1, 40(t0)
        sd      s2, 48(t0)
        sd      s3, 56(t0)
        sd      s4, 64(t0)
        sd      s5, 72(t0)
        sd      s6, 80(t0)
        sd      s7, 88(t0)
        sd      s8, 96(t0)
        sd      s9, 104(t0)
        sd      s10, 112(t0)
        sd      s11, 120(t0)
        la      t1, lv_trap_hook
        ld      t2, 0(t1)
        sd      t2, 128(t0)
        la      t2, lv_lower_hook
        sd      t2, 0(t1)

# Mode, translation and entry
        csrw    satp, a2
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        beqz    a1, 1f
        li      t0, MSTATUS_MPP_S
        csrs    mstatus, t0
1:      csrw    mepc, a0
        mv      a0, a3
        mv      sp, a4
        mret

# Trap from the lower mode, back to the caller of lv_enter
lv_lower_hook:
        csrr    t0, mstatus
        li      t1, MSTATUS_MPP
        and     t0, t0, t1
        beq     t0, t1, lv_trap_unexpected
        csrs    mstatus, t1

# Record the trap
        la      t0, lv_last_cause
        sd      a0, 0(t0)
        sd      a1, 8(t0)
        sd      a2, 16(t0)
        ld      t1, 24(t0)
        addi    t1, t1, 1
        sd      t1, 24(t0)

# Result
        li      t0, CAUSE_ECALL_U
        beq     a0, t0, 2f
        li      t0, CAUSE_ECALL_S
        beq     a0, t0, 2f
        addi    t0, a0, 0x100
        sd      t0, FRAME_REG(10)(a3)

# Restore the caller context into the frame
2:      la      t0, lv_enter_context
        ld      t1, 0(t0)
        sd      t1, FRAME_REG(1)(a3)
        ld      t1, 8(t0)
        sd      t1, FRAME_REG(2)(a3)
        ld      t1, 16(t0)
        sd      t1, FRAME_REG(3)(a3)
        ld      t1, 24(t0)
        sd      t1, FRAME_REG(4)(a3)
        ld      t1, 32(t0)
        sd      t1, FRAME_REG(8)(a3)
        ld      t1, 40(t0)
        sd      t1, FRAME_REG(9)(a3)
        ld      t1, 48(t0)
        sd      t1, FRAME_REG(18)(a3)
        ld      t1, 56(t0)
        sd      t1, FRAME_REG(19)(a3)
        ld      t1, 64(t0)
        sd      t1, FRAME_REG(20)(a3)
        ld      t1, 72(t0)
        sd      t1, FRAME_REG(21)(a3)
        ld      t1, 80(t0)
        sd      t1, FRAME_REG(22)(a3)
        ld      t1, 88(t0)
        sd      t1, FRAME_REG(23)(a3)
        ld      t1, 96(t0)
        sd      t1, FRAME_REG(24)(a3)
        ld      t1, 104(t0)
        sd      t1, FRAME_REG(25)(a3)
        ld      t1, 112(t0)
        sd      t1, FRAME_REG(26)(a3)
        ld      t1, 120(t0)
        sd      t1, FRAME_REG(27)(a3)
        ld      t1, 128(t0)
        la      t2, lv_trap_hook
        sd      t1, 0(t2)
        la      a0, lv_enter_return
        ret

lv_enter_return:
        ret

# =============================================================================
# Data
# =============================================================================

        .data
        .balign 8
        .globl  lv_trap_hook
lv_trap_hook:
        .dword  0

# Cause, epc, tval and count of the traps seen by lv_hook_record
        .globl  lv_last_cause
        .globl  lv_last_epc
        .globl  lv_last_tval
        .globl  lv_trap_count
lv_last_cause:
        .dword  0
lv_last_epc:
        .dword  0
lv_last_tval:
        .dword  0
lv_trap_count:
        .dword  0

lv_enter_context:
        .skip   17 * 8

        .section .tohost, "aw", @progbits
        .balign 64
        .globl  tohost
tohost:
        .dword  0
        .balign 64
        .globl  fromhost
fromhost:
        .dword  0
