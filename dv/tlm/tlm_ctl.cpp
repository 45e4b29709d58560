// =============================================================================
// tlm_ctl.cpp : control fields from the control-register port
// =============================================================================

#include "tlm_ctl.h"

namespace lv {
namespace tlm {

namespace {

unsigned clamp(uint64_t value, unsigned low, unsigned high)
{
    return value < low ? low : value > high ? high : unsigned(value);
}

} // namespace

void CtlModel::reset()
{
    now_     = CtlFields();
    pending_ = false;
}

// Called at the end of each cycle, after the units have used fields()
void CtlModel::step(const PortCycle& ports)
{
    if (!ports.rst_n) {
        reset();
        return;
    }
    if (pending_) {
        switch (address_) {
        case 0x000: now_.pred_en    = unsigned(data_ & 1); break;
        case 0x001: now_.body_max   = clamp(data_, 8, 32); break;
        case 0x002: now_.learn_win  = clamp(data_, 8, 32); break;
        case 0x003: now_.crit_win   = clamp(data_, 10, 20); break;
        case 0x004: now_.epoch_len  = clamp(data_, 0, 4); break;
        case 0x005: now_.thr_shift  = clamp(data_, 1, 7); break;
        case 0x006: now_.thr_period = clamp(data_, 1, 15); break;
        default: break;
        }
    }
    pending_ = ports.csr_valid && ports.csr_ready && ports.csr_write;
    address_ = ports.csr_addr;
    data_    = ports.csr_wdata;
}

} // namespace tlm
} // namespace lv
