// =============================================================================
// tlm_crit.h : critical-branch table model
// =============================================================================

#ifndef LV_TLM_CRIT_H
#define LV_TLM_CRIT_H

#include <cstdint>
#include <vector>

#include "tlm_core.h"
#include "tlm_ctl.h"

namespace lv {
namespace tlm {

constexpr unsigned CRIT_MAX = 256;

struct CritEntry {
    bool     valid = false;
    unsigned tag   = 0;
    unsigned util  = 0;
    unsigned miss  = 0;
};

struct CritHold {
    bool     valid = false;
    bool     sent  = false;
    unsigned index = 0;
    uint64_t pc    = 0;
};

// lv_conv handshake and the observation point of lv_crit in one cycle
struct CritCycle {
    bool     cand_ready = false;
    bool     done_valid = false;
    uint64_t done_pc    = 0;
    bool     done_ok    = false;
    bool     cand_valid = false;
    uint64_t cand_pc    = 0;
    unsigned ctl_win    = 0;

    CritEntry entry[CRIT_MAX];
    bool      cnt   = false;
    uint64_t  pc    = 0;
    CritHold  hold;
    unsigned  win   = 0;
    bool      clear = false;
};

// PC and kind of each checkpoint as dispatched
struct CkptTable {
    uint64_t pc[16]    = {};
    bool     cond[16]  = {};
    bool     guard[16] = {};
    void     dispatch(const PortCycle& ports);
};

class CritModel : public Unit {
public:
    CritModel() : Unit("crit") {}

    void configure(unsigned entries);
    void step(const PortCycle& ports, const CkptTable& ckpt, const CtlFields& ctl, const CritCycle& crit);

    const CritEntry& entry(unsigned index) const { return table_[index]; }
    const CritHold&  hold() const { return hold_; }
    unsigned         window() const { return win_; }

    // Registered counted slots, exposed for the self-test
    bool     counted() const { return cnt_; }
    uint64_t counted_pc() const { return pc_; }
    unsigned retired() const { return ret_q_; }

private:
    void reset();
    void compare(uint64_t cycle, const CritCycle& crit);

    unsigned entries_ = 128;
    unsigned index_w_ = 7;
    std::vector<CritEntry> table_;
    CritHold hold_;
    bool     cnt_   = false;
    uint64_t pc_    = 0;
    unsigned ret_q_ = 0;
    unsigned win_   = 0;
    bool     clear_ = false;
};

} // namespace tlm
} // namespace lv

#endif
