// =============================================================================
// tlm_conv.cpp : convergence learner model
// =============================================================================

#include "tlm_conv.h"

#include <algorithm>

namespace lv {
namespace tlm {

namespace {

constexpr unsigned LIFE_MAX = 16384;
constexpr unsigned FU_AMO   = 7;
constexpr unsigned FU_CSR   = 8;
constexpr unsigned FU_SYS   = 12;
constexpr unsigned OP_WFI   = 4;

// Calls, returns, CSR accesses, AMOs, fences and the trapping system ops
bool barrier(const DeSlot& slot)
{
    if (slot.cfi == CFI_CALL || slot.cfi == CFI_RET || slot.cfi == CFI_ICALL)
        return true;
    if (slot.fu == FU_CSR || slot.fu == FU_AMO)
        return true;
    return slot.fu == FU_SYS && slot.op != OP_WFI;
}

unsigned size_code(unsigned size)
{
    return size <= 8 ? 0 : size <= 16 ? 1 : size <= 24 ? 2 : 3;
}

const char* stage_name(unsigned stage)
{
    static const char* names[] = {"IDLE", "INIT", "NT1", "T2", "T3", "NT3", "BK"};
    return stage < 7 ? names[stage] : "?";
}

} // namespace

void ConvModel::configure()
{
    enable();
    reset();
}

void ConvModel::reset()
{
    now_         = ConvState();
    out_         = ConvResult();
    next_        = ConvResult();
    group_valid_ = false;
}

bool ConvModel::watched_direction(bool taken) const
{
    switch (now_.stage) {
    case STAGE_NT1:
    case STAGE_NT3: return !taken;
    case STAGE_T2:
    case STAGE_T3:
    case STAGE_BK:  return taken;
    default:        return false;
    }
}

// Ends the candidate. The stage is IDLE from the next cycle, which also
// carries the done and write pulses.
bool ConvModel::finish(bool ok, unsigned type, bool backward, uint64_t reconv, unsigned size)
{
    next_.done     = true;
    next_.ok       = ok;
    next_.pc       = now_.cand;
    next_.type     = type;
    next_.backward = backward;
    next_.target   = now_.target;
    next_.reconv   = reconv;
    next_.size     = size_code(size);
    now_.stage     = STAGE_IDLE;
    now_.watch     = false;
    count(ok ? "candidates confirmed" : "candidates rejected");
    count("updates checked");
    return true;
}

void ConvModel::process(const DeSlot* group)
{
    for (unsigned index = 0; index < 6; index++) {
        const DeSlot& slot = group[index];
        if (!slot.valid || now_.stage == STAGE_IDLE)
            return;

        now_.life++;

        const bool instance = slot.pc == now_.cand;
        if (now_.stage == STAGE_INIT) {
            if (!instance)
                continue;
            if (slot.cfi != CFI_BR) {
                finish(false, 0, false, 0, 0);
                return;
            }
            if (slot.role != ROLE_NONE)
                continue;
            const int64_t offset = int32_t(slot.imm);
            now_.target = slot.pc + uint64_t(offset);
            length_     = slot.rvc ? 2 : 4;
            now_.stage  = offset > 0 ? STAGE_NT1 : STAGE_BK;
            return;
        }

        if (!now_.watch) {
            if (!instance)
                continue;
            if (slot.cfi != CFI_BR) {
                finish(false, 0, false, 0, 0);
                return;
            }
            if (slot.role != ROLE_NONE || !watched_direction(slot.pred_taken))
                continue;
            now_.watch = true;
            now_.pos   = 0;
            continue;
        }

        // W1 to W6 in order. T3 has no stage PC, so W1 never applies in it even
        // when a micro-op reaches the R left by an earlier candidate.
        now_.pos++;
        const uint64_t goal = now_.stage == STAGE_NT1 ? now_.target
                              : now_.stage == STAGE_BK ? now_.cand
                                                       : now_.reconv;
        const bool     jump = slot.pred_taken && (slot.cfi == CFI_BR || slot.cfi == CFI_JAL);
        if (now_.stage != STAGE_T3 && slot.pc == goal) {
            switch (now_.stage) {
            case STAGE_NT1: finish(true, 1, false, now_.target, now_.pos - 1); break;
            case STAGE_T2:  finish(true, 2, false, now_.reconv, now_.part + now_.pos - 1); break;
            case STAGE_NT3: finish(true, 3, false, now_.reconv, now_.part + now_.pos - 1); break;
            default:        finish(true, 1, true, now_.cand + length_, now_.pos); break;
            }
            return;
        }
        if (barrier(slot) || slot.role == ROLE_GUARD || instance) {
            finish(false, 0, false, 0, 0);
            return;
        }
        if (slot.cfi == CFI_JALR && slot.pred_taken) {
            finish(false, 0, false, 0, 0);
            return;
        }
        if (now_.stage == STAGE_NT1 && jump && slot.pred_target > now_.target) {
            now_.reconv = slot.pred_target;
            now_.part   = now_.pos;
            now_.stage  = STAGE_T2;
            now_.watch  = false;
            return;
        }
        if (now_.stage == STAGE_T3 && jump && slot.pred_target > now_.cand && slot.pred_target < now_.target) {
            now_.reconv = slot.pred_target;
            now_.part   = now_.pos;
            now_.stage  = STAGE_NT3;
            now_.watch  = false;
            return;
        }
        if (now_.pos == now_.win) {
            now_.watch = false;
            if (now_.stage == STAGE_NT1 || now_.stage == STAGE_T2)
                now_.stage = STAGE_T3;
            else
                finish(false, 0, false, 0, 0);
            return;
        }
    }
}

void ConvModel::step(const PortCycle& ports, const ConvCycle& conv)
{
    if (!enabled())
        return;
    if (!ports.rst_n) {
        reset();
        return;
    }
    const uint64_t cycle = ports.cycle;
    compare(cycle, conv);
    out_  = next_;
    next_ = ConvResult();

    // Only a learner idle at the start of the cycle takes an offer
    const bool idle = now_.stage == STAGE_IDLE;
    if (conv.flush) {
        group_valid_ = false;
        now_.watch   = false;
    } else if (group_valid_ && !idle) {
        process(group_);

        // A candidate still held after the group that reaches the limit is rejected
        if (now_.stage != STAGE_IDLE && now_.life >= LIFE_MAX)
            finish(false, 0, false, 0, 0);
    }
    if (idle && conv.cand_valid) {
        now_       = ConvState();
        now_.stage = STAGE_INIT;
        now_.cand  = conv.cand_pc;
        now_.win   = std::min(std::max(conv.ctl_win, 8u), 32u);
        count("candidates taken");
    }

    group_valid_ = false;
    if (conv.de_ready && !conv.flush)
        for (unsigned index = 0; index < 6; index++) {
            group_[index] = conv.de[index];
            group_valid_  = group_valid_ || conv.de[index].valid;
        }
}

void ConvModel::compare(uint64_t cycle, const ConvCycle& conv)
{
    const ConvState& seen = conv.seen;
    const std::string name = std::string("learner in ") + stage_name(now_.stage);
    if (seen.stage != now_.stage)
        mismatch(cycle, name, "lv_stage_q", now_.stage, seen.stage);
    if (seen.watch != now_.watch)
        mismatch(cycle, name, "lv_watch_q", now_.watch, seen.watch);
    if (conv.cand_ready != (now_.stage == STAGE_IDLE))
        mismatch(cycle, name, "lv_conv_cand_ready", now_.stage == STAGE_IDLE, conv.cand_ready);
    if (now_.stage != STAGE_IDLE) {
        if (seen.cand != now_.cand)
            mismatch(cycle, name, "lv_cand_pc_q", now_.cand, seen.cand);
        if (seen.win != now_.win)
            mismatch(cycle, name, "lv_win_q", now_.win, seen.win);
        if (seen.life != now_.life)
            mismatch(cycle, name, "lv_life_q", now_.life, seen.life);
        if (now_.stage != STAGE_INIT && seen.target != now_.target)
            mismatch(cycle, name, "lv_target_q", now_.target, seen.target);
        if ((now_.stage == STAGE_T2 || now_.stage == STAGE_NT3) && seen.reconv != now_.reconv)
            mismatch(cycle, name, "lv_reconv_q", now_.reconv, seen.reconv);
        if ((now_.stage == STAGE_T2 || now_.stage == STAGE_NT3) && seen.part != now_.part)
            mismatch(cycle, name, "lv_part_q", now_.part, seen.part);
    }
    if (now_.watch && seen.pos != now_.pos)
        mismatch(cycle, name, "lv_pos_q", now_.pos, seen.pos);

    const ConvResult& want = next_;
    if (conv.done_valid != want.done)
        mismatch(cycle, name, "lv_conv_done_valid", want.done, conv.done_valid);
    else if (want.done) {
        if (conv.done_pc != want.pc)
            mismatch(cycle, name, "lv_conv_done_pc", want.pc, conv.done_pc);
        if (conv.done_ok != want.ok)
            mismatch(cycle, name, "lv_conv_done_ok", want.ok, conv.done_ok);
    }
    const bool write = want.done && want.ok;
    if (conv.wr_valid != write)
        mismatch(cycle, name, "lv_conv_wr_valid", write, conv.wr_valid);
    else if (write) {
        const struct {
            const char* field;
            uint64_t    want;
            uint64_t    seen;
        } fields[] = {
            {"lv_conv_wr_pc", want.pc, conv.wr_pc},           {"lv_conv_wr_type", want.type, conv.wr_type},
            {"lv_conv_wr_backward", want.backward, conv.wr_backward},
            {"lv_conv_wr_target", want.target, conv.wr_target}, {"lv_conv_wr_reconv", want.reconv, conv.wr_reconv},
            {"lv_conv_wr_size", want.size, conv.wr_size},
        };
        for (const auto& item : fields)
            if (item.want != item.seen)
                mismatch(cycle, "candidate " + hex(want.pc), item.field, item.want, item.seen);
    }
}

} // namespace tlm
} // namespace lv
