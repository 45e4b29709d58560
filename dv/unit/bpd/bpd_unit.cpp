// =============================================================================
// bpd_unit.cpp : predictor model behind the lv_bpd unit testbench
// =============================================================================

#include <cstdio>

#include "svdpi.h"
#include "tlm_bpd.h"
#include "tlm_core.h"

using namespace lv::tlm;

namespace {

struct Bench {
    uint64_t  cycle   = 0;
    bool      sampled = false;
    PortCycle ports;
    BpdCycle  bpd;
    BpdModel  model;
};

Bench& bench()
{
    static Bench value;
    return value;
}

uint64_t bits(const svBitVecVal* vector, unsigned low, unsigned width)
{
    return field(reinterpret_cast<const uint32_t*>(vector), low, width);
}

} // namespace

// Ports only, so the model checks the tables through the p2 meta-data
extern "C" void lv_bpd_unit_attach(int tage_num)
{
    BpdConfig config;
    config.tage_num = unsigned(tage_num);
    config.observe  = false;
    bench().model.configure(config);
}

// One retirement slot of the block that ends, and the flush of the cycle
extern "C" void lv_bpd_unit_ports(svBit rst_n, svBit resolve_flush, svBit backend_flush, int ret_count,
                                  long long ret_pc, svBit ret_tq_valid, int ret_tq, int ret_cond, int ret_taken)
{
    PortCycle& ports = bench().ports;
    ports        = PortCycle();
    ports.rst_n  = rst_n;
    ports.res[0].valid      = resolve_flush;
    ports.res[0].mispredict = resolve_flush;
    ports.bred_valid        = backend_flush;
    for (int slot = 0; slot < ret_count && slot < int(RET_N); slot++) {
        RetSlot& ret   = ports.ret[slot];
        ret.valid      = true;
        ret.tq_valid   = ret_tq_valid;
        ret.tq_idx     = unsigned(ret_tq);
        ret.pc         = uint64_t(ret_pc) + 4 * unsigned(slot);
        ret.blk_end    = slot == ret_count - 1;
        ret.cfi        = (ret_cond >> slot) & 1 ? CFI_BR : CFI_NONE;
        ret.br_slot    = (ret_cond >> slot) & 1 ? unsigned(slot) : 3;
        ret.taken      = (ret_taken >> slot) & 1;
    }
}

extern "C" void lv_bpd_unit_bpd(svBit p0_valid, long long p0_pc, int taken_p1, int taken_p2,
                                const svBitVecVal* meta_p2, const svBitVecVal* hist_p2, svBit steal,
                                svBit upd_valid, svBit upd_ready, long long upd_pc, const svBitVecVal* upd_meta,
                                int upd_cond, int upd_taken, svBit upd_lost)
{
    Bench&    state = bench();
    BpdCycle& bpd   = state.bpd;
    bpd.p0_valid = p0_valid;
    bpd.p0_pc    = uint64_t(p0_pc);
    bpd.taken_p1 = unsigned(taken_p1) & 3;
    bpd.taken_p2 = unsigned(taken_p2) & 3;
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
    state.sampled = true;
}

extern "C" void lv_bpd_unit_step()
{
    Bench& state = bench();
    if (!state.sampled)
        return;
    state.sampled     = false;
    state.ports.cycle = ++state.cycle;
    state.model.step(state.ports, state.bpd);
}

extern "C" int lv_bpd_unit_failed()
{
    return verdict().failed;
}

// Counts of the model and the first mismatch
extern "C" void lv_bpd_unit_report()
{
    std::string line = "TLM bpd";
    for (const auto& item : bench().model.counts())
        line += ", " + item.first + " " + std::to_string(item.second);
    std::printf("%s\n", line.c_str());
    if (verdict().failed)
        std::printf("TLM mismatches %llu, first: %s\n", static_cast<unsigned long long>(verdict().total),
                    verdict().first.c_str());
}

extern "C" long long lv_bpd_unit_count(const char* name)
{
    return static_cast<long long>(bench().model.counted(name));
}
