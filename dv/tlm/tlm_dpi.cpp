// =============================================================================
// tlm_dpi.cpp : DPI entry points of the bound observation module
// =============================================================================

#include <cstdio>
#include <string>

#include "svdpi.h"

#include "tlm.h"
#include "tlm_bpd.h"
#include "tlm_conv.h"
#include "tlm_core.h"
#include "tlm_crit.h"
#include "tlm_ctl.h"
#include "tlm_pred.h"
#include "tlm_thr.h"

namespace lv {
namespace tlm {

namespace {

struct State {
    bool      attached = false;
    bool      sampled  = false;
    uint64_t  cycle    = 0;
    PortCycle ports;
    CkptTable ckpt;
    CtlModel  ctl;

    BpdCycle    bpd;
    BpdModel    bpd_model;
    std::string bpd_mode;
    CritCycle   crit;
    CritModel   crit_model;
    ThrCycle    thr;
    ThrModel    thr_model;
    ConvCycle   conv;
    ConvModel   conv_model;
    PredCycle   pred;
    PredModel   pred_model;

    // A unit is checked only once its observation module attaches it
    State()
    {
        bpd_model.disable("no lv_tlm_mon module in the build");
        crit_model.disable("no lv_crit observation module in the build");
        thr_model.disable("no lv_thr observation module in the build");
        conv_model.disable("no lv_conv observation module in the build");
        pred_model.disable("no lv_pred observation module in the build");
    }
};

State& state()
{
    static State value;
    return value;
}

uint64_t bits(const svBitVecVal* vector, unsigned low, unsigned width)
{
    return field(reinterpret_cast<const uint32_t*>(vector), low, width);
}

} // namespace

// =============================================================================
// Harness side
// =============================================================================

bool failed()
{
    return verdict().failed;
}

std::string message()
{
    return verdict().first;
}

std::vector<std::string> report()
{
    State&                   model = state();
    std::vector<std::string> lines;

    const Unit* units[] = {&model.bpd_model, &model.crit_model, &model.conv_model, &model.pred_model,
                           &model.thr_model};
    std::string metric  = "METRIC tlm_updates_checked";
    for (const Unit* unit : units) {
        if (!unit->enabled()) {
            lines.push_back("TLM " + unit->name() + " disabled: " + unit->reason());
            metric += " " + unit->name() + "=disabled";
            continue;
        }
        std::string line = "TLM " + unit->name();
        if (unit == &model.bpd_model)
            line += " mode=" + model.bpd_mode;
        for (const auto& item : unit->counts())
            line += ", " + item.first + " " + std::to_string(item.second);
        lines.push_back(line);
        metric += " " + unit->name() + "=" + std::to_string(unit->counted("updates checked"));
    }
    lines.push_back(metric);
    if (verdict().total)
        lines.push_back("TLM mismatches " + std::to_string(verdict().total) + ", first: " + verdict().first);
    return lines;
}

int flush_avoid_last()
{
    const PredModel& model = state().pred_model;
    return model.enabled() ? int(model.flush_avoid()) : -1;
}

bool attached()
{
    return state().attached;
}

bool check_end(std::string& reason)
{
    if (!state().attached) {
        reason = "transaction-level model not attached (observation module missing from the build)";
        return false;
    }
    if (verdict().failed) {
        reason = "model: " + verdict().first;
        return false;
    }
    return true;
}

} // namespace tlm
} // namespace lv

using namespace lv::tlm;

// =============================================================================
// Bound module side
// =============================================================================

// bpd_mode: 0 bimodal ports only, 1 ports and the observation point
extern "C" void lv_tlm_attach(int bpd_mode, int tage_num)
{
    State& model = state();
    model.attached = true;

    BpdConfig config;
    config.tage_num = bpd_mode ? unsigned(tage_num) : 0;
    config.observe  = bpd_mode != 0;
    config.lost     = bpd_mode != 0;
    model.bpd_model.configure(config);
    model.bpd_mode = bpd_mode ? "tage" + std::to_string(tage_num) + "-observed" : "bimodal-ports";
    std::printf("TLM attached, bpd %s\n", model.bpd_mode.c_str());
}

extern "C" void lv_tlm_dis(svBit valid, svBit ready, const svBitVecVal* slot_valid, const svBitVecVal* pc,
                           const svBitVecVal* insn, const svBitVecVal* rvc, const svBitVecVal* fu,
                           const svBitVecVal* cfi, const svBitVecVal* br_slot, const svBitVecVal* ckpt_valid,
                           const svBitVecVal* ckpt, const svBitVecVal* tq_valid, const svBitVecVal* tq_idx,
                           const svBitVecVal* blk_end, const svBitVecVal* role, const svBitVecVal* gtag,
                           const svBitVecVal* path)
{
    PortCycle& ports = state().ports;
    ports.dis_valid  = valid;
    ports.dis_ready  = ready;
    for (unsigned index = 0; index < DIS_N; index++) {
        DisSlot& slot   = ports.dis[index];
        slot.valid      = bits(slot_valid, index, 1);
        slot.pc         = bits(pc, 64 * index, 64);
        slot.insn       = uint32_t(bits(insn, 32 * index, 32));
        slot.rvc        = bits(rvc, index, 1);
        slot.fu         = unsigned(bits(fu, 4 * index, 4));
        slot.cfi        = unsigned(bits(cfi, 3 * index, 3));
        slot.br_slot    = unsigned(bits(br_slot, 2 * index, 2));
        slot.ckpt_valid = bits(ckpt_valid, index, 1);
        slot.ckpt       = unsigned(bits(ckpt, 4 * index, 4));
        slot.tq_valid   = bits(tq_valid, index, 1);
        slot.tq_idx     = unsigned(bits(tq_idx, 6 * index, 6));
        slot.blk_end    = bits(blk_end, index, 1);
        slot.role       = unsigned(bits(role, 2 * index, 2));
        slot.gtag       = unsigned(bits(gtag, 4 * index, 4));
        slot.path       = bits(path, index, 1);
    }
}

extern "C" void lv_tlm_res(const svBitVecVal* valid, const svBitVecVal* ckpt, const svBitVecVal* tq_idx,
                           const svBitVecVal* taken, const svBitVecVal* target, const svBitVecVal* mispredict,
                           const svBitVecVal* diverged, const svBitVecVal* oldq)
{
    PortCycle& ports = state().ports;
    for (unsigned index = 0; index < RES_N; index++) {
        ResSlot& slot   = ports.res[index];
        slot.valid      = bits(valid, index, 1);
        slot.ckpt       = unsigned(bits(ckpt, 4 * index, 4));
        slot.tq_idx     = unsigned(bits(tq_idx, 6 * index, 6));
        slot.taken      = bits(taken, index, 1);
        slot.target     = bits(target, 64 * index, 64);
        slot.mispredict = bits(mispredict, index, 1);
        slot.diverged   = bits(diverged, index, 1);
        slot.oldq       = bits(oldq, index, 1);
    }
}

extern "C" void lv_tlm_ret(const svBitVecVal* valid, const svBitVecVal* tq_valid, const svBitVecVal* tq_idx,
                           const svBitVecVal* blk_end, const svBitVecVal* pc, const svBitVecVal* rvc,
                           const svBitVecVal* cfi, const svBitVecVal* br_slot, const svBitVecVal* taken,
                           const svBitVecVal* target, const svBitVecVal* false_path, const svBitVecVal* role)
{
    PortCycle& ports = state().ports;
    for (unsigned index = 0; index < RET_N; index++) {
        RetSlot& slot   = ports.ret[index];
        slot.valid      = bits(valid, index, 1);
        slot.tq_valid   = bits(tq_valid, index, 1);
        slot.tq_idx     = unsigned(bits(tq_idx, 6 * index, 6));
        slot.blk_end    = bits(blk_end, index, 1);
        slot.pc         = bits(pc, 64 * index, 64);
        slot.rvc        = bits(rvc, index, 1);
        slot.cfi        = unsigned(bits(cfi, 3 * index, 3));
        slot.br_slot    = unsigned(bits(br_slot, 2 * index, 2));
        slot.taken      = bits(taken, index, 1);
        slot.target     = bits(target, 64 * index, 64);
        slot.false_path = bits(false_path, index, 1);
        slot.role       = unsigned(bits(role, 2 * index, 2));
    }
}

extern "C" void lv_tlm_misc(svBit rst_n, svBit bred_valid, int bred_kind, long long bred_target,
                            svBit rgn_valid, svBit rgn_ready, int rgn_gtag, svBit rgn_diverged, svBit csr_valid,
                            svBit csr_ready, int csr_addr, svBit csr_write, long long csr_wdata)
{
    PortCycle& ports   = state().ports;
    state().sampled    = true;
    ports.rst_n        = rst_n;
    ports.bred_valid   = bred_valid;
    ports.bred_kind    = unsigned(bred_kind);
    ports.bred_target  = uint64_t(bred_target);
    ports.rgn_valid    = rgn_valid;
    ports.rgn_ready    = rgn_ready;
    ports.rgn_gtag     = unsigned(rgn_gtag);
    ports.rgn_diverged = rgn_diverged;
    ports.csr_valid    = csr_valid;
    ports.csr_ready    = csr_ready;
    ports.csr_addr     = unsigned(csr_addr);
    ports.csr_write    = csr_write;
    ports.csr_wdata    = uint64_t(csr_wdata);
}

extern "C" void lv_tlm_bpd(svBit p0_valid, long long p0_pc, int taken_p1, int taken_p2,
                           const svBitVecVal* meta_p2, const svBitVecVal* hist_p2, svBit steal, svBit upd_valid,
                           svBit upd_ready, long long upd_pc, const svBitVecVal* upd_meta, int upd_cond,
                           int upd_taken, svBit upd_lost)
{
    BpdCycle& bpd = state().bpd;
    bpd.p0_valid  = p0_valid;
    bpd.p0_pc     = uint64_t(p0_pc);
    bpd.taken_p1  = unsigned(taken_p1) & 3;
    bpd.taken_p2  = unsigned(taken_p2) & 3;
    for (unsigned word = 0; word < META_W; word++) {
        bpd.meta_p2[word]  = uint32_t(bits(meta_p2, 32 * word, 32));
        bpd.upd_meta[word] = uint32_t(bits(upd_meta, 32 * word, 32));
    }
    for (unsigned word = 0; word < HIST_W; word++)
        bpd.hist_p2[word] = uint32_t(bits(hist_p2, 32 * word, word == HIST_W - 1 ? 319 - 32 * word : 32));
    bpd.steal     = steal;
    bpd.upd_valid = upd_valid;
    bpd.upd_ready = upd_ready;
    bpd.upd_pc    = uint64_t(upd_pc);
    bpd.upd_cond  = unsigned(upd_cond) & 3;
    bpd.upd_taken = unsigned(upd_taken) & 3;
    bpd.upd_lost  = upd_lost;
}

extern "C" void lv_tlm_bpd_obs(svBit bim_we, int bim_set, int bim_data, int tage_we, const svBitVecVal* tage_set,
                               const svBitVecVal* tage_data, int u_we, int u_data, svBit sweep, int use_alt,
                               int lfsr, const svBitVecVal* loop_valid, const svBitVecVal* loop_tag,
                               const svBitVecVal* loop_slot, const svBitVecVal* loop_dir,
                               const svBitVecVal* loop_trip, const svBitVecVal* loop_spec,
                               const svBitVecVal* loop_cmt, const svBitVecVal* loop_conf,
                               const svBitVecVal* loop_age, const svBitVecVal* loop_sync,
                               const svBitVecVal* loop_gen)
{
    BpdCycle& bpd = state().bpd;
    bpd.bim_we    = bim_we;
    bpd.bim_set   = unsigned(bim_set);
    bpd.bim_data  = unsigned(bim_data);
    bpd.tage_we   = unsigned(tage_we);
    bpd.u_we      = unsigned(u_we);
    for (unsigned component = 0; component < TAGE_MAX; component++) {
        bpd.tage_set[component] = unsigned(bits(tage_set, 10 * component, 10));
        for (unsigned slot = 0; slot < 2; slot++)
            bpd.tage_data[component][slot] = unsigned(bits(tage_data, 15 * (2 * component + slot), 15));
        bpd.u_data[component] = (unsigned(u_data) >> (2 * component)) & 3;
    }
    bpd.sweep   = sweep;
    bpd.use_alt = unsigned(use_alt);
    bpd.lfsr    = unsigned(lfsr);
    for (unsigned index = 0; index < LOOP_N; index++) {
        LoopEntry& entry = bpd.loop[index];
        entry.valid = bits(loop_valid, index, 1);
        entry.tag   = unsigned(bits(loop_tag, 14 * index, 14));
        entry.slot  = unsigned(bits(loop_slot, index, 1));
        entry.dir   = bits(loop_dir, index, 1);
        entry.trip  = unsigned(bits(loop_trip, 10 * index, 10));
        entry.spec  = unsigned(bits(loop_spec, 10 * index, 10));
        entry.cmt   = unsigned(bits(loop_cmt, 10 * index, 10));
        entry.conf  = unsigned(bits(loop_conf, 2 * index, 2));
        entry.age   = unsigned(bits(loop_age, 3 * index, 3));
        entry.sync  = bits(loop_sync, index, 1);
        entry.gen   = bits(loop_gen, index, 1);
    }
}

extern "C" void lv_tlm_bpd_fix(svBit fix_valid, int fix_loop, int fix_shift, int fix_bits, svBit cmt_restore)
{
    BpdCycle& bpd   = state().bpd;
    bpd.fix_valid   = fix_valid;
    bpd.fix_loop    = unsigned(fix_loop) & 0xfffffff;
    bpd.fix_shift   = unsigned(fix_shift) & 3;
    bpd.fix_bits    = unsigned(fix_bits) & 7;
    bpd.cmt_restore = cmt_restore;
}

extern "C" void lv_tlm_crit_attach(int entries)
{
    state().crit_model.configure(unsigned(entries));
    std::printf("TLM attached, crit %d entries\n", entries);
}

extern "C" void lv_tlm_crit(svBit cand_ready, svBit done_valid, long long done_pc, svBit done_ok, svBit cand_valid,
                            long long cand_pc, int ctl_win, const svBitVecVal* valid, const svBitVecVal* tag,
                            const svBitVecVal* util, const svBitVecVal* miss, svBit cnt, long long pc,
                            svBit hold_valid, svBit hold_sent, int hold_idx, long long hold_pc, int win,
                            svBit clear)
{
    CritCycle& crit = state().crit;
    crit.cand_ready = cand_ready;
    crit.done_valid = done_valid;
    crit.done_pc    = uint64_t(done_pc);
    crit.done_ok    = done_ok;
    crit.cand_valid = cand_valid;
    crit.cand_pc    = uint64_t(cand_pc);
    crit.ctl_win    = unsigned(ctl_win);
    for (unsigned index = 0; index < CRIT_MAX; index++) {
        CritEntry& entry = crit.entry[index];
        entry.valid = bits(valid, index, 1);
        entry.tag   = unsigned(bits(tag, 12 * index, 12));
        entry.util  = unsigned(bits(util, 2 * index, 2));
        entry.miss  = unsigned(bits(miss, 4 * index, 4));
    }
    crit.cnt        = cnt;
    crit.pc         = uint64_t(pc);
    crit.hold.valid = hold_valid;
    crit.hold.sent  = hold_sent;
    crit.hold.index = unsigned(hold_idx);
    crit.hold.pc    = uint64_t(hold_pc);
    crit.win        = unsigned(win);
    crit.clear      = clear;
}

extern "C" void lv_tlm_thr_attach()
{
    state().thr_model.configure();
    std::printf("TLM attached, thr\n");
}

extern "C" void lv_tlm_thr(svBit new_valid, int new_entry, svBit inv_valid, int inv_entry, int ctl_epoch,
                           int ctl_shift, int ctl_period, int allow, int moves, const svBitVecVal* states,
                           const svBitVecVal* inv, svBit phase, int code, int inst, int pre, int ret,
                           svBit epoch_end, int cyc, int off, int on, int margin, svBit go, int pairs, svBit cmp,
                           svBit bad,
                           svBit good, svBit pair_reset)
{
    ThrCycle& thr  = state().thr;
    thr.new_valid  = new_valid;
    thr.new_entry  = unsigned(new_entry);
    thr.inv_valid  = inv_valid;
    thr.inv_entry  = unsigned(inv_entry);
    thr.ctl_epoch  = unsigned(ctl_epoch);
    thr.ctl_shift  = unsigned(ctl_shift);
    thr.ctl_period = unsigned(ctl_period);
    thr.allow      = uint32_t(allow);
    thr.moves      = unsigned(moves);
    thr.end        = epoch_end;
    ThrState& seen = thr.seen;
    for (unsigned entry = 0; entry < PRED_N; entry++) {
        seen.state[entry] = unsigned(bits(states, 3 * entry, 3));
        seen.inv[entry]   = unsigned(bits(inv, 4 * entry, 4));
    }
    seen.phase = phase;
    seen.code  = unsigned(code);
    seen.inst  = unsigned(inst);
    seen.pre   = unsigned(pre);
    seen.ret   = unsigned(ret);
    seen.cyc   = unsigned(cyc);
    seen.off   = unsigned(off);
    seen.on    = unsigned(on);
    seen.margin = unsigned(margin);
    seen.go    = go;
    seen.pairs = unsigned(pairs);
    seen.cmp   = cmp;
    seen.bad   = bad;
    seen.good  = good;
    seen.reset = pair_reset;
}

extern "C" void lv_tlm_pred_attach()
{
    state().pred_model.configure();
    std::printf("TLM attached, pred\n");
}

extern "C" void lv_tlm_pred(svBit wr_valid, long long wr_pc, int wr_type, svBit wr_backward, long long wr_target,
                            long long wr_reconv, int wr_size, svBit trn_valid, long long trn_pc, int trn_slot,
                            int trn_cond, int trn_taken, int trn_meta, svBit new_valid, int new_entry,
                            svBit inv_valid, int inv_entry, svBit flush_avoid, int write_mask, int learn_mask,
                            int lfsr, int repl, int tq_head, int r2_tq_new, long long r2_tq_idx)
{
    PredCycle& pred  = state().pred;
    pred.wr_valid    = wr_valid;
    pred.wr_pc       = uint64_t(wr_pc);
    pred.wr_type     = unsigned(wr_type);
    pred.wr_backward = wr_backward;
    pred.wr_target   = uint64_t(wr_target);
    pred.wr_reconv   = uint64_t(wr_reconv);
    pred.wr_size     = unsigned(wr_size);
    pred.trn_valid   = trn_valid;
    pred.trn_pc      = uint64_t(trn_pc);
    pred.trn_slot[0] = unsigned(trn_slot) & 0x1ff;
    pred.trn_slot[1] = (unsigned(trn_slot) >> 9) & 0x1ff;
    pred.trn_cond    = unsigned(trn_cond);
    pred.trn_taken   = unsigned(trn_taken);
    pred.trn_meta    = unsigned(trn_meta);
    pred.new_valid   = new_valid;
    pred.new_entry   = unsigned(new_entry);
    pred.inv_valid   = inv_valid;
    pred.inv_entry   = unsigned(inv_entry);
    pred.flush_avoid = flush_avoid;
    pred.write_mask  = uint32_t(write_mask);
    pred.learn_mask  = uint32_t(learn_mask);
    pred.lfsr        = unsigned(lfsr);
    pred.repl        = unsigned(repl);
    pred.tq_head     = unsigned(tq_head);
    pred.r2_tq_new   = unsigned(r2_tq_new);
    for (unsigned slot = 0; slot < DIS_N; slot++)
        pred.r2_tq_idx[slot] = unsigned(uint64_t(r2_tq_idx) >> (6 * slot)) & 63;
}

extern "C" void lv_tlm_pred_entry(int index, svBit valid, long long pc, long long target, long long reconv,
                                  int kind, svBit backward, int size, int conf)
{
    PredEntry& entry = state().pred.entry[index & 31];
    entry.valid      = valid;
    entry.pc         = uint64_t(pc);
    entry.target     = uint64_t(target);
    entry.reconv     = uint64_t(reconv);
    entry.type       = unsigned(kind);
    entry.backward   = backward;
    entry.size       = unsigned(size);
    entry.conf       = unsigned(conf);
}

extern "C" void lv_tlm_conv_attach()
{
    state().conv_model.configure();
    std::printf("TLM attached, conv\n");
}

extern "C" void lv_tlm_conv(svBit flush, int ctl_win, svBit cand_valid, long long cand_pc, svBit cand_ready,
                            int de_valid, svBit de_ready, const svBitVecVal* de_pc, int de_rvc,
                            const svBitVecVal* de_imm, int de_fu, const svBitVecVal* de_op, int de_cfi,
                            int de_pred_taken, const svBitVecVal* de_pred_target, int de_role, svBit done_valid,
                            long long done_pc, svBit done_ok, svBit wr_valid, long long wr_pc, int wr_type,
                            svBit wr_backward, long long wr_target, long long wr_reconv, int wr_size, int stage,
                            svBit watch, int pos, long long cand, long long target, long long reconv, int part,
                            int win, int life)
{
    ConvCycle& conv = state().conv;
    conv.flush      = flush;
    conv.ctl_win    = unsigned(ctl_win);
    conv.cand_valid = cand_valid;
    conv.cand_pc    = uint64_t(cand_pc);
    conv.cand_ready = cand_ready;
    conv.de_ready   = de_ready;
    for (unsigned index = 0; index < 6; index++) {
        DeSlot& slot     = conv.de[index];
        slot.valid       = (unsigned(de_valid) >> index) & 1;
        slot.pc          = bits(de_pc, 64 * index, 64);
        slot.rvc         = (unsigned(de_rvc) >> index) & 1;
        slot.imm         = uint32_t(bits(de_imm, 32 * index, 32));
        slot.fu          = (unsigned(de_fu) >> (4 * index)) & 15;
        slot.op          = unsigned(bits(de_op, 6 * index, 6));
        slot.cfi         = (unsigned(de_cfi) >> (3 * index)) & 7;
        slot.pred_taken  = (unsigned(de_pred_taken) >> index) & 1;
        slot.pred_target = bits(de_pred_target, 64 * index, 64);
        slot.role        = (unsigned(de_role) >> (2 * index)) & 3;
    }
    conv.done_valid  = done_valid;
    conv.done_pc     = uint64_t(done_pc);
    conv.done_ok     = done_ok;
    conv.wr_valid    = wr_valid;
    conv.wr_pc       = uint64_t(wr_pc);
    conv.wr_type     = unsigned(wr_type);
    conv.wr_backward = wr_backward;
    conv.wr_target   = uint64_t(wr_target);
    conv.wr_reconv   = uint64_t(wr_reconv);
    conv.wr_size     = unsigned(wr_size);
    ConvState& seen  = conv.seen;
    seen.stage  = unsigned(stage);
    seen.watch  = watch;
    seen.pos    = unsigned(pos);
    seen.cand   = uint64_t(cand);
    seen.target = uint64_t(target);
    seen.reconv = uint64_t(reconv);
    seen.part   = unsigned(part);
    seen.win    = unsigned(win);
    seen.life   = unsigned(life);
}

// Runs once per cycle after every bound module has sampled it
extern "C" void lv_tlm_step()
{
    State& model = state();
    if (!model.sampled)
        return;
    model.sampled     = false;
    model.ports.cycle = ++model.cycle;
    if (!model.ports.rst_n)
        model.ckpt = CkptTable();

    model.bpd_model.step(model.ports, model.bpd);
    model.conv_model.step(model.ports, model.conv);
    model.crit_model.step(model.ports, model.ckpt, model.ctl.fields(), model.crit);
    model.thr_model.step(model.ports, model.ctl.fields(), model.thr);
    model.pred_model.step(model.ports, model.ckpt, model.pred);

    // Checkpoint kinds and control fields are seen from the next cycle on
    model.ckpt.dispatch(model.ports);
    model.ctl.step(model.ports);
}
