// =============================================================================
// be_model.h : back-end model executing renamed micro-ops
// =============================================================================
//
// API changes: BackEndConfig::htif_immediate, counters, pmp_regions,
// resolve_order and retire_rate were added and insns_per_rtc_tick was removed
// (the timer follows Spike's slices).
//
// Calling sequence, once per clock cycle (values of the cycle that ends):
//
//   lv::BackEnd be(mem, config);
//   while rst_n is low:   be.reset(entry);  drive every back-end output low
//   first cycle after rst_n rises and every cycle after it:
//     drive be.dis_ready(), be.rgn_ready(), be.resolution(), be.retirement()
//           and be.redirect() onto the ports
//     ... clock edge ...
//     be.sample_region(...)            the region-status port of the cycle
//     be.sample_dispatch(group)        the dispatch port of the cycle
//     be.tick()                        outputs of the next cycle
//     while (be.commit_available()) compare(be.pop_commit());
//
// The outputs read after reset() belong to the first cycle after reset, and
// hold the start redirect (kind trap, target entry, priv M, satp 0).
// sample_dispatch() takes lv_dis_valid and every slot exactly as seen and
// applies the transfer rule itself (ready high, no back-end redirect and no
// flushing resolution driven in the same cycle). It returns true on a
// transfer. Outputs are registered, so everything the model drives depends
// only on earlier cycles.
//
// Architectural registers at the entry are set to what Spike holds after its
// boot ROM (t0 = entry, a1 = 0x1020, minstret = 5, every other register zero)
// unless BackEndConfig::boot_rom_regs is false. set_initial_reg() overrides
// single registers after reset(). The five boot ROM lines of a Spike log
// (PC 0x1000 to 0x1013) have no commit record.
//
// Spike runs the hart in slices of 5000 instructions. Its timer advances 50
// ticks and HTIF polls tohost at the end of each slice, and it samples
// interrupts only at a slice start, before and after every CSR instruction,
// and after MRET or SRET. A trap and WFI end the slice, and WFI sleeps whole
// slices until mip & mie is nonzero. The model keeps the same slices, so
// interrupts, mtime and the end of the run fall where Spike has them, and
// done() rises at the end of the slice in which tohost was written, after
// the same instructions Spike logs. When HTIF writes memory at a slice end,
// the model sends a redirect of kind flush to the next instruction, so loads
// younger than that point see the new values. With htif_immediate, tohost is
// polled when a store to it retires instead, which ends a run early but no
// longer matches Spike for programs that wait on fromhost.
//
// CommitRecord::str() gives the line exactly as Spike prints it, CSR writes
// included. Build the model with -frounding-math.
//
// A check that fails (micro-op fields against the model decoder, rename
// consistency, fetch, port protocol) is recorded in errors() with the cycle,
// PC, field, expected and seen values, and failed() goes high.

#ifndef LV_BE_MODEL_H
#define LV_BE_MODEL_H

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "mem.h"

namespace lv {

constexpr unsigned DISP_N = 6;
constexpr unsigned RES_N  = 2;
constexpr unsigned RET_N  = 6;

// =============================================================================
// Port images
// =============================================================================

// One slot of the dispatch port, source index 0..2 for src1..src3
struct DispatchSlot {
    bool     valid       = false;
    uint64_t pc          = 0;
    uint32_t insn        = 0;
    bool     rvc         = false;
    uint8_t  fu          = 0;
    uint8_t  op          = 0;
    uint32_t imm         = 0;
    bool     use_imm     = false;
    bool     src_valid[3] = {false, false, false};
    bool     src_class[3] = {false, false, false};
    uint8_t  src_preg[3]  = {0, 0, 0};
    bool     dst_valid   = false;
    bool     dst_class   = false;
    uint8_t  dst_lreg    = 0;
    uint8_t  dst_preg    = 0;
    uint8_t  dst_old     = 0;
    uint8_t  cfi         = 0;
    uint8_t  br_slot     = 3;
    bool     pred_taken  = false;
    uint64_t pred_target = 0;
    bool     ckpt_valid  = false;
    uint8_t  ckpt        = 0;
    bool     tq_valid    = false;
    uint8_t  tq_idx      = 0;
    bool     blk_end     = false;
    uint8_t  flt         = 0;
    uint64_t tval        = 0;
    uint8_t  role        = 0;
    uint8_t  gtag        = 0;
    bool     path        = false;
};

struct DispatchGroup {
    bool         valid = false;
    DispatchSlot slot[DISP_N];
};

struct ResolutionSlot {
    bool     valid      = false;
    uint8_t  ckpt       = 0;
    uint8_t  tq_idx     = 0;
    bool     taken      = false;
    uint64_t target     = 0;
    bool     mispredict = false;
    bool     diverged   = false;
    bool     oldq       = false;
};

struct ResolutionOut {
    ResolutionSlot slot[RES_N];
};

struct RetireSlot {
    bool     valid      = false;
    bool     tq_valid   = false;
    uint8_t  tq_idx     = 0;
    bool     blk_end    = false;
    uint64_t pc         = 0;
    bool     rvc        = false;
    uint8_t  cfi        = 0;
    uint8_t  br_slot    = 3;
    bool     taken      = false;
    uint64_t target     = 0;
    bool     dst_valid  = false;
    bool     dst_class  = false;
    uint8_t  dst_lreg   = 0;
    uint8_t  dst_preg   = 0;
    uint8_t  dst_old    = 0;
    bool     false_path = false;
    uint8_t  role       = 0;
};

struct RetireOut {
    RetireSlot slot[RET_N];
};

struct RedirectOut {
    bool     valid          = false;
    uint8_t  kind           = 0;
    uint64_t target         = 0;
    uint8_t  priv           = 0;
    uint64_t satp           = 0;
    bool     sf_vaddr_valid = false;
    uint64_t sf_vaddr       = 0;
    bool     sf_asid_valid  = false;
    uint16_t sf_asid        = 0;
};

// =============================================================================
// Commit records
// =============================================================================

// Spike prints x, f and c (CSR) writes, and mem lines for loads and stores
struct RegWrite {
    char     kind  = 'x';
    uint16_t index = 0;
    uint64_t value = 0;
};

struct MemAccess {
    uint64_t addr  = 0;
    uint64_t value = 0;
    unsigned size  = 0;
    bool     write = false;
};

// One retired true-path instruction, in the order Spike logs it
struct CommitRecord {
    uint64_t               cycle = 0;
    uint8_t                priv  = 3;
    uint64_t               pc    = 0;
    uint32_t               insn  = 0;
    bool                   rvc   = false;
    std::vector<RegWrite>  regs;
    std::vector<MemAccess> mems;

    // Line in the format of Spike's --log-commits
    std::string str() const;
};

// =============================================================================
// Configuration
// =============================================================================

enum class Backpressure { NONE, RANDOM, BURSTY, HOLD };

// Resolution order among executed branches, and retirement rate
enum class ResolveOrder { OLDEST, RANDOM };
enum class RetireRate { FULL, RANDOM };

struct BackEndConfig {
    // Sizes
    unsigned rob_size        = 320;
    unsigned issue_width     = 8;

    // Latencies in cycles
    unsigned alu_latency       = 1;
    unsigned branch_latency    = 1;
    unsigned mul_latency       = 3;
    unsigned div_latency       = 16;
    unsigned load_latency      = 3;
    unsigned store_latency     = 1;
    unsigned fpu_latency       = 3;
    unsigned fma_latency       = 4;
    unsigned fdiv_latency      = 16;
    unsigned csr_latency       = 1;
    unsigned long_load_latency = 100;

    // Loads from [long_load_base, long_load_base + long_load_size)
    uint64_t long_load_base = 0;
    uint64_t long_load_size = 0;

    // Latency of those loads from a count of retired true-path instructions
    // on, in rising order of the count
    struct LatencyStep {
        uint64_t retired = 0;
        unsigned latency = 0;
    };
    std::vector<LatencyStep> long_load_schedule;

    // lv_dis_ready
    Backpressure backpressure   = Backpressure::NONE;
    unsigned     stall_percent  = 30;
    unsigned     burst_length   = 20;
    uint64_t     seed           = 1;

    // Random extra issue delay, percent of micro-ops delayed by 1..8 cycles
    unsigned issue_jitter_percent = 0;

    // RANDOM resolves one or two executed branches a cycle, picked at random
    // from all of them. RANDOM retirement retires at most 1 to 6 micro-ops a
    // cycle, drawn uniformly, and none in every tenth cycle.
    ResolveOrder resolve_order = ResolveOrder::OLDEST;
    RetireRate   retire_rate   = RetireRate::FULL;

    // lv_rgn_ready, drawn apart from lv_dis_ready. HOLD keeps it low for
    // rgn_hold_cycles and then high for 1 to 8 cycles.
    Backpressure rgn_backpressure  = Backpressure::NONE;
    unsigned     rgn_stall_percent = 30;
    unsigned     rgn_burst_length  = 20;
    unsigned     rgn_hold_cycles   = 400;

    // Spike stepped one instruction at a time (interactive mode), which
    // samples interrupts before every instruction and counts a trap as a step
    bool spike_stepped = false;

    // Architectural start state
    bool boot_rom_regs = true;

    // Spike's options, as --isa=rv64gc --pmpregions=0 by default. Spike's own
    // defaults (Zicntr, Zihpm, 16 PMP regions) need counters and 16.
    bool     counters    = false;
    unsigned pmp_regions = 0;

    // HTIF
    uint64_t tohost         = 0;
    uint64_t fromhost       = 0;
    bool     htif_stdout    = true;
    bool     htif_immediate = false;

    // Stop recording after this many errors
    unsigned max_errors = 20;
};

struct BackEndStats {
    // Regions opened by each guard PC
    std::map<uint64_t, uint64_t> guard_regions;
    uint64_t cycles          = 0;
    uint64_t dispatched      = 0;
    uint64_t retired         = 0;
    uint64_t resolutions     = 0;
    uint64_t mispredicts     = 0;
    uint64_t redirects       = 0;
    uint64_t traps           = 0;
    uint64_t interrupts      = 0;
    uint64_t squashed        = 0;
    uint64_t stall_cycles    = 0;
    uint64_t dispatch_slots  = 0;

    // Cycles by resolutions sent, resolutions that passed an older
    // unresolved checkpoint, and retirement cycles with a limit of zero
    uint64_t resolve_cycles[RES_N + 1] = {};
    uint64_t resolved_past_older       = 0;
    uint64_t retire_idle_cycles        = 0;
    uint64_t retire_limit_sum          = 0;

    // Predicated regions
    uint64_t guards              = 0;
    uint64_t diverged            = 0;
    uint64_t false_path_retired  = 0;
    uint64_t true_body_retired   = 0;
    uint64_t region_interrupts   = 0;
    uint64_t rgn_stall_cycles    = 0;
    unsigned largest_region_held = 0;
};

// Window and rename resources as the back end sees them
struct BackEndOccupancy {
    unsigned window      = 0;
    unsigned checkpoints = 0;
    unsigned int_free    = 0;
    unsigned fp_free     = 0;
};

// =============================================================================
// Back end
// =============================================================================

class BackEnd {
public:
    BackEnd(Memory& memory, const BackEndConfig& config);
    ~BackEnd();

    BackEnd(const BackEnd&)            = delete;
    BackEnd& operator=(const BackEnd&) = delete;

    // Reset and start state
    void reset(uint64_t entry);
    void set_initial_reg(char kind, unsigned index, uint64_t value);

    // Outputs of the current cycle
    bool                 dis_ready() const;
    bool                 rgn_ready() const;
    const ResolutionOut& resolution() const;
    const RetireOut&     retirement() const;
    const RedirectOut&   redirect() const;

    // Inputs of the current cycle, then the clock edge
    bool sample_dispatch(const DispatchGroup& group);
    void sample_region(bool valid, unsigned gtag, bool diverged);
    void tick();

    // Retired instructions for the Spike comparison
    bool         commit_available() const;
    CommitRecord pop_commit();

    // End of test through HTIF tohost
    bool done() const;
    int  exit_code() const;

    // Failed checks
    bool                            failed() const;
    const std::vector<std::string>& errors() const;

    // Architectural state and counters
    uint64_t            cycle() const;
    uint64_t            arch_reg(char kind, unsigned index) const;
    uint64_t            csr(unsigned address) const;
    unsigned            priv() const;
    const BackEndStats& stats() const;
    BackEndOccupancy    occupancy() const;

    struct Impl;

private:
    std::unique_ptr<Impl> impl;
};

} // namespace lv

#endif
