// =============================================================================
// be_model.cpp : back-end model window, issue, resolution and retirement
// =============================================================================

#include "be_core.h"

#include <cinttypes>
#include <cstdio>

namespace lv {

namespace {

std::string hex(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%" PRIx64, value);
    return text;
}

unsigned insn_length(const DispatchSlot& slot) { return slot.rvc ? 2 : 4; }

} // namespace

// =============================================================================
// Construction and reset
// =============================================================================

BackEnd::Impl::Impl(Memory& memory, const BackEndConfig& config)
    : mem(memory), cfg(config), rng(config.seed), pace_rng(config.seed ^ 0x504143ull),
      rgn_rng(config.seed ^ 0x52474eull)
{
    reset(0);
}

void BackEnd::Impl::reset(uint64_t entry)
{
    rng.seed(cfg.seed);
    now = 0;

    rob.clear();
    next_seq          = 0;
    last_retire_cycle = 0;
    held_valid        = false;
    burst_left        = 0;
    burst_stall       = false;
    pace_rng.seed(cfg.seed ^ 0x504143ull);
    rgn_rng.seed(cfg.seed ^ 0x52474eull);
    rgn_burst_left    = 0;
    rgn_burst_stall   = false;
    rgn_taken         = false;
    for (Region& region : regions)
        region = Region();
    marking_tag       = -1;

    // Rename tables: logical i on physical i, 32 and up free
    for (unsigned cls = 0; cls < 2; cls++) {
        for (unsigned preg = 0; preg < 256; preg++) {
            prf[cls][preg]      = 0;
            ready_at[cls][preg] = 0;
            in_use[cls][preg]   = preg < 32;
        }
        for (unsigned preg = 0; preg < 256; preg++)
            fp_reset_value[preg] = preg < 32;
        for (unsigned lreg = 0; lreg < 32; lreg++) {
            spec_rat[cls][lreg]   = uint8_t(lreg);
            commit_rat[cls][lreg] = uint8_t(lreg);
        }
    }
    for (bool& busy : ckpt_busy)
        busy = false;
    free_list_reset();

    // State left by the reference simulator's boot ROM
    csr           = Csrs();
    csr.mstatus   = 2ull << 32 | 2ull << 34;
    csr.misa      = 0x800000000014112dull;
    if (cfg.pmp_regions > 0) {
        csr.pmpcfg[0]  = 0x1f;
        csr.pmpaddr[0] = 0x003fffffffffffffull;
    }
    clint         = Clint();
    priv          = PRIV_M;
    reservation_valid = false;

    if (cfg.boot_rom_regs) {
        prf[0][5]      = entry;
        prf[0][11]     = 0x1020;
        csr.minstret   = BOOT_ROM_INSNS;
        csr.mcycle     = BOOT_ROM_INSNS;
        slice_count    = BOOT_ROM_INSNS;
    } else {
        slice_count = 0;
    }
    interrupt_window = !cfg.boot_rom_regs;
    update_mip();

    htif_exit  = false;
    finished   = false;
    exit_value = 0;
    console.clear();

    commits.clear();
    error_list.clear();
    any_error = false;
    stat      = BackEndStats();

    // First cycle after reset: the start redirect
    resolution_out = ResolutionOut();
    retire_out = RetireOut();
    redirect_out = RedirectOut();
    redirect_out.valid  = true;
    redirect_out.kind   = BRK_TRAP;
    redirect_out.target = entry;
    redirect_out.priv   = PRIV_M;
    redirect_out.satp   = 0;
    expect_valid   = true;
    expect_pc      = entry;
    update_ready();
}

// =============================================================================
// Errors
// =============================================================================

void BackEnd::Impl::error(const std::string& text)
{
    any_error = true;
    if (error_list.size() < cfg.max_errors)
        error_list.push_back("cycle " + std::to_string(now) + ": " + text);
}

void BackEnd::Impl::error_at(const Uop& uop, const char* field, uint64_t expected, uint64_t seen)
{
    char text[256];
    std::snprintf(text, sizeof text, "pc 0x%" PRIx64 " insn 0x%08x: %s expected %s, seen %s",
                  uop.in.pc, uop.in.insn, field, hex(expected).c_str(), hex(seen).c_str());
    error(text);
}

// =============================================================================
// Dispatch
// =============================================================================

bool BackEnd::Impl::sample_dispatch(const DispatchGroup& group)
{
    bool flush_now = redirect_out.valid;
    for (const ResolutionSlot& res : resolution_out.slot)
        flush_now |= res.valid && (res.mispredict || res.diverged);

    // A waiting group must not change
    if (held_valid) {
        bool same = group.valid;
        for (unsigned i = 0; same && i < DISP_N; i++) {
            const DispatchSlot& a = group.slot[i];
            const DispatchSlot& b = held_group.slot[i];
            same = a.valid == b.valid &&
                   (!a.valid || (a.pc == b.pc && a.insn == b.insn && a.dst_preg == b.dst_preg &&
                                 a.src_preg[0] == b.src_preg[0] && a.src_preg[1] == b.src_preg[1] &&
                                 a.src_preg[2] == b.src_preg[2] && a.ckpt == b.ckpt &&
                                 a.ckpt_valid == b.ckpt_valid && a.fu == b.fu && a.op == b.op &&
                                 a.role == b.role && a.gtag == b.gtag && a.path == b.path));
        }
        if (!same)
            error("dispatch group changed while waiting for lv_dis_ready");
    }

    bool transfer = group.valid && ready_out && !flush_now;
    held_valid = group.valid && !transfer && !flush_now;
    if (held_valid)
        held_group = group;
    if (!transfer)
        return false;

    // Contiguous slots
    unsigned count = 0;
    while (count < DISP_N && group.slot[count].valid)
        count++;
    for (unsigned i = count; i < DISP_N; i++)
        if (group.slot[i].valid)
            error("lv_dis_slot_valid is not contiguous from slot 0");
    if (count == 0)
        error("lv_dis_valid with no valid slot");

    bool group_ckpt = false;
    for (unsigned i = 0; i < count; i++) {
        Uop uop;
        uop.seq            = next_seq++;
        uop.in             = group.slot[i];
        uop.dispatch_cycle = now;
        uop.earliest_issue = now + 1;
        if (cfg.issue_jitter_percent && rng() % 100 < cfg.issue_jitter_percent)
            uop.earliest_issue += 1 + rng() % 8;
        check_slot(group.slot[i], uop, group_ckpt);
        rob.push_back(uop);
        stat.dispatched++;
    }
    if (rob.size() > cfg.rob_size)
        error("more micro-ops than ROB entries after lv_dis_ready");
    return true;
}

void BackEnd::Impl::check_slot(const DispatchSlot& slot, Uop& uop, bool& group_ckpt)
{
    Decoded& dec = uop.dec;
    dec = decode(slot.insn);

    // Program order on the predicted path
    if (expect_valid && slot.pc != expect_pc)
        error_at(uop, "pc (predicted path)", expect_pc, slot.pc);
    if (slot.flt != FLT_NONE) {
        expect_valid = false;
    } else {
        expect_valid = true;
        expect_pc    = slot.pred_taken ? slot.pred_target : slot.pc + insn_length(slot);
    }

    // Faulting or undecodable instructions
    if (slot.fu == FU_EXC || slot.flt != FLT_NONE) {
        if (slot.fu != FU_EXC)
            error_at(uop, "fu of a faulting instruction", FU_EXC, slot.fu);
        if (slot.flt == FLT_NONE)
            error_at(uop, "flt of an FU_EXC micro-op", FLT_ILL, slot.flt);
        if (slot.flt == FLT_ILL && dec.legal && !dec.reserved_rm && !slot.rvc)
            error_at(uop, "flt of a legal instruction", FLT_NONE, slot.flt);
        if (slot.flt == FLT_ILL && !slot.rvc && slot.tval != slot.insn)
            error_at(uop, "tval of an illegal instruction", slot.insn, slot.tval);
        if (slot.op != 0 || slot.imm != 0 || slot.use_imm)
            error_at(uop, "op, imm and use_imm of an FU_EXC micro-op", 0, 1);
        if (slot.src_valid[0] || slot.src_valid[1] || slot.src_valid[2] || slot.dst_valid)
            error_at(uop, "operands of an FU_EXC micro-op", 0, 1);
        if (slot.cfi != CFI_NONE)
            error_at(uop, "cfi of an FU_EXC micro-op", CFI_NONE, slot.cfi);
        dec.legal = false;
    } else if (!dec.legal || dec.reserved_rm) {
        error_at(uop, "fu of an illegal instruction", FU_EXC, slot.fu);
        dec.legal = false;
    } else {
        // Unit, operation and immediate
        if (slot.fu != dec.fu)
            error_at(uop, "fu", dec.fu, slot.fu);
        if (slot.op != dec.op)
            error_at(uop, "op", dec.op, slot.op);
        if (slot.imm != dec.imm)
            error_at(uop, "imm", dec.imm, slot.imm);
        if (slot.use_imm != (dec.use_imm != 0))
            error_at(uop, "use_imm", unsigned(dec.use_imm), slot.use_imm);
        if (slot.cfi != dec.cfi)
            error_at(uop, "cfi", dec.cfi, slot.cfi);
        if (slot.ckpt_valid != dec.ckpt)
            error_at(uop, "ckpt_valid", dec.ckpt, slot.ckpt_valid);
        if (slot.cfi == CFI_NONE && slot.pred_taken)
            error_at(uop, "pred_taken of a non-branch", 0, 1);
    }

    // Sources against the shadow rename table
    for (unsigned i = 0; i < 3; i++) {
        const Operand& want = dec.src[i];
        char field[32];
        if (!dec.legal) {
            continue;
        } else if (!want.valid) {
            std::snprintf(field, sizeof field, "src%u_valid", i + 1);
            if (slot.src_valid[i])
                error_at(uop, field, 0, 1);
        } else if (!slot.src_valid[i]) {
            std::snprintf(field, sizeof field, "src%u_valid", i + 1);
            error_at(uop, field, 1, 0);
        } else {
            std::snprintf(field, sizeof field, "src%u_class", i + 1);
            if (slot.src_class[i] != want.fp)
                error_at(uop, field, want.fp, slot.src_class[i]);
            std::snprintf(field, sizeof field, "src%u_preg (x%s%u)", i + 1,
                          want.fp ? "f" : "", want.lreg);
            unsigned expected = spec_rat[want.fp][want.lreg];
            if (slot.src_preg[i] != expected)
                error_at(uop, field, expected, slot.src_preg[i]);
        }
    }

    // Destination and free-list conservation
    if (dec.legal) {
        if (slot.dst_valid != dec.dst.valid)
            error_at(uop, "dst_valid", dec.dst.valid, slot.dst_valid);
        if (slot.dst_valid && dec.dst.valid) {
            if (slot.dst_class != dec.dst.fp)
                error_at(uop, "dst_class", dec.dst.fp, slot.dst_class);
            if (slot.dst_lreg != dec.dst.lreg)
                error_at(uop, "dst_lreg", dec.dst.lreg, slot.dst_lreg);
        }
    }
    if (slot.dst_valid) {
        unsigned cls   = slot.dst_class;
        unsigned limit = cls ? PREG_FP_N : PREG_INT_N;
        if (!cls && slot.dst_lreg == 0)
            error_at(uop, "dst_valid for x0", 0, 1);
        if (slot.dst_preg >= limit)
            error_at(uop, "dst_preg in range", limit - 1, slot.dst_preg);
        if (slot.dst_old != spec_rat[cls][slot.dst_lreg])
            error_at(uop, "dst_old", spec_rat[cls][slot.dst_lreg], slot.dst_old);
        if (in_use[cls][slot.dst_preg])
            error_at(uop, "dst_preg is free", 0, slot.dst_preg);
        free_list_pop(uop, cls, slot.dst_preg);
        in_use[cls][slot.dst_preg]      = true;
        ready_at[cls][slot.dst_preg]    = UINT64_MAX;
        spec_rat[cls][slot.dst_lreg]    = slot.dst_preg;
    }

    // Checkpoints
    if (slot.ckpt_valid) {
        if (group_ckpt)
            error_at(uop, "checkpoints in one group", 1, 2);
        group_ckpt = true;
        if (slot.ckpt >= CKPT_N || ckpt_busy[slot.ckpt]) {
            error_at(uop, "ckpt not held by an unresolved micro-op", 0, slot.ckpt);
        } else {
            ckpt_busy[slot.ckpt]    = true;
            ckpt_head[slot.ckpt][0] = free_list[0].head;
            ckpt_head[slot.ckpt][1] = free_list[1].head;
        }
    }
    region_dispatch(slot, uop);

    // Classes of work
    uop.is_cf     = dec.legal && dec.fu == FU_BRU;
    uop.is_load   = dec.legal && dec.fu == FU_LD;
    uop.is_store  = dec.legal && dec.fu == FU_ST;
    uop.head_only = !dec.legal || dec.fu == FU_CSR || dec.fu == FU_SYS || dec.fu == FU_AMO;
}

// =============================================================================
// Issue and execution
// =============================================================================

bool BackEnd::Impl::sources_ready(const Uop& uop) const
{
    for (unsigned i = 0; i < 3; i++)
        if (uop.in.src_valid[i] && ready_at[uop.in.src_class[i]][uop.in.src_preg[i]] > now)
            return false;
    return true;
}

// Memory and FP micro-ops wait for older serializing work and, for loads, for
// every older store to know its address and data.
bool BackEnd::Impl::older_blocks(size_t index) const
{
    const Uop& uop = rob[index];
    bool memory    = uop.is_load || uop.is_store;
    bool fp        = uop.dec.fu == FU_FPU || uop.dec.fu == FU_FMA || uop.dec.fu == FU_FDIV;
    if (!memory && !fp)
        return false;
    for (size_t i = 0; i < index; i++) {
        const Uop& older = rob[i];
        if (older.head_only)
            return true;
        if (uop.is_load && older.is_store && older.state == Uop::WAITING)
            return true;
    }
    return false;
}

void BackEnd::Impl::issue()
{
    unsigned issued = 0;
    for (size_t i = 0; i < rob.size() && issued < cfg.issue_width; i++) {
        Uop& uop = rob[i];
        if (uop.state != Uop::WAITING || uop.earliest_issue > now || region_hold(uop))
            continue;

        // A false-path micro-op needs only its old mapping
        if (false_path_of(uop)) {
            if (uop.in.dst_valid && ready_at[uop.in.dst_class][uop.in.dst_old] > now)
                continue;
            execute_false_path(uop);
            issued++;
            continue;
        }

        if (uop.head_only || !sources_ready(uop) || older_blocks(i))
            continue;
        execute(uop, i);
        issued++;
    }
}

// =============================================================================
// Predicated regions
// =============================================================================

// The guard tag is an extra source of body and jumper micro-ops, and the
// region status one of the guard
bool BackEnd::Impl::region_hold(const Uop& uop) const
{
    const Region& region = regions[uop.in.gtag % GTAG_N];
    if (uop.in.role == ROLE_GUARD)
        return !region.status;
    if (uop.in.role == ROLE_BODY || uop.in.role == ROLE_JUMPER)
        return !region.resolved || region.resolved_cycle > now;
    return false;
}

bool BackEnd::Impl::false_path_of(const Uop& uop) const
{
    if (uop.in.role != ROLE_BODY && uop.in.role != ROLE_JUMPER)
        return false;
    const Region& region = regions[uop.in.gtag % GTAG_N];
    return region.resolved && uop.in.path != region.direction;
}

void BackEnd::Impl::region_error(const Uop& uop, const char* text)
{
    char line[200];
    std::snprintf(line, sizeof line, "pc 0x%" PRIx64 " insn 0x%08x: %s (guard tag %u)",
                  uop.in.pc, uop.in.insn, text, unsigned(uop.in.gtag));
    error(line);
}

void BackEnd::Impl::check_issue(const Uop& uop)
{
    const Region& region = regions[uop.in.gtag % GTAG_N];
    if (uop.in.role == ROLE_GUARD && !region.status)
        region_error(uop, "guard issued before its region status");
    if ((uop.in.role == ROLE_BODY || uop.in.role == ROLE_JUMPER) &&
        (!region.resolved || region.resolved_cycle > now))
        region_error(uop, "body micro-op issued before its guard resolved");
}

void BackEnd::Impl::execute_false_path(Uop& uop)
{
    check_issue(uop);
    uop.false_path = true;
    uop.head_only  = false;
    uop.exc        = false;
    uop.state      = Uop::DONE;
    uop.done_cycle = now + cfg.alu_latency;

    // A checkpoint resolves as fetched, so nothing is flushed
    uop.taken      = uop.in.pred_taken;
    uop.target     = uop.in.pred_target;
    uop.mispredict = false;

    if (uop.in.dst_valid) {
        unsigned cls  = uop.in.dst_class;
        bool     keep = fp_reset_value[uop.in.dst_old];
        write_preg(cls, uop.in.dst_preg, prf[cls][uop.in.dst_old], uop.done_cycle);
        if (cls)
            fp_reset_value[uop.in.dst_preg] = keep;
    }
}

void BackEnd::Impl::region_dispatch(const DispatchSlot& slot, Uop& uop)
{
    if (slot.role == ROLE_NONE || slot.role == ROLE_GUARD)
        region_end(slot.pc, true);
    if (slot.role == ROLE_NONE)
        return;
    if (slot.gtag >= GTAG_N) {
        error_at(uop, "gtag in range", GTAG_N - 1, slot.gtag);
        return;
    }
    Region&  region = regions[slot.gtag];
    uint64_t fall   = slot.pc + insn_length(slot);

    if (slot.role == ROLE_GUARD) {
        if (region.live)
            region_error(uop, "guard given a tag whose previous region is in flight");
        if (!slot.ckpt_valid || slot.cfi != CFI_BR)
            region_error(uop, "guard is not a conditional branch with a checkpoint");
        region               = Region();
        region.guard         = true;
        region.guard_seq     = uop.seq;
        region.live          = 1;
        region.size          = 1;
        region.guard_taken   = slot.pc + int64_t(int32_t(slot.imm));
        region.guard_fall    = fall;
        region.guard_pred    = slot.pred_taken;
        region.guard_pred_pc = slot.pred_target;
        marking_tag          = int(slot.gtag);
        stat.guards++;
        stat.guard_regions[slot.pc]++;
        return;
    }

    if (!region.guard || region.guard_flushed)
        region_error(uop, "body micro-op without a live guard");
    region.live++;

    // A region is one run of micro-ops right after its guard
    if (marking_tag != int(slot.gtag)) {
        region_error(uop, "body micro-op outside the run that follows its guard");
        return;
    }
    if (++region.size > RGN_UOP_MAX)
        error_at(uop, "micro-ops of a region at most LV_RGN_UOP_MAX", RGN_UOP_MAX, region.size);
    if (slot.ckpt_valid && ++region.branches > RGN_BR_MAX)
        error_at(uop, "body micro-ops with a checkpoint at most LV_RGN_BR_MAX", RGN_BR_MAX,
                 region.branches);

    // The first path runs up to the first jumper, the other path after it
    if (!region.any_body) {
        region.any_body   = true;
        region.first_path = slot.path;
    }
    bool path = region.jumper_seen ? !region.first_path : region.first_path;
    if (slot.path != path)
        error_at(uop, "path (first path up to the jumper, the other after it)", path, slot.path);

    // Rules whose failure only a diverged status may follow
    if (slot.role == ROLE_JUMPER) {
        uint64_t other = region.first_path ? region.guard_fall : region.guard_taken;
        if (region.jumper_seen)
            region.broken = region.broken.empty() ? "second jumper" : region.broken;
        else if (slot.cfi != CFI_BR && slot.cfi != CFI_JAL)
            region.broken = region.broken.empty() ? "jumper not a direct jump or branch"
                                                  : region.broken;
        else if (!slot.pred_taken || slot.pred_target != other)
            region.broken = region.broken.empty() ? "jumper not predicted to the other path"
                                                  : region.broken;
        if (!region.jumper_seen)
            region.jumper_target = slot.pc + int64_t(int32_t(slot.imm));
        region.jumper_seen = true;
    }
}

// The run of the open region ends at the first micro-op outside it, or
// unseen at a flush
void BackEnd::Impl::region_end(uint64_t pc, bool seen)
{
    if (marking_tag < 0)
        return;
    unsigned tag = unsigned(marking_tag);
    marking_tag  = -1;
    if (!seen)
        return;
    regions[tag].end_seen = true;
    regions[tag].end_pc   = pc;
    region_verdict(tag);
}

// A closed region keeps the marking rules and ends at its reconvergence PC
void BackEnd::Impl::region_verdict(unsigned tag)
{
    Region& region = regions[tag];
    if (!region.status || region.diverged || region.guard_flushed || !region.any_body)
        return;

    char text[160];
    if (!region.rules_checked) {
        region.rules_checked = true;
        std::string broken = region.broken;
        if (broken.empty() && region.guard_pred != region.first_path)
            broken = "guard direction differs from the first path";
        if (broken.empty() && region.guard_pred && region.guard_pred_pc != region.guard_taken)
            broken = "guard predicted taken off its target";
        if (!broken.empty()) {
            std::snprintf(text, sizeof text, "closed region of guard tag %u: %s", tag,
                          broken.c_str());
            error(text);
        }
    }

    if (region.end_seen && !region.end_checked) {
        region.end_checked = true;
        uint64_t reconv = region.jumper_seen ? region.jumper_target
                          : region.first_path ? region.guard_fall
                                              : region.guard_taken;
        if (region.end_pc != reconv) {
            std::snprintf(text, sizeof text,
                          "closed region of guard tag %u ends at 0x%" PRIx64
                          ", reconvergence 0x%" PRIx64,
                          tag, region.end_pc, reconv);
            error(text);
        }
    }
}

// A retired or flushed micro-op of a region gives up its share of the tag
void BackEnd::Impl::region_drop(const Uop& uop)
{
    if (uop.in.role == ROLE_NONE || uop.in.gtag >= GTAG_N)
        return;
    Region& region = regions[uop.in.gtag];
    if (region.live)
        region.live--;
}

void BackEnd::Impl::take_region_status()
{
    if (!rgn_taken)
        return;
    rgn_taken = false;
    Region& region = regions[rgn_tag % GTAG_N];
    if (!region.guard || region.guard_flushed || region.status) {
        error("region status for guard tag " + std::to_string(rgn_tag) +
              " with no guard waiting for it");
        return;
    }
    region.status   = true;
    region.diverged = rgn_diverged;
    region_verdict(rgn_tag % GTAG_N);
    if (!region.guard_flushed) {
        unsigned behind = 0;
        for (size_t i = rob.size(); i > 0 && rob[i - 1].seq > region.guard_seq; i--)
            behind++;
        if (behind > stat.largest_region_held)
            stat.largest_region_held = behind;
    }
}

// A scheduled latency applies from the load's own place in the retirement
// order, estimated as the retired count plus the micro-ops older than it in
// the window. Loads that run ahead of retirement would otherwise carry the
// old latency past the step.
unsigned BackEnd::Impl::long_load_latency(size_t index) const
{
    unsigned latency = cfg.long_load_latency;
    for (const BackEndConfig::LatencyStep& step : cfg.long_load_schedule)
        if (stat.retired + index >= step.retired)
            latency = step.latency;
    return latency;
}

void BackEnd::Impl::execute(Uop& uop, size_t index)
{
    check_issue(uop);
    if (uop.in.role == ROLE_JUMPER && uop.dec.cfi != CFI_BR && uop.dec.cfi != CFI_JAL)
        region_error(uop, "true-path jumper is not a direct jump or conditional branch");

    unsigned latency = cfg.alu_latency;
    switch (uop.dec.fu) {
    case FU_BRU:  exec_branch(uop);          latency = cfg.branch_latency; break;
    case FU_MUL:  exec_int(uop);             latency = cfg.mul_latency;    break;
    case FU_DIV:  exec_int(uop);             latency = cfg.div_latency;    break;
    case FU_ST:   exec_store(uop);           latency = cfg.store_latency;  break;
    case FU_FPU:  exec_fp(uop);              latency = cfg.fpu_latency;    break;
    case FU_FMA:  exec_fp(uop);              latency = cfg.fma_latency;    break;
    case FU_FDIV: exec_fp(uop);              latency = cfg.fdiv_latency;   break;
    case FU_LD:
        exec_load(uop, index);
        latency = cfg.load_latency;
        if (cfg.long_load_size && uop.paddr - cfg.long_load_base < cfg.long_load_size)
            latency = long_load_latency(index);
        break;
    default:      exec_int(uop);             break;
    }
    if (latency == 0)
        latency = 1;

    uop.state      = uop.head_only ? Uop::WAITING : Uop::DONE;
    uop.done_cycle = now + latency;
    if (uop.in.dst_valid && !uop.head_only && !uop.exc)
        write_preg(uop.in.dst_class, uop.in.dst_preg, uop.value, now + latency);
}

// =============================================================================
// Resolution
// =============================================================================

// Executed micro-ops with a checkpoint resolve oldest first, two a cycle. In
// the random order one or two of them are picked at random and sent in
// window order.
void BackEnd::Impl::resolve()
{
    bool   random = cfg.resolve_order == ResolveOrder::RANDOM;
    size_t picks[RES_N];
    size_t count  = 0;
    std::vector<size_t> ready;
    for (size_t i = 0; i < rob.size(); i++) {
        const Uop& uop = rob[i];
        if (!uop.in.ckpt_valid || uop.resolved || uop.state != Uop::DONE || uop.done_cycle > now)
            continue;
        if (random) {
            ready.push_back(i);
            continue;
        }
        picks[count++] = i;
        if (count == RES_N)
            break;
    }

    if (random) {
        size_t want = 1 + size_t(pace_rng() % RES_N);
        while (ready.size() > want)
            ready.erase(ready.begin() + std::ptrdiff_t(pace_rng() % ready.size()));
        for (size_t index : ready)
            picks[count++] = index;
    }

    // The older pick goes in slot 0. A flush by it removes the younger one.
    unsigned slot = 0;
    for (size_t k = 0; k < count; k++) {
        bool passed = false;
        for (size_t i = 0; i < picks[k] && !passed; i++)
            passed = rob[i].in.ckpt_valid && !rob[i].resolved;
        stat.resolved_past_older += passed;
        if (resolve_one(picks[k], resolution_out.slot[slot++]))
            break;
    }
    stat.resolve_cycles[slot]++;
}

// Returns true when the resolution flushes the younger micro-ops
bool BackEnd::Impl::resolve_one(size_t index, ResolutionSlot& res)
{
    Uop&     uop     = rob[index];
    uint64_t fall    = uop.in.pc + insn_length(uop.in);
    uint64_t next_pc = uop.taken ? uop.target : fall;

    res.valid      = true;
    res.ckpt       = uop.in.ckpt;
    res.tq_idx     = uop.in.tq_idx;
    res.taken      = uop.taken;
    res.target     = next_pc;
    res.mispredict = uop.mispredict;
    res.diverged   = false;
    res.oldq       = index < cfg.rob_size / 4;

    uop.resolved        = true;
    uop.resolved_cycle  = now + 1;
    ckpt_busy[uop.in.ckpt] = false;
    stat.resolutions++;

    // A guard never mispredicts, and flushes only when diverged
    bool flush = uop.mispredict;
    if (uop.in.role == ROLE_GUARD) {
        Region& region        = regions[uop.in.gtag % GTAG_N];
        region.resolved       = true;
        region.resolved_cycle = now + 1;
        region.direction      = uop.taken;
        res.mispredict        = false;
        res.diverged          = region.diverged;
        flush                 = region.diverged;
        if (flush)
            stat.diverged++;
    } else if (flush) {
        stat.mispredicts++;
    }
    if (!flush)
        return false;

    uop.flushed_younger = true;
    flush_after(index);
    for (unsigned cls = 0; cls < 2; cls++)
        free_list[cls].head = ckpt_head[uop.in.ckpt][cls];
    expect_valid = true;
    expect_pc    = next_pc;
    return true;
}

void BackEnd::Impl::flush_after(size_t index)
{
    region_end(0, false);
    while (rob.size() > index + 1) {
        Uop& uop = rob.back();
        if (uop.in.dst_valid)
            in_use[uop.in.dst_class][uop.in.dst_preg] = false;
        if (uop.in.ckpt_valid && !uop.resolved && uop.in.ckpt < CKPT_N)
            ckpt_busy[uop.in.ckpt] = false;
        region_drop(uop);
        if (uop.in.role == ROLE_GUARD)
            regions[uop.in.gtag % GTAG_N].guard_flushed = true;
        rob.pop_back();
        stat.squashed++;
    }
    rebuild_rat();
}

void BackEnd::Impl::flush_all()
{
    region_end(0, false);
    while (!rob.empty()) {
        Uop& uop = rob.back();
        if (uop.in.dst_valid)
            in_use[uop.in.dst_class][uop.in.dst_preg] = false;
        region_drop(uop);
        if (uop.in.role == ROLE_GUARD)
            regions[uop.in.gtag % GTAG_N].guard_flushed = true;
        rob.pop_back();
        stat.squashed++;
    }
    for (bool& busy : ckpt_busy)
        busy = false;
    rebuild_rat();

    // Rename restarts from its committed heads
    for (FreeList& list : free_list)
        list.head = list.tail - list.entry.size();
}

// =============================================================================
// Free lists
// =============================================================================

// Registers 32 and up in increasing order, every one free
void BackEnd::Impl::free_list_reset()
{
    for (unsigned cls = 0; cls < 2; cls++) {
        FreeList& list = free_list[cls];
        unsigned  size = (cls ? PREG_FP_N : PREG_INT_N) - 32;
        list.entry.resize(size);
        for (unsigned i = 0; i < size; i++)
            list.entry[i] = uint8_t(32 + i);
        list.head = 0;
        list.tail = size;
    }
}

// A new destination is the register at the head of its class list
void BackEnd::Impl::free_list_pop(const Uop& uop, unsigned cls, unsigned preg)
{
    FreeList& list = free_list[cls];
    if (list.head == list.tail) {
        error_at(uop, cls ? "dst_preg from an empty FP free list" :
                            "dst_preg from an empty integer free list", 0, preg);
        return;
    }
    unsigned expected = list.entry[list.head % list.entry.size()];
    if (preg != expected)
        error_at(uop, cls ? "dst_preg (head of the FP free list)" :
                            "dst_preg (head of the integer free list)", expected, preg);
    list.head++;
}

void BackEnd::Impl::free_list_push(const Uop& uop, unsigned cls, unsigned preg)
{
    FreeList& list = free_list[cls];
    if (list.tail - list.head >= list.entry.size()) {
        error_at(uop, "free list holds no more than its entries (dst_old)", 0, preg);
        return;
    }
    list.entry[list.tail % list.entry.size()] = uint8_t(preg);
    list.tail++;
}

void BackEnd::Impl::rebuild_rat()
{
    for (unsigned cls = 0; cls < 2; cls++)
        for (unsigned lreg = 0; lreg < 32; lreg++)
            spec_rat[cls][lreg] = commit_rat[cls][lreg];
    for (const Uop& uop : rob)
        if (uop.in.dst_valid)
            spec_rat[uop.in.dst_class][uop.in.dst_lreg] = uop.in.dst_preg;
}

void BackEnd::Impl::send_redirect(uint8_t kind, uint64_t target)
{
    redirect_out.valid  = true;
    redirect_out.kind   = kind;
    redirect_out.target = target;
    redirect_out.priv   = uint8_t(priv);
    redirect_out.satp   = csr.satp;
    if (kind == BRK_SFENCE) {
        redirect_out.sf_vaddr_valid = fence_fields.sf_vaddr_valid;
        redirect_out.sf_vaddr       = fence_fields.sf_vaddr;
        redirect_out.sf_asid_valid  = fence_fields.sf_asid_valid;
        redirect_out.sf_asid        = fence_fields.sf_asid;
    }
    stat.redirects++;
    flush_all();
    expect_valid = true;
    expect_pc    = target;
}

// =============================================================================
// Interrupt timing and HTIF
// =============================================================================

bool BackEnd::Impl::interrupt_pending(uint64_t& cause) const
{
    uint64_t pending   = csr.mip & csr.mie;
    uint64_t m_pending = pending & ~csr.mideleg;
    uint64_t s_pending = pending & csr.mideleg;
    bool     m_enabled = priv < PRIV_M || (csr.mstatus & MSTATUS_MIE);
    bool     s_enabled = priv < PRIV_S || (priv == PRIV_S && (csr.mstatus & MSTATUS_SIE));

    uint64_t chosen = 0;
    if (m_enabled && m_pending)
        chosen = m_pending;
    else if (s_enabled && s_pending)
        chosen = s_pending;
    if (!chosen)
        return false;

    static const unsigned order[6] = {11, 3, 7, 9, 1, 5};
    for (unsigned number : order) {
        if (chosen >> number & 1) {
            cause = INTERRUPT_BIT | number;
            return true;
        }
    }
    return false;
}

// End of one slice of the reference simulator: the timer advances, HTIF is
// polled and interrupts are sampled before the next instruction.
bool BackEnd::Impl::end_slice()
{
    clint.mtime += SLICE_RTC;
    update_mip();
    bool touched = htif_poll();
    reservation_valid = false;
    slice_count       = 0;
    interrupt_window  = true;
    return touched;
}

// The reference simulator parks the hart in WFI until an enabled interrupt is
// pending, whatever the global enables, and lets whole slices pass meanwhile.
bool BackEnd::Impl::wait_for_interrupt()
{
    uint64_t slices  = 0;
    bool     touched = false;
    while (!(csr.mip & csr.mie) && !finished) {
        bool timer_can_wake = (csr.mie & MIP_MTIP) && clint.mtimecmp != UINT64_MAX;
        if (!timer_can_wake || ++slices > 100000000) {
            error("WFI with no interrupt that can wake the hart");
            break;
        }
        touched |= end_slice();
    }
    return touched;
}

void BackEnd::Impl::write_preg(unsigned cls, unsigned preg, uint64_t value, uint64_t ready)
{
    prf[cls][preg]      = value;
    ready_at[cls][preg] = ready;
    if (cls)
        fp_reset_value[preg] = false;
}

// Returns true when memory was written, which stale younger loads must see
bool BackEnd::Impl::htif_poll()
{
    if (!cfg.tohost)
        return false;
    uint64_t command = mem.read(cfg.tohost, 8);
    if (!command)
        return false;
    mem.write(cfg.tohost, 0, 8);

    unsigned device  = unsigned(command >> 56);
    unsigned kind    = unsigned(command >> 48 & 0xff);
    uint64_t payload = command << 16 >> 16;
    uint64_t reply   = 0;
    bool     answer  = false;

    if (device == 0 && (payload & 1)) {
        htif_exit  = true;
        finished   = true;
        exit_value = int(payload >> 1);
    } else if (device == 0) {
        uint64_t args[4];
        for (unsigned i = 0; i < 4; i++)
            args[i] = mem.read(payload + 8 * i, 8);
        if (args[0] == 64) {
            std::string text(size_t(args[3]), '\0');
            mem.read_bytes(args[2], &text[0], text.size());
            console += text;
            if (cfg.htif_stdout)
                std::fwrite(text.data(), 1, text.size(), stdout);
            mem.write(payload, args[3], 8);
        } else if (args[0] == 93) {
            finished   = true;
            exit_value = int(args[1]);
        } else {
            mem.write(payload, uint64_t(-38), 8);
        }
        reply  = 1;
        answer = true;
    } else if (device == 1 && kind == 1) {
        char character = char(payload & 0xff);
        console += character;
        if (cfg.htif_stdout)
            std::fputc(character, stdout);
    }

    if (answer && cfg.fromhost && mem.read(cfg.fromhost, 8) == 0)
        mem.write(cfg.fromhost, reply, 8);
    return true;
}

// =============================================================================
// Retirement and back-end redirects
// =============================================================================

void BackEnd::Impl::retire_one(Uop& uop, unsigned slot)
{
    RetireSlot& ret = retire_out.slot[slot];
    ret.valid      = true;
    ret.tq_valid   = uop.in.tq_valid;
    ret.tq_idx     = uop.in.tq_idx;
    ret.blk_end    = uop.in.blk_end || uop.flushed_younger;
    ret.pc         = uop.in.pc;
    ret.rvc        = uop.in.rvc;
    ret.cfi        = uop.in.cfi;
    ret.br_slot    = uop.in.br_slot;
    ret.taken      = uop.is_cf && uop.taken && !uop.false_path;
    ret.target     = ret.taken ? uop.target : 0;
    ret.dst_valid  = uop.in.dst_valid;
    ret.dst_class  = uop.in.dst_class;
    ret.dst_lreg   = uop.in.dst_lreg;
    ret.dst_preg   = uop.in.dst_preg;
    ret.dst_old    = uop.in.dst_old;
    ret.false_path = uop.false_path;
    ret.role       = uop.in.role;
    region_drop(uop);

    if (uop.in.dst_valid) {
        unsigned cls = uop.in.dst_class;
        if (commit_rat[cls][uop.in.dst_lreg] != uop.in.dst_old)
            error_at(uop, "dst_old against the retirement table",
                     commit_rat[cls][uop.in.dst_lreg], uop.in.dst_old);
        commit_rat[cls][uop.in.dst_lreg] = uop.in.dst_preg;
        in_use[cls][uop.in.dst_old]      = false;
        free_list_push(uop, cls, uop.in.dst_old);
    }

    last_retire_cycle = now;
    if (uop.false_path) {
        stat.false_path_retired++;
        return;
    }
    if (uop.in.role == ROLE_BODY || uop.in.role == ROLE_JUMPER)
        stat.true_body_retired++;

    next_commit_pc = ret.taken ? ret.target : uop.in.pc + insn_length(uop.in);
    if (!(csr.mcountinhibit & 4))
        csr.minstret++;
    if (!(csr.mcountinhibit & 1))
        csr.mcycle++;
    stat.retired++;
}

// One step of the stepped reference simulator that retires nothing
void BackEnd::Impl::count_step()
{
    if (++slice_count >= SLICE_INSNS)
        end_slice();
}

// Micro-ops the back end may retire in this cycle
unsigned BackEnd::Impl::retire_limit()
{
    unsigned limit = RET_N;
    if (cfg.retire_rate == RetireRate::RANDOM)
        limit = now % 10 == 9 ? 0 : 1 + unsigned(pace_rng() % RET_N);
    stat.retire_idle_cycles += limit == 0;
    stat.retire_limit_sum += limit;
    return limit;
}

void BackEnd::Impl::retire_and_redirect(bool& redirected)
{
    redirected = false;
    unsigned slot  = 0;
    unsigned limit = retire_limit();

    while (slot < limit && !rob.empty() && !finished) {
        Uop& uop = rob.front();

        // A false-path micro-op is no instruction boundary and retires
        // without a record once its move is done
        if ((uop.in.role == ROLE_BODY || uop.in.role == ROLE_JUMPER) &&
            !regions[uop.in.gtag % GTAG_N].resolved)
            region_error(uop, "body micro-op at the head before its guard resolved");
        if (false_path_of(uop)) {
            if (uop.state != Uop::DONE || uop.done_cycle > now ||
                (uop.in.ckpt_valid && !(uop.resolved && uop.resolved_cycle <= now)))
                break;
            retire_one(uop, slot++);
            rob.pop_front();
            continue;
        }

        // Interrupts are sampled where the reference simulator samples them,
        // which includes just before every CSR instruction.
        if (cfg.spike_stepped || (uop.dec.legal && uop.dec.fu == FU_CSR))
            interrupt_window = true;
        uint64_t cause = 0;
        if (interrupt_window && interrupt_pending(cause)) {
            uint64_t target = 0;
            take_trap(cause, 0, uop.in.pc, target);
            stat.interrupts++;
            if (uop.in.role != ROLE_NONE)
                stat.region_interrupts++;
            if (cfg.spike_stepped)
                count_step();
            else
                end_slice();
            send_redirect(BRK_TRAP, target);
            redirected = true;
            return;
        }

        // Head-only work runs once its operands are ready, the rest once done
        bool ready = uop.head_only
                         ? uop.earliest_issue <= now && sources_ready(uop) && !region_hold(uop)
                         : uop.state == Uop::DONE && uop.done_cycle <= now &&
                               (!uop.in.ckpt_valid || (uop.resolved && uop.resolved_cycle <= now));
        if (!ready)
            break;

        if (uop.head_only)
            check_issue(uop);

        CommitRecord record;
        uint8_t      kind   = 0xff;
        uint64_t     target = 0;
        if (!complete(uop, record, kind, target)) {
            stat.traps++;
            if (cfg.spike_stepped)
                count_step();
            else
                end_slice();
            send_redirect(BRK_TRAP, target);
            redirected = true;
            return;
        }

        interrupt_window = false;
        retire_one(uop, slot++);
        record.cycle = now + 1;
        commits.push_back(record);

        bool serializing = uop.dec.fu == FU_CSR ||
                           (uop.dec.fu == FU_SYS && (uop.dec.op == OP_MRET || uop.dec.op == OP_SRET));
        bool wfi = uop.dec.fu == FU_SYS && uop.dec.op == OP_WFI;
        rob.pop_front();

        if (serializing)
            interrupt_window = true;
        bool touched = false;
        if (++slice_count >= SLICE_INSNS || wfi)
            touched = end_slice();
        if (wfi)
            touched |= wait_for_interrupt();

        if (kind != 0xff) {
            send_redirect(kind, target);
            redirected = true;
            return;
        }

        // HTIF wrote memory behind the window, so younger work starts again
        if (touched && !finished) {
            send_redirect(BRK_FLUSH, next_commit_pc);
            redirected = true;
            return;
        }
    }

    // A head that never becomes ready means a lost producer
    if (!rob.empty() && now - last_retire_cycle > 20000 && now - rob.front().dispatch_cycle > 20000) {
        const Uop& head = rob.front();
        error_at(head, "head micro-op retires (stuck since dispatch cycle)", 0, head.dispatch_cycle);
        last_retire_cycle = now;
    }
}

// =============================================================================
// Clock
// =============================================================================

bool BackEnd::Impl::draw_ready(Backpressure mode, unsigned percent, unsigned length, unsigned hold,
                               std::mt19937_64& source, unsigned& left, bool& stall)
{
    switch (mode) {
    case Backpressure::NONE:
        return true;
    case Backpressure::RANDOM:
        return source() % 100 >= percent;
    case Backpressure::BURSTY:
        if (left == 0) {
            stall = source() % 100 < percent;
            left  = 1 + unsigned(source() % (length ? length : 1));
        }
        left--;
        return !stall;
    case Backpressure::HOLD:
        if (left == 0) {
            stall = !stall;
            left  = stall ? (hold ? hold : 1) : 1 + unsigned(source() % 8);
        }
        left--;
        return !stall;
    }
    return true;
}

void BackEnd::Impl::update_ready()
{
    bool room  = rob.size() + DISP_N <= cfg.rob_size;
    bool allow = draw_ready(cfg.backpressure, cfg.stall_percent, cfg.burst_length, 0, rng,
                            burst_left, burst_stall);
    ready_out = room && allow && !finished;

    rgn_ready_out = !finished && draw_ready(cfg.rgn_backpressure, cfg.rgn_stall_percent,
                                            cfg.rgn_burst_length, cfg.rgn_hold_cycles, rgn_rng,
                                            rgn_burst_left, rgn_burst_stall);
}

void BackEnd::Impl::tick()
{
    stat.cycles++;
    if (!ready_out)
        stat.stall_cycles++;
    if (!rgn_ready_out)
        stat.rgn_stall_cycles++;
    take_region_status();

    resolution_out = ResolutionOut();
    retire_out = RetireOut();
    redirect_out = RedirectOut();

    issue();

    bool redirected = false;
    retire_and_redirect(redirected);
    if (!redirected)
        resolve();

    update_ready();
    now++;
}

// =============================================================================
// Public interface
// =============================================================================

BackEnd::BackEnd(Memory& memory, const BackEndConfig& config)
    : impl(std::make_unique<Impl>(memory, config))
{
}

BackEnd::~BackEnd() = default;

void BackEnd::reset(uint64_t entry) { impl->reset(entry); }

void BackEnd::set_initial_reg(char kind, unsigned index, uint64_t value)
{
    if (index >= 32 || (kind == 'x' && index == 0))
        return;
    unsigned preg = impl->commit_rat[kind == 'f'][index];
    impl->prf[kind == 'f'][preg] = value;
    if (kind == 'f')
        impl->fp_reset_value[preg] = false;
}

bool                 BackEnd::dis_ready() const  { return impl->ready_out; }
bool                 BackEnd::rgn_ready() const  { return impl->rgn_ready_out; }
const ResolutionOut& BackEnd::resolution() const { return impl->resolution_out; }
const RetireOut&     BackEnd::retirement() const { return impl->retire_out; }
const RedirectOut&   BackEnd::redirect() const   { return impl->redirect_out; }

bool BackEnd::sample_dispatch(const DispatchGroup& group) { return impl->sample_dispatch(group); }

// No status transfers in a cycle with a flush on the back end's ports
void BackEnd::sample_region(bool valid, unsigned gtag, bool diverged)
{
    bool flush_now = impl->redirect_out.valid;
    for (const ResolutionSlot& res : impl->resolution_out.slot)
        flush_now |= res.valid && (res.mispredict || res.diverged);
    impl->rgn_taken    = valid && impl->rgn_ready_out && !flush_now;
    impl->rgn_tag      = gtag;
    impl->rgn_diverged = diverged;
}

void BackEnd::tick() { impl->tick(); }

bool BackEnd::commit_available() const { return !impl->commits.empty(); }

CommitRecord BackEnd::pop_commit()
{
    CommitRecord record = impl->commits.front();
    impl->commits.pop_front();
    return record;
}

bool BackEnd::done() const       { return impl->finished; }
int  BackEnd::exit_code() const  { return impl->exit_value; }
bool BackEnd::failed() const     { return impl->any_error; }

const std::vector<std::string>& BackEnd::errors() const { return impl->error_list; }

uint64_t BackEnd::cycle() const { return impl->now; }

uint64_t BackEnd::arch_reg(char kind, unsigned index) const
{
    if (index >= 32)
        return 0;
    unsigned cls = kind == 'f';
    return impl->prf[cls][impl->commit_rat[cls][index]];
}

uint64_t BackEnd::csr(unsigned address) const
{
    uint64_t value = 0;
    impl->csr_read(address, value, false);
    return value;
}

unsigned            BackEnd::priv() const  { return impl->priv; }
const BackEndStats& BackEnd::stats() const { return impl->stat; }

BackEndOccupancy BackEnd::occupancy() const
{
    BackEndOccupancy seen;
    seen.window = unsigned(impl->rob.size());
    for (bool busy : impl->ckpt_busy)
        seen.checkpoints += busy;
    seen.int_free = unsigned(impl->free_list[0].tail - impl->free_list[0].head);
    seen.fp_free  = unsigned(impl->free_list[1].tail - impl->free_list[1].head);
    return seen;
}

// =============================================================================
// Commit record text
// =============================================================================

std::string CommitRecord::str() const
{
    char text[96];
    std::string line;

    std::snprintf(text, sizeof text, "core   0: %u 0x%016" PRIx64 " (0x%0*x)", unsigned(priv), pc,
                  rvc ? 4 : 8, insn);
    line = text;

    for (const RegWrite& reg : regs) {
        if (reg.kind == 'c') {
            std::snprintf(text, sizeof text, " c%u_%s 0x%016" PRIx64, unsigned(reg.index),
                          csr_name(reg.index), reg.value);
        } else {
            char name[8];
            std::snprintf(name, sizeof name, "%c%u", reg.kind, unsigned(reg.index));
            std::snprintf(text, sizeof text, " %-3s 0x%016" PRIx64, name, reg.value);
        }
        line += text;
    }

    for (const MemAccess& access : mems) {
        if (access.write)
            std::snprintf(text, sizeof text, " mem 0x%016" PRIx64 " 0x%0*" PRIx64, access.addr,
                          int(access.size * 2), access.value);
        else
            std::snprintf(text, sizeof text, " mem 0x%016" PRIx64, access.addr);
        line += text;
    }
    return line;
}

} // namespace lv
