// =============================================================================
// tlm_ctl.h : control fields from the control-register port
// =============================================================================

#ifndef LV_TLM_CTL_H
#define LV_TLM_CTL_H

#include <cstdint>

#include "tlm_core.h"

namespace lv {
namespace tlm {

// Values the units sample in a cycle
struct CtlFields {
    unsigned pred_en    = 1;
    unsigned body_max   = 32;
    unsigned learn_win  = 32;
    unsigned crit_win   = 14;
    unsigned epoch_len  = 2;
    unsigned thr_shift  = 5;
    unsigned thr_period = 8;
};

// A write accepted in cycle a changes the register at the end of cycle a + 1
class CtlModel {
public:
    void reset();
    void step(const PortCycle& ports);
    const CtlFields& fields() const { return now_; }

private:
    CtlFields now_;
    bool      pending_ = false;
    unsigned  address_ = 0;
    uint64_t  data_    = 0;
};

} // namespace tlm
} // namespace lv

#endif
