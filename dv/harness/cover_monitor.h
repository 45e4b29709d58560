// =============================================================================
// cover_monitor.h : test-plan cover points seen at the ports
// =============================================================================

#ifndef LV_COVER_MONITOR_H
#define LV_COVER_MONITOR_H

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>

#include "be_model.h"

namespace lv {

struct CoverCycle {
    const DispatchGroup* group       = nullptr;
    bool                 dis_ready   = false;
    const ResolutionOut* resolution  = nullptr;
    const RetireOut*     retirement  = nullptr;
    const RedirectOut*   redirect    = nullptr;
    bool                 walk_done   = false;
    bool                 walk_fault  = false;
    unsigned             walk_level  = 0;

    // Cause of a trap redirect (bit 63 for interrupts), read from the back end
    uint64_t             trap_cause  = 0;

    // Region-status port
    bool                 rgn_valid    = false;
    bool                 rgn_ready    = false;
    unsigned             rgn_gtag     = 0;
    bool                 rgn_diverged = false;
};

class CoverMonitor {
public:
    CoverMonitor();

    void reset();
    void cycle(const CoverCycle& port);

    // Event from an observation point inside the block
    void observe(unsigned point, unsigned value);

    // Descriptor written by the learner
    void descriptor(uint64_t pc, uint64_t reconv);

    // One line: COVER CP1=n CP2=n ...
    std::string report() const;

private:
    // Region types as told from the ports
    enum RegionType { TYPE_ONE, TYPE_TWO, TYPE_THREE, TYPE_BACKWARD, TYPE_N };

    // End rules of region marking, inferred from the micro-op that ends it
    enum EndCause { END_RECONV, END_GUARD, END_FAULT, END_SIZE, END_CKPT, END_UNKNOWN, END_N };

    struct Region {
        uint64_t guard_pc      = 0;
        uint64_t fall_through  = 0;
        uint64_t target        = 0;
        uint64_t reconv        = 0;
        bool     reconv_known  = false;
        bool     described     = false;
        unsigned limit         = 0;
        uint8_t  gtag          = 0;
        bool     backward      = false;
        bool     first_seen    = false;
        bool     taken_first   = false;
        bool     jumper        = false;
        bool     guard_done    = false;
        unsigned body          = 0;
        unsigned body_ckpts    = 0;
        bool     ended         = false;
        unsigned cause         = END_UNKNOWN;
        bool     status_seen   = false;
        bool     diverged      = false;
        unsigned type() const;
    };

    // Micro-ops between dispatch and retirement, oldest first
    struct InFlight {
        uint64_t pc         = 0;
        uint8_t  role       = 0;
        bool     ckpt_valid = false;
        uint8_t  ckpt       = 0;
        uint64_t region     = 0;
        bool     path       = false;
    };

    void hit(unsigned point, unsigned count = 1);
    void dispatch_region(const DispatchSlot& slot);
    void close_region(const DispatchSlot* next);
    void diverged_flush(const ResolutionSlot& slot);
    void count_cause(Region& region);
    void flush_after(uint8_t ckpt);
    void retire_flow(const RetireSlot& slot);

    std::map<unsigned, uint64_t> hits;

    // Port state
    unsigned  priv          = 3;
    bool      translated    = false;
    bool      after_redirect = false;
    bool      started       = false;
    uint8_t   ckpt_cfi[16]  = {};
    bool      fault_pending = false;
    int       call_depth    = 0;

    // Sets behind the points that need every value
    std::set<unsigned>   redirect_kinds;
    std::set<unsigned>   sfence_forms;
    std::set<unsigned>   leaf_levels;
    std::set<unsigned>   privileges;
    std::set<unsigned>   causes;
    std::set<unsigned>   interrupts;
    std::set<unsigned>   rounding;
    std::set<uint64_t>   backward_taken;
    std::set<uint64_t>   backward_fallen;

    // Taken transfers eight instructions apart, and the loop periods they form
    unsigned             since_taken   = 0;
    std::deque<uint64_t> taken_run;
    std::map<unsigned, uint64_t> taken_periods;

    // Forward branch that fell through, while retirement stays inside its body
    std::map<uint64_t, uint64_t> branch_targets;
    bool                 in_hammock     = false;
    uint64_t             hammock_guard  = 0;
    uint64_t             hammock_reconv = 0;
    bool                 retired_any    = false;
    uint64_t             last_pc        = 0;
    uint64_t             last_next      = 0;
    bool                 last_transfer  = false;

    // Predication state
    std::deque<InFlight>       in_flight;
    std::map<uint64_t, Region> regions;
    uint64_t                   region_count = 0;
    uint64_t                   open_region  = 0;
    uint64_t                   opened[TYPE_N]      = {};
    uint64_t                   interrupted[TYPE_N][2] = {};
    uint64_t                   causes_seen[END_N]  = {};
    uint64_t                   younger_flushed     = 0;

    // Reconvergence PC of each learned guard, and the body limit of region marking
    std::map<uint64_t, uint64_t> descriptors;
    unsigned                     body_max = 32;

    // Observation-point events, present only in builds that have the unit
    bool                           adopt_probed    = false;
    uint64_t                       adoptions       = 0;
    bool                           throttle_probed = false;
    std::map<unsigned, uint64_t>   throttle_moves;
    bool                           ftq_probed      = false;
    uint64_t                       ftq_full_flushes = 0;
    bool                           learn_probed    = false;
    std::map<unsigned, uint64_t>   learned;
    bool                           meet_probed     = false;
    std::map<unsigned, uint64_t>   flush_meets;
    bool                           pair_probed     = false;
    std::map<unsigned, uint64_t>   flush_pairs;
    bool                           kill_probed     = false;
    std::map<unsigned, uint64_t>   kills;
};

} // namespace lv

#endif
