// =============================================================================
// tlm_crit.cpp : critical-branch table model
// =============================================================================

#include "tlm_crit.h"

#include <algorithm>

namespace lv {
namespace tlm {

void CkptTable::dispatch(const PortCycle& ports)
{
    if (!ports.dis_fire())
        return;
    for (const DisSlot& slot : ports.dis)
        if (slot.valid && slot.ckpt_valid) {
            pc[slot.ckpt]    = slot.pc;
            cond[slot.ckpt]  = slot.cfi == CFI_BR;
            guard[slot.ckpt] = slot.role == ROLE_GUARD;
        }
}

void CritModel::configure(unsigned entries)
{
    entries_ = entries;
    index_w_ = 0;
    while ((1u << index_w_) < entries)
        index_w_++;
    enable();
    reset();
}

void CritModel::reset()
{
    table_.assign(entries_, CritEntry());
    hold_  = CritHold();
    cnt_   = 0;
    ret_q_ = 0;
    win_   = 0;
    clear_ = false;
}

void CritModel::step(const PortCycle& ports, const CkptTable& ckpt, const CtlFields& ctl, const CritCycle& crit)
{
    if (!enabled())
        return;
    if (!ports.rst_n) {
        reset();
        return;
    }
    const uint64_t cycle = ports.cycle;
    compare(cycle, crit);

    if (crit.ctl_win != ctl.crit_win)
        mismatch(cycle, "control field", "lv_ctl_crit_win", ctl.crit_win, crit.ctl_win);
    const bool offer = hold_.valid && !hold_.sent;
    if (crit.cand_valid != offer)
        mismatch(cycle, "hold register", "lv_crit_cand_valid", offer, crit.cand_valid);
    else if (offer && crit.cand_pc != hold_.pc)
        mismatch(cycle, "hold register", "lv_crit_cand_pc", hold_.pc, crit.cand_pc);

    // Table stage: the slot counted in the previous cycle
    const bool hold_free = !hold_.valid;
    CritHold   hold      = hold_;
    if (cnt_) {
        const unsigned index = unsigned((pc_ >> 1) & (entries_ - 1));
        const unsigned tag   = unsigned((pc_ >> (index_w_ + 1)) & 0xfff);
        CritEntry&     entry = table_[index];
        if (hold.valid && hold.index == index) {
            count("mispredictions dropped on the held entry");
        } else {
            if (entry.valid && entry.tag == tag) {
                entry.util = std::min(entry.util + 1, 3u);
                entry.miss = std::min(entry.miss + 1, 15u);
            } else if (entry.valid && entry.util) {
                entry.util--;
            } else {
                entry = {true, tag, 1, 1};
            }
            if (entry.valid && entry.tag == tag && entry.miss == 15 && hold_free) {
                hold = {true, false, index, pc_};
                count("candidates held");
            }
        }
        count("updates checked");
    }

    // Learner handshake
    if (offer && crit.cand_ready)
        hold.sent = true;
    if (crit.done_valid && hold_.valid && hold_.sent) {
        CritEntry& entry = table_[hold_.index];
        if (crit.done_ok)
            entry.valid = false;
        else
            entry.miss = 0;
        hold = CritHold();
        count("learner results applied");
    }

    // Window of true-path retirements, one cycle late
    const unsigned limit = 1u << ctl.crit_win;
    unsigned       next  = win_ + ret_q_;
    clear_               = next >= limit;
    if (crit.clear != clear_)
        mismatch(cycle, "window", "lv_crit_clear", clear_, crit.clear, "count " + std::to_string(next));
    if (clear_) {
        next = 0;
        for (unsigned index = 0; index < entries_; index++)
            if (!(hold_.valid && hold_.index == index))
                table_[index].miss = 0;
        count("window clears");
    }
    win_  = next;
    hold_ = hold;

    // Counting for the next cycle
    ret_q_ = 0;
    for (const RetSlot& slot : ports.ret)
        ret_q_ += slot.valid && !slot.false_path;
    // At most one slot counts, because a counted slot flushes every younger one
    cnt_ = false;
    const bool slot0_flush = ports.res[0].valid && (ports.res[0].mispredict || ports.res[0].diverged);
    for (unsigned slot = 0; slot < 2 && !cnt_; slot++) {
        const ResSlot& res = ports.res[slot];
        const bool counts  = res.valid && res.mispredict && res.oldq && ckpt.cond[res.ckpt] &&
                            !ckpt.guard[res.ckpt] && !ports.bred_valid && (slot == 0 || !slot0_flush);
        if (counts) {
            cnt_ = true;
            pc_  = ckpt.pc[res.ckpt];
        }
    }
}

void CritModel::compare(uint64_t cycle, const CritCycle& crit)
{
    for (unsigned index = 0; index < entries_; index++) {
        const CritEntry&  want = table_[index];
        const CritEntry&  seen = crit.entry[index];
        const std::string name = "entry " + std::to_string(index);
        if (want.valid != seen.valid) {
            mismatch(cycle, name, "valid", want.valid, seen.valid);
            continue;
        }

        // The chapter leaves the fields of an invalidated entry open, and
        // allocation rewrites all of them
        if (!want.valid)
            continue;
        if (want.tag != seen.tag)
            mismatch(cycle, name, "tag", want.tag, seen.tag);
        if (want.util != seen.util)
            mismatch(cycle, name, "utility", want.util, seen.util);
        if (want.miss != seen.miss)
            mismatch(cycle, name, "miss", want.miss, seen.miss);
    }
    if (crit.cnt != cnt_)
        mismatch(cycle, "counted slot", "lv_crit_cnt_q", cnt_, crit.cnt);
    else if (cnt_ && crit.pc != pc_)
        mismatch(cycle, "counted slot", "lv_crit_pc_q", pc_, crit.pc);
    if (crit.hold.valid != hold_.valid)
        mismatch(cycle, "hold register", "valid", hold_.valid, crit.hold.valid);
    else if (hold_.valid) {
        if (crit.hold.sent != hold_.sent)
            mismatch(cycle, "hold register", "sent", hold_.sent, crit.hold.sent);
        if (crit.hold.index != hold_.index)
            mismatch(cycle, "hold register", "entry", hold_.index, crit.hold.index);
        if (crit.hold.pc != hold_.pc)
            mismatch(cycle, "hold register", "pc", hold_.pc, crit.hold.pc);
    }
    if (crit.win != win_)
        mismatch(cycle, "window", "lv_crit_win_q", win_, crit.win);
}

} // namespace tlm
} // namespace lv
