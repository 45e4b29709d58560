// =============================================================================
// cover_monitor.h : test-plan cover points seen at the ports
// =============================================================================

#ifndef LV_COVER_MONITOR_H
#define LV_COVER_MONITOR_H

#include <cstdint>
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
};

class CoverMonitor {
public:
    CoverMonitor();

    void reset();
    void cycle(const CoverCycle& port);

    // One line: COVER CP1=n CP2=n ...
    std::string report() const;

private:
    void hit(unsigned point, unsigned count = 1);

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
};

} // namespace lv

#endif
