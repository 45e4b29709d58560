// =============================================================================
// cover_monitor.cpp : test-plan cover points seen at the ports
// =============================================================================

#include "cover_monitor.h"

namespace lv {

namespace {

constexpr uint8_t CFI_BR    = 1;
constexpr uint8_t CFI_CALL  = 3;
constexpr uint8_t CFI_JALR  = 4;
constexpr uint8_t CFI_ICALL = 5;
constexpr uint8_t CFI_RET   = 6;

constexpr uint8_t FLT_IPF    = 2;
constexpr uint8_t KIND_TRAP  = 0;
constexpr uint8_t KIND_SFENCE = 3;
constexpr uint64_t INTERRUPT = uint64_t(1) << 63;

constexpr unsigned RAS_DEPTH = 32;

// Operations of OP-FP that round, by funct7 bits 6:2
bool rounds(uint32_t insn)
{
    const unsigned opcode = insn & 0x7f;
    if (opcode == 0x43 || opcode == 0x47 || opcode == 0x4b || opcode == 0x4f)
        return true;
    if (opcode != 0x53)
        return false;
    const unsigned function = insn >> 27;
    return function <= 3 || function == 0x0b || function == 0x08 || function == 0x18 || function == 0x1a;
}

std::string list(const std::set<unsigned>& values)
{
    if (values.empty())
        return "-";
    std::string text;
    for (unsigned value : values)
        text += (text.empty() ? "" : ",") + std::to_string(value);
    return text;
}

} // namespace

CoverMonitor::CoverMonitor()
{
    for (unsigned point : {1u, 2u, 3u, 4u, 5u, 6u, 8u, 9u, 16u, 19u})
        hits[point] = 0;
}

void CoverMonitor::reset()
{
    priv           = 3;
    translated     = false;
    after_redirect = false;
    started        = false;
    fault_pending  = false;
    call_depth     = 0;
}

void CoverMonitor::hit(unsigned point, unsigned count)
{
    hits[point] += count;
}

void CoverMonitor::cycle(const CoverCycle& port)
{
    const RedirectOut& redirect = *port.redirect;

    // Retirements are older than any flush in the same cycle
    for (unsigned index = 0; index < RET_N; index++) {
        const RetireSlot& slot = port.retirement->slot[index];
        if (!slot.valid)
            continue;
        const bool wide = !slot.rvc;
        if (wide && (slot.pc & 31) == 30)
            hit(1);
        if (wide && (slot.pc & 63) == 62)
            hit(2);
        if (wide && (slot.pc & 0xfff) == 0xffe)
            hit(translated ? 4 : 3);

        if (slot.cfi == CFI_CALL || slot.cfi == CFI_ICALL) {
            if (++call_depth > int(RAS_DEPTH))
                hit(8);
        } else if (slot.cfi == CFI_RET && call_depth > 0) {
            call_depth--;
        }

        if (slot.cfi == CFI_BR) {
            if (slot.taken && slot.target < slot.pc) {
                if (backward_fallen.count(slot.pc) && !backward_taken.count(slot.pc))
                    hit(19);
                backward_taken.insert(slot.pc);
            } else if (!slot.taken) {
                if (backward_taken.count(slot.pc) && !backward_fallen.count(slot.pc))
                    hit(19);
                backward_fallen.insert(slot.pc);
            }
        }
    }

    // Flushes. The start redirect after reset has the trap kind but no trap
    bool flush = false;
    if (redirect.valid) {
        flush = true;
        if (started)
            redirect_kinds.insert(redirect.kind);
        privileges.insert(redirect.priv);
        priv       = redirect.priv;
        translated = priv != 3 && (redirect.satp >> 60) != 0;
        if (redirect.kind == KIND_SFENCE)
            sfence_forms.insert(unsigned(redirect.sf_vaddr_valid) * 2 + unsigned(redirect.sf_asid_valid));
        if (redirect.kind == KIND_TRAP && started) {
            if (port.trap_cause & INTERRUPT)
                interrupts.insert(unsigned(port.trap_cause & 0xff));
            else
                causes.insert(unsigned(port.trap_cause & 0xff));
        }
        fault_pending = false;
        started       = true;
    } else {
        for (unsigned index = 0; index < RES_N && !flush; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (!slot.valid || !(slot.mispredict || slot.diverged))
                continue;
            flush = true;
            const uint8_t cfi = ckpt_cfi[slot.ckpt & 15];
            if (slot.mispredict && (cfi == CFI_JALR || cfi == CFI_ICALL))
                hit(9);
            if (fault_pending)
                hit(16);
            fault_pending = false;
        }
    }

    // Dispatch transfers
    const DispatchGroup& group = *port.group;
    if (group.valid && port.dis_ready && !flush) {
        for (unsigned index = 0; index < DISP_N; index++) {
            const DispatchSlot& slot = group.slot[index];
            if (!slot.valid)
                continue;
            if (after_redirect && index == 0 && !slot.rvc && (slot.pc & 63) == 62)
                hit(5);
            if (slot.rvc && slot.cfi != 0 && (slot.pc & 31) == 30)
                hit(6);
            if (slot.ckpt_valid)
                ckpt_cfi[slot.ckpt & 15] = slot.cfi;
            if (slot.flt == FLT_IPF)
                fault_pending = true;
            if (slot.flt == 0 && rounds(slot.insn)) {
                const unsigned mode = (slot.insn >> 12) & 7;
                if (mode <= 4 || mode == 7)
                    rounding.insert(mode);
            }
        }
        after_redirect = false;
    }
    if (flush)
        after_redirect = true;

    if (port.walk_done && !port.walk_fault)
        leaf_levels.insert(port.walk_level);
}

std::string CoverMonitor::report() const
{
    std::string text = "COVER";
    for (const auto& entry : hits)
        text += " CP" + std::to_string(entry.first) + "=" + std::to_string(entry.second);
    text += " CP11=" + list(causes);
    text += " CP12=" + list(redirect_kinds);
    text += " CP13=" + list(sfence_forms);
    text += " CP14=" + list(leaf_levels);
    text += " CP15=" + list(privileges);
    text += " CP17=" + list(interrupts);
    text += " CP20=" + list(rounding);
    return text;
}

} // namespace lv
