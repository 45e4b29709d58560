// =============================================================================
// tlm_thr.h : throttle model
// =============================================================================

#ifndef LV_TLM_THR_H
#define LV_TLM_THR_H

#include <cstdint>

#include "tlm_core.h"
#include "tlm_ctl.h"

namespace lv {
namespace tlm {

constexpr unsigned PRED_N = 32;

constexpr unsigned THR_NEUTRAL = 0;
constexpr unsigned THR_LGOOD   = 1;
constexpr unsigned THR_GOOD    = 2;
constexpr unsigned THR_LBAD    = 3;
constexpr unsigned THR_BAD     = 4;

// Registered state of lv_thr, as the observation point shows it
struct ThrState {
    unsigned state[PRED_N] = {};
    unsigned inv[PRED_N]   = {};
    unsigned phase = 0;
    unsigned code  = 2;
    unsigned inst  = 0;
    unsigned pre   = 0;
    unsigned ret   = 0;
    unsigned cyc   = 0;
    unsigned off   = 0;
    unsigned on    = 0;
    unsigned margin = 0;
    bool     go    = false;
    unsigned pairs = 0;
    bool     cmp   = false;
    bool     bad   = false;
    bool     good  = false;
    bool     reset = false;
};

struct ThrCycle {
    bool     new_valid = false;
    unsigned new_entry = 0;
    bool     inv_valid = false;
    unsigned inv_entry = 0;
    unsigned ctl_epoch  = 0;
    unsigned ctl_shift  = 0;
    unsigned ctl_period = 0;
    uint32_t allow = 0;
    unsigned moves = 0;
    bool     end   = false;
    ThrState seen;
};

class ThrModel : public Unit {
public:
    ThrModel() : Unit("thr") {}

    void configure();
    void step(const PortCycle& ports, const CtlFields& ctl, const ThrCycle& thr);
    const ThrState& state() const { return now_; }
    unsigned        moves() const { return moves_; }

private:
    void reset();
    void compare(uint64_t cycle, const ThrCycle& thr);

    ThrState now_;
    unsigned moves_     = 0;
    bool     new_q_     = false;
    unsigned new_entry_ = 0;
    bool     inv_q_     = false;
    unsigned inv_entry_ = 0;
};

} // namespace tlm
} // namespace lv

#endif
