// =============================================================================
// perf_monitor.h : redirect latency, taken bubbles and dispatch bandwidth
// =============================================================================

#ifndef LV_PERF_MONITOR_H
#define LV_PERF_MONITOR_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "be_model.h"

namespace lv {

// Everything the monitor sees of one cycle, taken at the ports
struct PortCycle {
    const DispatchGroup* group       = nullptr;
    bool                 dis_ready   = false;
    const ResolutionOut* resolution  = nullptr;
    const RedirectOut*   redirect    = nullptr;
    unsigned             retired     = 0;
    bool                 ar_fired    = false;
    uint64_t             ar_addr     = 0;
    bool                 r_fired     = false;
    uint64_t             r_addr      = 0;
    unsigned             fills       = 0;
    bool                 ptw_request = false;
    uint64_t             ptw_vaddr   = 0;
    bool                 walk_done   = false;
    const RetireOut*     retirement  = nullptr;

    // Free registers of the back end's free-list model, with this cycle's
    // retirements pushed and any restore applied
    bool                 free_known  = false;
    unsigned             int_free    = 0;
    unsigned             fp_free     = 0;
};

struct PerfLimits {
    // Redirect latency bound of the specification, 0 turns the check off
    unsigned redirect_bound      = 9;
    unsigned redirect_bound_one  = 8;

    // Measured window in retired instructions, end 0 for the end of the run
    uint64_t warmup_retired      = 0;
    uint64_t end_retired         = 0;

    // Checks on the window, negative turns them off
    double   min_dispatch_bw     = -1.0;
    double   max_taken_bubbles   = -1.0;

    // Second taken-bubble window, end 0 turns it off
    uint64_t second_warmup       = 0;
    uint64_t second_end          = 0;
    double   max_taken_bubbles_2 = -1.0;

    // Mispredicted returns and swaps, each PC's first resolutions left out,
    // negative turns the check off
    long     max_ras_mispredicts = -1;
    unsigned ras_warm            = 4;
    double   max_cond_mpki       = -1.0;

    // Predecode redirects at straddling instructions in the window,
    // negative turns the check off
    long     max_pd_straddle     = -1;
};

class PerfMonitor {
public:
    static constexpr unsigned HIST_N = 16;

    explicit PerfMonitor(const PerfLimits& limits);

    void reset();
    void cycle(const PortCycle& port);
    void predecode_redirect(bool probe, bool straddle, uint64_t target);
    void ftq_occupancy(unsigned entries);

    // Parseable result lines and the verdict
    std::vector<std::string> report() const;
    bool                     check(std::string& reason) const;

private:
    struct Pending {
        bool     active  = false;
        uint64_t start   = 0;
        uint64_t target  = 0;
        bool     missed  = false;
        unsigned fills   = 0;
        unsigned beats   = 0;
        int      kind    = -1;
        bool     cond    = false;
        uint64_t dispatch = 0;
        unsigned classes = 0;
        int      ftq     = -1;

        // Free counts of each cycle after the flush
        std::vector<std::pair<unsigned, unsigned>> free;
    };

    // Classes of a redirect sample, from the ports alone
    enum RedirectClass {
        RC_RES, RC_BRED, RC_M, RC_S, RC_U, RC_VM, RC_REGION, RC_HELD, RC_RVC, RC_WIDE, RC_LINE, RC_PAGE,
        RC_N
    };
    static constexpr unsigned HELD_CYCLES = 64;

    bool     in_window() const;
    bool     in_second_window() const;
    unsigned registers_ready(const DispatchGroup& group) const;
    void     track_branches(const PortCycle& port, bool flush);
    void     time_branches(const PortCycle& port, bool flush);

    PerfLimits limits;
    uint64_t   now      = 0;
    uint64_t   walk_vaddr = 0;
    uint64_t   retired  = 0;
    Pending    pending;

    // Redirect latency
    uint64_t   samples       = 0;
    uint64_t   excluded      = 0;
    uint64_t   superseded    = 0;
    unsigned   latency_max   = 0;
    uint64_t   over_bound    = 0;
    uint64_t   register_waits = 0;
    unsigned   register_wait_max = 0;
    uint64_t   hist[HIST_N]  = {};
    std::string first_over;
    std::string wrong_start;

    // Samples and longest latency of each redirect class
    uint64_t   class_samples[RC_N] = {};
    unsigned   class_max[RC_N]     = {};

    // Privilege and satp in force, guards dispatched and not yet resolved
    // (checkpoint and dispatch order), and cycles dispatch has been held
    uint8_t    priv          = 3;
    uint64_t   satp          = 0;
    uint64_t   dispatch_seq  = 0;
    uint64_t   ckpt_seq[16]  = {};
    std::vector<std::pair<uint8_t, uint64_t>> open_guards;
    uint64_t   held_run      = 0;

    // FTQ entries in use, from a probe that only some tests bind, and the
    // samples and longest latency of each eighth of the queue (the last
    // bucket is the full queue)
    static constexpr unsigned FTQ_BUCKETS = 7;
    int        ftq_now       = -1;
    uint64_t   ftq_samples[FTQ_BUCKETS] = {};
    unsigned   ftq_max[FTQ_BUCKETS]     = {};

    // Window
    uint64_t   window_cycles = 0;
    uint64_t   window_uops   = 0;
    uint64_t   window_taken  = 0;
    uint64_t   window_stalls = 0;
    uint64_t   window_flushes = 0;

    // Blocks dispatched in the window, counted at their last micro-op, and
    // those that found the training queue full
    uint64_t   window_blocks   = 0;
    uint64_t   window_no_entry = 0;

    // Second window
    uint64_t   second_cycles = 0;
    uint64_t   second_taken  = 0;
    uint64_t   second_stalls = 0;

    // Return-stack predictions, by the type and PC of each checkpoint
    uint8_t    ckpt_cfi[16]  = {};
    uint64_t   ckpt_pc[16]   = {};
    std::map<uint64_t, unsigned> ras_seen;
    uint64_t   ras_resolved    = 0;
    uint64_t   ras_mispredicts = 0;
    uint64_t   ras_cold        = 0;

    // Predecode redirects, from the probe bound into the block
    bool       pd_probed       = false;
    uint64_t   pd_total        = 0;
    uint64_t   pd_window       = 0;
    uint64_t   pd_straddle_total  = 0;
    uint64_t   pd_straddle_window = 0;
    std::string first_pd;
    std::string first_ras;
    // Conditional branch directions, dispatched prediction against retirement
    struct Tracked {
        uint64_t pc         = 0;
        bool     cond       = false;
        bool     pred       = false;
        bool     ckpt_valid = false;
        uint8_t  ckpt       = 0;
    };
    std::deque<Tracked> tracked;
    uint64_t   window_cond        = 0;
    uint64_t   window_cond_missed = 0;
    uint64_t   track_errors       = 0;
    bool       port_tracked       = false;
    std::string first_track_error;

    // Conditional branches from dispatch to resolution, by checkpoint, and
    // the cycles from a flushing branch's dispatch to the first group after it
    uint64_t   ckpt_dispatch[16] = {};
    bool       ckpt_cond[16]     = {};
    uint64_t   resolve_hist[HIST_N] = {};
    uint64_t   resolve_sum       = 0;
    uint64_t   resolve_samples   = 0;
    unsigned   resolve_max       = 0;
    uint64_t   missed_sum        = 0;
    uint64_t   missed_samples    = 0;
    uint64_t   penalty_sum       = 0;
    uint64_t   penalty_resolve   = 0;
    uint64_t   penalty_samples   = 0;
};

} // namespace lv

#endif
