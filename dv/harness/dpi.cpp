// =============================================================================
// dpi.cpp : DPI entry points of the top-level testbench
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "svdpi.h"

#include "be_decode.h"
#include "be_model.h"
#include "cover_monitor.h"
#include "csr_model.h"
#include "elf.h"
#include "l2_model.h"
#include "mem.h"
#include "perf_monitor.h"
#include "ptw_model.h"
#include "spike_log.h"
#include "../tlm/tlm.h"

namespace {

using namespace lv;

// =============================================================================
// Plusargs
// =============================================================================

struct Option {
    const char* name;
    const char* value;
};

// Every plusarg the testbench reads, with its default
const Option OPTION_TABLE[] = {
    {"test",                 "unnamed"},
    {"elf",                  ""},
    {"spike_log",            ""},
    {"seed",                 "1"},
    {"max_cycles",           "2000000"},
    {"hang_cycles",          "20000"},
    {"reset_cycles",         "5"},
    {"reset_at",             "0"},
    {"reset_length",         "3"},
    {"reset_event",          ""},
    {"reset_event_n",        "1"},
    {"ram_base",             "0x80000000"},
    {"ram_size",             "0x10000000"},
    {"l2_latency",           "12"},
    {"l2_jitter",            "0"},
    {"l2_backpressure",      "0"},
    {"l2_in_order",          "0"},
    {"ptw_latency",          "4"},
    {"ptw_backpressure",     "0"},
    {"be_stall_mode",        "none"},
    {"be_stall_percent",     "30"},
    {"be_issue_jitter",      "0"},
    {"be_res_mode",          "oldest"},
    {"be_ret_mode",          "full"},
    {"be_rgn_mode",          "none"},
    {"be_rgn_percent",       "30"},
    {"be_rgn_hold",          "400"},
    {"slow_base",            "0x8F000000"},
    {"slow_size",            "0x01000000"},
    {"slow_latency",         "100"},
    {"slow_schedule",        ""},
    {"spike_stepped",        "0"},
    {"csr_rate",             "1"},
    {"csr_sweep",            "0"},
    {"csr_ctl_writes",       "0"},
    {"ctl_pred_en",          ""},
    {"ctl_body_max",         ""},
    {"ctl_learn_win",        ""},
    {"ctl_crit_win",         ""},
    {"ctl_epoch_len",        ""},
    {"ctl_thr_shift",        ""},
    {"ctl_thr_period",       ""},
    {"ctl_uopc_en",          ""},
    {"spike_csr",            "1"},
    {"spike_mem",            "1"},
    {"perf_warmup",          "0"},
    {"perf_end",             "0"},
    {"max_redirect_latency", "9"},
    {"min_dispatch_bw",      "-1"},
    {"max_taken_bubbles",    "-1"},
    {"perf2_warmup",         "0"},
    {"perf2_end",            "0"},
    {"max_taken_bubbles2",   "-1"},
    {"max_ras_mispredicts",  "-1"},
    {"max_cond_mpki",        "-1"},
    {"max_pd_straddle",      "-1"},
    {"trace_start",          "0"},
    {"trace_end",            "0"},
    {"guard_syms",           ""},
    {nullptr,                nullptr},
};

std::map<std::string, std::string> options;

std::string option(const std::string& name)
{
    const auto found = options.find(name);
    if (found != options.end())
        return found->second;
    for (const Option* entry = OPTION_TABLE; entry->name; entry++)
        if (name == entry->name)
            return entry->value;
    return "";
}

uint64_t option_number(const std::string& name)
{
    return std::strtoull(option(name).c_str(), nullptr, 0);
}

double option_real(const std::string& name)
{
    return std::strtod(option(name).c_str(), nullptr);
}

// Slow-load schedule: retired:latency pairs, comma-separated, rising counts
bool parse_schedule(const std::string& text, std::vector<BackEndConfig::LatencyStep>& steps)
{
    steps.clear();
    size_t start = 0;
    while (start < text.size()) {
        size_t end = text.find(',', start);
        if (end == std::string::npos)
            end = text.size();
        const std::string item  = text.substr(start, end - start);
        const size_t      colon = item.find(':');
        if (colon == std::string::npos || colon == 0 || colon + 1 == item.size())
            return false;
        char* rest = nullptr;
        BackEndConfig::LatencyStep step;
        step.retired = std::strtoull(item.substr(0, colon).c_str(), &rest, 0);
        if (*rest)
            return false;
        step.latency = unsigned(std::strtoul(item.substr(colon + 1).c_str(), &rest, 0));
        if (*rest)
            return false;
        if (!steps.empty() && step.retired <= steps.back().retired)
            return false;
        steps.push_back(step);
        start = end + 1;
    }
    return true;
}

// =============================================================================
// Harness state
// =============================================================================

enum Status { RUNNING = 0, PASSED = 1, FAILED = 2 };

struct Harness {
    Memory                        memory;
    ElfImage                      image;
    SpikeLog                      spike;
    std::unique_ptr<SpikeCompare> compare;
    std::unique_ptr<BackEnd>      backend;
    std::unique_ptr<L2Model>      l2;
    std::unique_ptr<PtwModel>     ptw;
    std::unique_ptr<PerfMonitor>  perf;
    CoverMonitor                  cover;
    CsrRequester                  csr;

    // Block outputs of the cycle that ends
    DispatchGroup group;
    bool          rgn_valid    = false;
    unsigned      rgn_gtag     = 0;
    bool          rgn_diverged = false;
    AxiMasterOut  axi;
    PtwRequest    ptw_request;
    bool          csr_req_ready  = false;
    bool          csr_resp_valid = false;
    bool          csr_resp_err   = false;
    uint64_t      csr_resp_rdata = 0;

    // Control-flow type of each checkpoint at its dispatch transfer, and the
    // class of the misprediction counted in the cycle before
    uint8_t       ckpt_cfi[16] = {};
    CsrMispredict mis_late     = CsrMispredict::NONE;

    // Reset and progress
    bool     rst_sampled    = false;
    bool     in_reset       = true;
    uint64_t cycle          = 0;
    uint64_t reset_at       = 0;
    uint64_t reset_cycles   = 0;
    uint64_t reset_length   = 0;
    std::string reset_event;
    uint64_t reset_event_n  = 0;
    uint64_t reset_events   = 0;
    uint64_t resets_done    = 0;
    uint64_t max_cycles     = 0;
    uint64_t hang_cycles    = 0;
    uint64_t last_retire    = 0;
    uint64_t retired        = 0;
    uint64_t trace_start    = 0;
    uint64_t trace_end      = 0;

    Status      status = RUNNING;
    std::string message;
};

std::unique_ptr<Harness> harness;
bool                     gate_level = false;

Status fail(const std::string& reason)
{
    if (harness->status == RUNNING) {
        harness->status  = FAILED;
        harness->message = reason;
    }
    return harness->status;
}

// Reason up to its first line break, details printed above it
std::string first_line(const std::string& text)
{
    const size_t end = text.find('\n');
    if (end != std::string::npos)
        std::printf("%s\n", text.c_str());
    return text.substr(0, end);
}

bool load_program(std::string& error)
{
    Harness& h = *harness;
    h.memory.clear();
    return load_elf(option("elf"), h.memory, h.image, error);
}

void print_summary()
{
    Harness& h = *harness;
    for (const auto& line : h.perf->report())
        std::printf("%s\n", line.c_str());
    std::printf("%s\n", h.cover.report().c_str());
    std::printf("%s\n", h.csr.report().c_str());
    for (const auto& line : tlm::report())
        std::printf("%s\n", line.c_str());
    const L2Stats&  l2  = h.l2->stats();
    const PtwStats& ptw = h.ptw->stats();
    std::printf("STATS cycles=%llu retired=%llu resets=%llu l2_bursts=%llu l2_errors=%llu "
                "l2_reordered=%llu l2_interleaved=%llu walks=%llu walk_faults=%llu\n",
                static_cast<unsigned long long>(h.cycle), static_cast<unsigned long long>(h.retired),
                static_cast<unsigned long long>(h.resets_done), static_cast<unsigned long long>(l2.bursts),
                static_cast<unsigned long long>(l2.errors), static_cast<unsigned long long>(l2.reordered),
                static_cast<unsigned long long>(l2.interleaved), static_cast<unsigned long long>(ptw.walks),
                static_cast<unsigned long long>(ptw.page_faults + ptw.access_faults));
    const BackEndStats& be = h.backend->stats();
    std::printf("REGIONS guards=%llu diverged=%llu false_path=%llu true_body=%llu interrupts=%llu "
                "held=%u rgn_stall_cycles=%llu\n",
                static_cast<unsigned long long>(be.guards),
                static_cast<unsigned long long>(be.diverged),
                static_cast<unsigned long long>(be.false_path_retired),
                static_cast<unsigned long long>(be.true_body_retired),
                static_cast<unsigned long long>(be.region_interrupts), be.largest_region_held,
                static_cast<unsigned long long>(be.rgn_stall_cycles));
    std::printf("BACKEND res_mode=%s ret_mode=%s res_cycles=%llu/%llu/%llu past_older=%llu "
                "retire_limit=%.3f retire_idle=%llu insns_per_cycle=%.3f ready_low=%llu\n",
                option("be_res_mode").c_str(), option("be_ret_mode").c_str(),
                static_cast<unsigned long long>(be.resolve_cycles[0]),
                static_cast<unsigned long long>(be.resolve_cycles[1]),
                static_cast<unsigned long long>(be.resolve_cycles[2]),
                static_cast<unsigned long long>(be.resolved_past_older),
                be.cycles ? double(be.retire_limit_sum) / double(be.cycles) : 0.0,
                static_cast<unsigned long long>(be.retire_idle_cycles),
                be.cycles ? double(be.retired) / double(be.cycles) : 0.0,
                static_cast<unsigned long long>(be.stall_cycles));
}

// Each guard named by a symbol in guard_syms must have opened a region
bool check_guards(std::string& reason)
{
    const Harness& h    = *harness;
    std::string    list = option("guard_syms");
    std::string    first;
    size_t         from = 0;
    while (from < list.size()) {
        size_t end = list.find(',', from);
        if (end == std::string::npos)
            end = list.size();
        const std::string name = list.substr(from, end - from);
        from                   = end + 1;
        if (!h.image.has_symbol(name)) {
            reason = "guard symbol " + name + " not in the program";
            return false;
        }
        const uint64_t pc    = h.image.symbol(name);
        const auto&    seen  = h.backend->stats().guard_regions;
        const auto     found = seen.find(pc);
        const uint64_t count = found == seen.end() ? 0 : found->second;
        std::printf("GUARD %s pc=0x%llx regions=%llu\n", name.c_str(), static_cast<unsigned long long>(pc),
                    static_cast<unsigned long long>(count));
        if (count == 0 && first.empty())
            first = "guard " + name + " opened no region";
    }
    reason = first;
    return first.empty();
}

// One line of port activity, printed before the back end takes the cycle
void print_trace(const PortCycle& port)
{
    const Harness&         h    = *harness;
    const BackEndOccupancy seen = h.backend->occupancy();
    std::string            text;
    char                   field[96];

    std::snprintf(field, sizeof field, "TRACE %llu win=%u ckpt=%u free=%u/%u",
                  static_cast<unsigned long long>(h.cycle), seen.window, seen.checkpoints,
                  seen.int_free, seen.fp_free);
    text += field;
    if (h.group.valid) {
        unsigned count = 0;
        for (unsigned index = 0; index < DISP_N; index++)
            count += h.group.slot[index].valid;
        std::snprintf(field, sizeof field, " dis=%llx+%u%s",
                      static_cast<unsigned long long>(h.group.slot[0].pc), count,
                      port.dis_ready ? "" : "(held)");
        text += field;
        for (unsigned index = 0; index < DISP_N; index++) {
            const DispatchSlot& slot = h.group.slot[index];
            if (!slot.valid || !slot.ckpt_valid)
                continue;
            std::snprintf(field, sizeof field, " c%u@%llx%s", slot.ckpt,
                          static_cast<unsigned long long>(slot.pc), slot.pred_taken ? "T" : "N");
            text += field;
            if (slot.tq_valid)
                std::snprintf(field, sizeof field, "q%u", slot.tq_idx);
            else
                std::snprintf(field, sizeof field, "q-");
            text += field;
        }
    } else if (!port.dis_ready) {
        text += " not-ready";
    }
    for (unsigned index = 0; index < RES_N; index++) {
        const ResolutionSlot& slot = port.resolution->slot[index];
        if (!slot.valid)
            continue;
        std::snprintf(field, sizeof field, " res%u=c%u%s>%llx", index, slot.ckpt,
                      slot.mispredict ? "!" : slot.diverged ? "~" : "",
                      static_cast<unsigned long long>(slot.target));
        text += field;
    }
    if (port.redirect->valid) {
        std::snprintf(field, sizeof field, " bred%u>%llx", port.redirect->kind,
                      static_cast<unsigned long long>(port.redirect->target));
        text += field;
    }
    if (port.retired) {
        std::snprintf(field, sizeof field, " ret=%u", port.retired);
        text += field;
    }
    if (port.ar_fired) {
        std::snprintf(field, sizeof field, " ar=%llx", static_cast<unsigned long long>(port.ar_addr));
        text += field;
    }
    if (port.r_fired) {
        std::snprintf(field, sizeof field, " r=%llx", static_cast<unsigned long long>(port.r_addr));
        text += field;
    }
    if (port.ptw_request) {
        std::snprintf(field, sizeof field, " walk=%llx",
                      static_cast<unsigned long long>(h.ptw_request.vaddr));
        text += field;
    }
    if (port.walk_done)
        text += " pte";
    std::printf("%s\n", text.c_str());
}

uint64_t slice(const svBitVecVal* vector, unsigned low, unsigned width)
{
    uint64_t value = 0;
    for (unsigned index = 0; index < width; index++) {
        const unsigned position = low + index;
        value |= uint64_t((vector[position / 32] >> (position % 32)) & 1) << index;
    }
    return value;
}

} // namespace

// =============================================================================
// Control-register port
// =============================================================================

CsrPort csr_port()
{
    const Harness& h = *harness;
    CsrPort port;
    port.req_ready  = h.csr_req_ready;
    port.resp_valid = h.csr_resp_valid;
    port.resp_err   = h.csr_resp_err;
    port.resp_rdata = h.csr_resp_rdata;
    return port;
}

constexpr unsigned STALL_PREG_FREE = 24;

// The top level holds the micro-op cache events at zero while the unit is out
// of the build, so their counters change only by writes
void csr_uc_events(CsrEvents& seen)
{
    seen.uc_known = true;
}

// Misprediction class of a checkpoint's control-flow type. Returns and swaps
// take their target from the return stack.
CsrMispredict mispredict_class(uint8_t cfi)
{
    switch (cfi) {
    case CFI_BR:    return CsrMispredict::COND;
    case CFI_JALR:
    case CFI_ICALL: return CsrMispredict::IND;
    case CFI_RET:
    case CFI_SWAP:  return CsrMispredict::RET;
    default:        return CsrMispredict::NONE;
    }
}

// Counted events that the ports show in this cycle
CsrEvents csr_events(const PortCycle& port, bool walk_request)
{
    Harness&             h      = *harness;
    const RetireOut&     retire = h.backend->retirement();
    const ResolutionOut& res    = *port.resolution;
    CsrEvents            seen;

    // Dispatch and region statuses transfer only outside a flush
    const bool flush0   = res.slot[0].valid && (res.slot[0].mispredict || res.slot[0].diverged);
    const bool flush1   = res.slot[1].valid && (res.slot[1].mispredict || res.slot[1].diverged);
    const bool flush    = flush0 || flush1;
    const bool quiet    = !port.redirect->valid && !flush;
    const bool transfer = h.group.valid && port.dis_ready && quiet;
    const bool rgn_go   = h.rgn_valid && h.backend->rgn_ready() && quiet;
    for (unsigned index = 0; index < DISP_N; index++)
        seen.dispatched += transfer && h.group.slot[index].valid;
    for (unsigned index = 0; index < RET_N; index++)
        seen.false_path += retire.slot[index].valid && retire.slot[index].false_path;
    seen.retired   = port.retired;
    seen.rdr_be    = port.redirect->valid;
    seen.rdr_res   = !port.redirect->valid && flush;
    seen.flush     = port.redirect->valid || flush;
    seen.ic_miss   = port.ar_fired;
    seen.itlb_miss = walk_request;
    seen.stall_be  = h.group.valid && !port.dis_ready;
    seen.rgn_close = rgn_go && !h.rgn_diverged;
    seen.rgn_div   = rgn_go && h.rgn_diverged;
    seen.dropped_groups   = h.group.valid && port.dis_ready && !quiet;
    seen.dropped_statuses = h.rgn_valid && h.backend->rgn_ready() && !quiet;
    csr_uc_events(seen);

    // A misprediction counts when it takes effect, classed a cycle later by
    // its checkpoint's type, so the counter takes it with the next cycle
    seen.mis_cond = h.mis_late == CsrMispredict::COND;
    seen.mis_ind  = h.mis_late == CsrMispredict::IND;
    seen.mis_ret  = h.mis_late == CsrMispredict::RET;
    h.mis_late    = CsrMispredict::NONE;
    int counted   = -1;
    if (!port.redirect->valid && res.slot[0].valid && res.slot[0].mispredict)
        counted = 0;
    else if (!port.redirect->valid && !flush0 && res.slot[1].valid && res.slot[1].mispredict)
        counted = 1;
    if (counted >= 0) {
        const uint8_t cfi     = h.ckpt_cfi[res.slot[counted].ckpt & 15];
        h.mis_late            = mispredict_class(cfi);
        seen.swap_mispredicts = cfi == CFI_SWAP;
    }
    for (unsigned index = 0; index < DISP_N; index++) {
        const DispatchSlot& slot = h.group.slot[index];
        if (transfer && slot.valid && slot.ckpt_valid)
            h.ckpt_cfi[slot.ckpt & 15] = slot.cfi;
    }

    // r2 stalls on registers only with fewer free than its group's
    // destinations (six), and its count can trail the back end's by the group
    // in the dispatch register, a group in transfer and a cycle of
    // retirement pushes, six each
    const BackEndOccupancy occupancy = h.backend->occupancy();
    seen.stall_preg_possible = occupancy.int_free < STALL_PREG_FREE || occupancy.fp_free < STALL_PREG_FREE;

    // The model stepped the previous cycle at its falling edge
    const int avoided      = tlm::flush_avoid_last();
    seen.flush_avoid_known = avoided >= 0;
    seen.flush_avoid_late  = avoided > 0;
    return seen;
}

// Set-up writes from the +ctl_ plusargs, in register order
std::vector<std::pair<uint16_t, uint64_t>> csr_setup_writes()
{
    static const char* const NAMES[csr_map::CTL_N] = {
        "ctl_pred_en", "ctl_body_max", "ctl_learn_win", "ctl_crit_win",
        "ctl_epoch_len", "ctl_thr_shift", "ctl_thr_period", "ctl_uopc_en",
    };
    std::vector<std::pair<uint16_t, uint64_t>> writes;
    for (unsigned address = 0; address < csr_map::CTL_N; address++)
        if (!option(NAMES[address]).empty())
            writes.push_back({uint16_t(address), option_number(NAMES[address])});
    return writes;
}

// =============================================================================
// Set-up
// =============================================================================

extern "C" const char* lv_dpi_option_name(int index)
{
    const int count = int(sizeof OPTION_TABLE / sizeof OPTION_TABLE[0]) - 1;
    return index >= 0 && index < count ? OPTION_TABLE[index].name : "";
}

extern "C" void lv_dpi_option(const char* name, const char* value)
{
    options[name] = value;
}

// Set only by the testbench of a netlist build (LV_GATE_LEVEL), never by a plusarg
extern "C" void lv_dpi_gate_level()
{
    gate_level = true;
}

extern "C" int lv_dpi_start()
{
    harness.reset(new Harness());
    Harness& h = *harness;

    h.memory.add_region(option_number("ram_base"), option_number("ram_size"));
    std::string error;
    if (option("elf").empty())
        return fail("no program given (+elf=)");
    if (!load_program(error))
        return fail(error);
    if (!h.image.has_symbol("tohost"))
        return fail("program has no tohost symbol");

    // Spike comparison, which only +spike_log=none turns off
    if (option("spike_log").empty())
        return fail("no Spike log given (+spike_log=, or none)");
    if (option("spike_log") != "none") {
        if (!h.spike.load(option("spike_log"), h.image.entry, error))
            return fail(error);
        CompareOptions compare_options;
        compare_options.csr = option_number("spike_csr") != 0;
        compare_options.mem = option_number("spike_mem") != 0;
        h.compare.reset(new SpikeCompare(h.spike, h.image.symbol("tohost"), compare_options));
        if (h.compare->end_index() < 0)
            return fail("Spike log has no store to tohost");
    }

    const uint64_t seed = option_number("seed");

    L2Config l2_config;
    l2_config.latency = unsigned(option_number("l2_latency"));
    l2_config.jitter  = unsigned(option_number("l2_jitter"));
    l2_config.reorder = option_number("l2_in_order") == 0;
    l2_config.interleave = l2_config.reorder;
    l2_config.seed    = seed;
    if (option_number("l2_backpressure")) {
        l2_config.arready_percent = 70;
        l2_config.rgap_percent    = 20;
        if (!l2_config.jitter)
            l2_config.jitter = l2_config.latency;
    }
    h.l2.reset(new L2Model(h.memory, l2_config));

    PtwConfig ptw_config;
    ptw_config.latency_per_level = unsigned(option_number("ptw_latency"));
    ptw_config.seed              = seed;
    if (option_number("ptw_backpressure")) {
        ptw_config.ready_percent = 60;
        ptw_config.jitter        = 8;
    }
    h.ptw.reset(new PtwModel(h.memory, ptw_config));

    BackEndConfig be_config;
    const std::string stall = option("be_stall_mode");
    if (stall == "none" || stall == "0")
        be_config.backpressure = Backpressure::NONE;
    else if (stall == "random" || stall == "1")
        be_config.backpressure = Backpressure::RANDOM;
    else if (stall == "bursty" || stall == "2")
        be_config.backpressure = Backpressure::BURSTY;
    else
        return fail("unknown +be_stall_mode=" + stall + " (none, random or bursty)");
    const std::string rgn_mode = option("be_rgn_mode");
    if (rgn_mode == "none")
        be_config.rgn_backpressure = Backpressure::NONE;
    else if (rgn_mode == "random")
        be_config.rgn_backpressure = Backpressure::RANDOM;
    else if (rgn_mode == "bursty")
        be_config.rgn_backpressure = Backpressure::BURSTY;
    else if (rgn_mode == "hold")
        be_config.rgn_backpressure = Backpressure::HOLD;
    else
        return fail("unknown +be_rgn_mode=" + rgn_mode + " (none, random, bursty or hold)");
    const std::string res_mode = option("be_res_mode");
    if (res_mode == "oldest")
        be_config.resolve_order = ResolveOrder::OLDEST;
    else if (res_mode == "random")
        be_config.resolve_order = ResolveOrder::RANDOM;
    else
        return fail("unknown +be_res_mode=" + res_mode + " (oldest or random)");
    const std::string ret_mode = option("be_ret_mode");
    if (ret_mode == "full")
        be_config.retire_rate = RetireRate::FULL;
    else if (ret_mode == "random")
        be_config.retire_rate = RetireRate::RANDOM;
    else
        return fail("unknown +be_ret_mode=" + ret_mode + " (full or random)");
    be_config.rgn_stall_percent    = unsigned(option_number("be_rgn_percent"));
    be_config.rgn_hold_cycles      = unsigned(option_number("be_rgn_hold"));
    be_config.spike_stepped        = option_number("spike_stepped") != 0;
    be_config.stall_percent        = unsigned(option_number("be_stall_percent"));
    be_config.issue_jitter_percent = unsigned(option_number("be_issue_jitter"));
    be_config.long_load_base       = option_number("slow_base");
    be_config.long_load_size       = option_number("slow_size");
    be_config.long_load_latency    = unsigned(option_number("slow_latency"));
    if (!parse_schedule(option("slow_schedule"), be_config.long_load_schedule))
        return fail("+slow_schedule=" + option("slow_schedule") +
                    " is not a list of retired:latency pairs in rising order");
    be_config.seed                 = seed;
    be_config.tohost               = h.image.symbol("tohost");
    be_config.fromhost             = h.image.symbol("fromhost");
    h.backend.reset(new BackEnd(h.memory, be_config));

    PerfLimits limits;
    limits.redirect_bound     = unsigned(option_number("max_redirect_latency"));
    limits.redirect_bound_one = limits.redirect_bound ? limits.redirect_bound - 1 : 0;
    limits.warmup_retired     = option_number("perf_warmup");
    limits.end_retired        = option_number("perf_end");
    if (!limits.end_retired && h.compare)
        limits.end_retired = uint64_t(h.compare->end_index()) + 1;
    limits.min_dispatch_bw    = option_real("min_dispatch_bw");
    limits.max_taken_bubbles  = option_real("max_taken_bubbles");
    limits.second_warmup      = option_number("perf2_warmup");
    limits.second_end         = option_number("perf2_end");
    limits.max_taken_bubbles_2 = option_real("max_taken_bubbles2");
    limits.max_ras_mispredicts = long(option_real("max_ras_mispredicts"));
    limits.max_cond_mpki      = option_real("max_cond_mpki");
    limits.max_pd_straddle    = long(option_real("max_pd_straddle"));
    h.perf.reset(new PerfMonitor(limits));

    h.csr.rate       = unsigned(option_number("csr_rate"));
    h.csr.sweep      = option_number("csr_sweep") != 0;
    h.csr.ctl_writes = option_number("csr_ctl_writes") != 0;
    h.csr.setup(csr_setup_writes());
    h.csr.seed(seed);

    h.reset_cycles = option_number("reset_cycles");
    h.reset_at     = option_number("reset_at");
    h.reset_length = option_number("reset_length");
    h.reset_event  = option("reset_event");
    h.reset_event_n = option_number("reset_event_n");
    h.max_cycles   = option_number("max_cycles");
    h.hang_cycles  = option_number("hang_cycles");
    h.trace_start  = option_number("trace_start");
    h.trace_end    = option_number("trace_end");
    if (h.reset_cycles == 0)
        h.reset_cycles = 1;
    if (h.reset_length == 0)
        h.reset_length = 1;

    std::printf("TEST %s elf=%s entry=0x%llx tohost=0x%llx spike_entries=%zu seed=%llu\n",
                option("test").c_str(), option("elf").c_str(),
                static_cast<unsigned long long>(h.image.entry),
                static_cast<unsigned long long>(h.image.symbol("tohost")), h.spike.size(),
                static_cast<unsigned long long>(seed));
    return RUNNING;
}

extern "C" const char* lv_dpi_message()
{
    static std::string text;
    text = harness ? first_line(harness->message) : std::string("harness not started");
    return text.c_str();
}

// =============================================================================
// Block outputs of the cycle that ends
// =============================================================================

// Reset low in the coming cycle for the first cycles and at +reset_at
extern "C" void lv_dpi_begin(svBit rst_n, svBit* rst_n_next)
{
    Harness& h    = *harness;
    h.rst_sampled = rst_n;
    const uint64_t next = h.cycle + 1;
    bool           low  = next < h.reset_cycles;
    if (h.reset_at && next >= h.reset_at && next < h.reset_at + h.reset_length)
        low = true;
    *rst_n_next = !low;
}

extern "C" void lv_dpi_dis_slot(int index, svBit valid, long long pc, int insn, svBit rvc, int fu, int op,
                                int imm, svBit use_imm, const svBitVecVal* src_valid,
                                const svBitVecVal* src_class, const svBitVecVal* src_preg, svBit dst_valid,
                                svBit dst_class, int dst_lreg, int dst_preg, int dst_old, int cfi,
                                int br_slot, svBit pred_taken, long long pred_target, svBit ckpt_valid,
                                int ckpt, svBit tq_valid, int tq_idx, svBit blk_end, int flt, long long tval,
                                int role, int gtag, svBit path)
{
    DispatchSlot& slot = harness->group.slot[index];
    slot.valid   = valid;
    slot.pc      = uint64_t(pc);
    slot.insn    = uint32_t(insn);
    slot.rvc     = rvc;
    slot.fu      = uint8_t(fu);
    slot.op      = uint8_t(op);
    slot.imm     = uint32_t(imm);
    slot.use_imm = use_imm;
    for (unsigned source = 0; source < 3; source++) {
        slot.src_valid[source] = slice(src_valid, source, 1);
        slot.src_class[source] = slice(src_class, source, 1);
        slot.src_preg[source]  = uint8_t(slice(src_preg, source * 8, 8));
    }
    slot.dst_valid   = dst_valid;
    slot.dst_class   = dst_class;
    slot.dst_lreg    = uint8_t(dst_lreg);
    slot.dst_preg    = uint8_t(dst_preg);
    slot.dst_old     = uint8_t(dst_old);
    slot.cfi         = uint8_t(cfi);
    slot.br_slot     = uint8_t(br_slot);
    slot.pred_taken  = pred_taken;
    slot.pred_target = uint64_t(pred_target);
    slot.ckpt_valid  = ckpt_valid;
    slot.ckpt        = uint8_t(ckpt);
    slot.tq_valid    = tq_valid;
    slot.tq_idx      = uint8_t(tq_idx);
    slot.blk_end     = blk_end;
    slot.flt         = uint8_t(flt);
    slot.tval        = uint64_t(tval);
    slot.role        = uint8_t(role);
    slot.gtag        = uint8_t(gtag);
    slot.path        = path;
}

extern "C" void lv_dpi_dis(svBit valid, svBit rgn_valid, int rgn_gtag, svBit rgn_diverged)
{
    Harness& h     = *harness;
    h.group.valid  = valid;
    h.rgn_valid    = rgn_valid;
    h.rgn_gtag     = unsigned(rgn_gtag);
    h.rgn_diverged = rgn_diverged;
}

extern "C" void lv_dpi_axi(svBit arvalid, int arid, long long araddr, int arlen, int arsize, int arburst,
                           int arprot, svBit rready)
{
    AxiMasterOut& axi = harness->axi;
    axi.arvalid = arvalid;
    axi.arid    = uint8_t(arid);
    axi.araddr  = uint64_t(araddr);
    axi.arlen   = uint8_t(arlen);
    axi.arsize  = uint8_t(arsize);
    axi.arburst = uint8_t(arburst);
    axi.arprot  = uint8_t(arprot);
    axi.rready  = rready;
}

extern "C" void lv_dpi_ptw(svBit req_valid, long long vaddr, long long satp, int priv)
{
    PtwRequest& request = harness->ptw_request;
    request.valid = req_valid;
    request.vaddr = uint64_t(vaddr);
    request.satp  = uint64_t(satp);
    request.priv  = uint8_t(priv);
}

extern "C" void lv_dpi_csr(svBit req_ready, svBit resp_valid, svBit resp_err, long long resp_rdata)
{
    Harness& h        = *harness;
    h.csr_req_ready   = req_ready;
    h.csr_resp_valid  = resp_valid;
    h.csr_resp_err    = resp_err;
    h.csr_resp_rdata  = uint64_t(resp_rdata);
}

// =============================================================================
// Clock edge
// =============================================================================

extern "C" int lv_dpi_step()
{
    Harness& h = *harness;
    if (h.status != RUNNING)
        return h.status;
    h.cycle++;

    // Reset: every partner restarts with the block, from the program entry
    if (!h.rst_sampled) {
        if (!h.in_reset && h.cycle > 1) {
            h.resets_done++;
            std::string error;
            if (!load_program(error))
                return fail(error);
            if (h.compare)
                h.compare->restart();
            h.perf->reset();
            h.cover.reset();
            std::printf("RESET at cycle %llu, the program restarts from its entry\n",
                        static_cast<unsigned long long>(h.cycle));
        }
        h.in_reset = true;
        h.l2->reset();
        h.ptw->reset();
        h.csr.reset(true);
        std::fill(std::begin(h.ckpt_cfi), std::end(h.ckpt_cfi), uint8_t(CFI_NONE));
        h.mis_late = CsrMispredict::NONE;
        h.backend->reset(h.image.entry);
        h.last_retire = h.cycle;
        return RUNNING;
    }
    h.in_reset = false;

    // Control-register set-up writes go first, with the back end held
    if (h.csr.holding()) {
        CsrEvents idle;
        csr_uc_events(idle);
        h.csr.clock(csr_port(), idle);
        return h.csr.error_text.empty() ? RUNNING : fail(h.csr.error_text);
    }

    // Partners see the handshakes of the cycle
    const PtwResponse walk  = h.ptw->out();
    const unsigned    fills = h.l2->outstanding();
    h.l2->clock(h.axi);
    h.ptw->clock(h.ptw_request);

    unsigned retiring = 0;
    for (unsigned index = 0; index < RET_N; index++)
        retiring += h.backend->retirement().slot[index].valid;

    PortCycle port;
    port.group       = &h.group;
    port.dis_ready   = h.backend->dis_ready();
    port.resolution  = &h.backend->resolution();
    port.redirect    = &h.backend->redirect();
    port.retired     = retiring;
    port.ar_fired    = h.l2->ar_fired();
    port.ar_addr     = h.l2->ar_addr();
    port.r_fired     = h.l2->r_fired();
    port.r_addr      = h.l2->r_addr();
    port.fills       = fills;
    port.ptw_request = h.ptw_request.valid;
    port.ptw_vaddr   = h.ptw_request.vaddr;
    port.walk_done   = walk.valid;
    port.retirement  = &h.backend->retirement();
    const BackEndOccupancy occupancy = h.backend->occupancy();
    port.free_known  = true;
    port.int_free    = occupancy.int_free;
    port.fp_free     = occupancy.fp_free;
    h.perf->cycle(port);
    if (h.trace_end && h.cycle >= h.trace_start && h.cycle <= h.trace_end)
        print_trace(port);

    CoverCycle seen;
    seen.group      = &h.group;
    seen.dis_ready  = port.dis_ready;
    seen.resolution = port.resolution;
    seen.retirement = &h.backend->retirement();
    seen.redirect   = port.redirect;
    seen.walk_done  = walk.valid;
    seen.walk_fault = walk.pf || walk.af;
    seen.walk_level = walk.level;
    if (port.redirect->valid && port.redirect->kind == 0)
        seen.trap_cause = h.backend->csr(port.redirect->priv == 1 ? 0x142 : 0x342);
    seen.rgn_valid    = h.rgn_valid;
    seen.rgn_ready    = h.backend->rgn_ready();
    seen.rgn_gtag     = h.rgn_gtag;
    seen.rgn_diverged = h.rgn_diverged;
    h.cover.cycle(seen);

    const CsrEvents csr_seen = csr_events(port, h.ptw->request_fired());

    // A reset on a port event starts at the falling edge after the event
    if (!h.reset_event.empty() && !h.reset_at && !h.resets_done) {
        const bool resolved   = port.resolution->slot[0].valid || port.resolution->slot[1].valid;
        const bool csr_taken  = h.csr.out().valid && h.csr_req_ready;
        const bool seen_event = (h.reset_event == "walk" && h.ptw->request_fired()) ||
                                (h.reset_event == "bred" && port.redirect->valid) ||
                                (h.reset_event == "fill" && port.ar_fired) ||
                                (h.reset_event == "res" && resolved) ||
                                (h.reset_event == "csr" && csr_taken);
        if (seen_event && ++h.reset_events == h.reset_event_n)
            h.reset_at = h.cycle + 1;
    }
    h.backend->sample_region(h.rgn_valid, h.rgn_gtag, h.rgn_diverged);
    h.backend->sample_dispatch(h.group);
    h.backend->tick();
    h.csr.clock(csr_port(), csr_seen);

    // Retire stream against Spike
    if (retiring)
        h.last_retire = h.cycle;
    while (h.backend->commit_available()) {
        const CommitRecord record = h.backend->pop_commit();
        h.retired++;
        h.last_retire = h.cycle;
        if (h.compare && !h.compare->check(record))
            return fail(h.compare->message());
    }

    // Model and protocol errors
    if (h.backend->failed())
        return fail("back end: " + h.backend->errors().front());
    if (h.l2->failed())
        return fail("AXI: " + h.l2->errors().front());
    if (h.ptw->failed())
        return fail("PTW: " + h.ptw->errors().front());
    if (!h.csr.error_text.empty())
        return fail(h.csr.error_text);
    if (tlm::failed())
        return fail("model: " + tlm::message());

    // End of the program
    if (h.backend->done()) {
        print_summary();
        if (h.backend->exit_code() != 0)
            return fail("program reports failure " + std::to_string(h.backend->exit_code()) + " through tohost");
        if (h.compare && !h.compare->check_end())
            return fail(h.compare->message());
        std::string reason;
        if (!h.perf->check(reason))
            return fail(reason);
        if (gate_level && !tlm::attached())
            std::printf("TLM not run: gate-level build, whose netlist has no observation points\n");
        else if (!tlm::check_end(reason))
            return fail(reason);
        if (!check_guards(reason))
            return fail(reason);
        h.status = PASSED;
        return h.status;
    }

    // Watchdog
    if (h.cycle - h.last_retire > h.hang_cycles) {
        print_summary();
        return fail("no retirement for " + std::to_string(h.hang_cycles) + " cycles");
    }
    if (h.cycle >= h.max_cycles) {
        print_summary();
        return fail("cycle limit of " + std::to_string(h.max_cycles) + " reached");
    }
    return RUNNING;
}

// =============================================================================
// Inputs of the next cycle
// =============================================================================

extern "C" void lv_dpi_get_axi(svBit* arready, svBit* rvalid, int* rid, svBitVecVal* rdata, int* rresp,
                               svBit* rlast)
{
    const AxiSlaveOut& out = harness->l2->out();
    *arready = out.arready;
    *rvalid  = out.rvalid;
    *rid     = out.rid;
    *rresp   = out.rresp;
    *rlast   = out.rlast;
    for (unsigned word = 0; word < 4; word++) {
        uint32_t value = 0;
        std::memcpy(&value, out.rdata + word * 4, 4);
        rdata[word] = value;
    }
}

extern "C" void lv_dpi_get_ptw(svBit* req_ready, svBit* resp_valid, long long* ppn, int* level, int* perm,
                               svBit* pf, svBit* af)
{
    const PtwResponse& out = harness->ptw->out();
    *req_ready  = out.req_ready;
    *resp_valid = out.valid;
    *ppn        = (long long)out.ppn;
    *level      = out.level;
    *perm       = out.perm;
    *pf         = out.pf;
    *af         = out.af;
}

extern "C" void lv_dpi_cover_obs(int point, int value)
{
    harness->cover.observe(unsigned(point), unsigned(value));
}

extern "C" void lv_dpi_cover_entry(long long pc, long long reconv)
{
    harness->cover.descriptor(uint64_t(pc), uint64_t(reconv));
}

extern "C" void lv_dpi_pd_redirect(svBit probe, svBit straddle, long long target)
{
    harness->perf->predecode_redirect(probe, straddle, uint64_t(target));
}

extern "C" void lv_dpi_ftq_occupancy(int entries)
{
    harness->perf->ftq_occupancy(unsigned(entries));
}

extern "C" void lv_dpi_get_be(svBit* dis_ready, svBit* rgn_ready, svBit* bred_valid, int* kind,
                              long long* target, int* priv, long long* satp, svBit* sf_vaddr_valid,
                              long long* sf_vaddr, svBit* sf_asid_valid, int* sf_asid)
{
    const BackEnd&     backend  = *harness->backend;
    const RedirectOut& redirect = backend.redirect();
    *dis_ready      = backend.dis_ready();
    *rgn_ready      = backend.rgn_ready();
    *bred_valid     = redirect.valid && !harness->csr.holding();
    *kind           = redirect.kind;
    *target         = (long long)redirect.target;
    *priv           = redirect.priv;
    *satp           = (long long)redirect.satp;
    *sf_vaddr_valid = redirect.sf_vaddr_valid;
    *sf_vaddr       = (long long)redirect.sf_vaddr;
    *sf_asid_valid  = redirect.sf_asid_valid;
    *sf_asid        = redirect.sf_asid;
}

extern "C" void lv_dpi_get_res(int index, svBit* valid, int* ckpt, int* tq_idx, svBit* taken, long long* target,
                               svBit* mispredict, svBit* diverged, svBit* oldq)
{
    const ResolutionSlot& slot = harness->backend->resolution().slot[index];
    *valid      = slot.valid;
    *ckpt       = slot.ckpt;
    *tq_idx     = slot.tq_idx;
    *taken      = slot.taken;
    *target     = (long long)slot.target;
    *mispredict = slot.mispredict;
    *diverged   = slot.diverged;
    *oldq       = slot.oldq;
}

extern "C" void lv_dpi_get_ret(int index, svBit* valid, svBit* tq_valid, int* tq_idx, svBit* blk_end,
                               long long* pc, svBit* rvc, int* cfi, int* br_slot, svBit* taken,
                               long long* target, svBit* dst_valid, svBit* dst_class, int* dst_lreg,
                               int* dst_preg, int* dst_old, svBit* false_path, int* role)
{
    const RetireSlot& slot = harness->backend->retirement().slot[index];
    *valid      = slot.valid;
    *tq_valid   = slot.tq_valid;
    *tq_idx     = slot.tq_idx;
    *blk_end    = slot.blk_end;
    *pc         = (long long)slot.pc;
    *rvc        = slot.rvc;
    *cfi        = slot.cfi;
    *br_slot    = slot.br_slot;
    *taken      = slot.taken;
    *target     = (long long)slot.target;
    *dst_valid  = slot.dst_valid;
    *dst_class  = slot.dst_class;
    *dst_lreg   = slot.dst_lreg;
    *dst_preg   = slot.dst_preg;
    *dst_old    = slot.dst_old;
    *false_path = slot.false_path;
    *role       = slot.role;
}

extern "C" void lv_dpi_get_csr(svBit* valid, int* addr, svBit* write, long long* wdata)
{
    const CsrRequester::Request& request = harness->csr.out();
    *valid = request.valid;
    *addr  = request.addr;
    *write = request.write;
    *wdata = (long long)request.wdata;
}
