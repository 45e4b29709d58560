// =============================================================================
// tlm_conv.h : convergence learner model
// =============================================================================

#ifndef LV_TLM_CONV_H
#define LV_TLM_CONV_H

#include <cstdint>

#include "tlm_core.h"

namespace lv {
namespace tlm {

constexpr unsigned STAGE_IDLE = 0;
constexpr unsigned STAGE_INIT = 1;
constexpr unsigned STAGE_NT1  = 2;
constexpr unsigned STAGE_T2   = 3;
constexpr unsigned STAGE_T3   = 4;
constexpr unsigned STAGE_NT3  = 5;
constexpr unsigned STAGE_BK   = 6;

struct DeSlot {
    bool     valid       = false;
    uint64_t pc          = 0;
    bool     rvc         = false;
    uint32_t imm         = 0;
    unsigned fu          = 0;
    unsigned op          = 0;
    unsigned cfi         = 0;
    bool     pred_taken  = false;
    uint64_t pred_target = 0;
    unsigned role        = 0;
};

struct ConvState {
    unsigned stage  = STAGE_IDLE;
    bool     watch  = false;
    unsigned pos    = 0;
    uint64_t cand   = 0;
    uint64_t target = 0;
    uint64_t reconv = 0;
    unsigned part   = 0;
    unsigned win    = 0;
    unsigned life   = 0;
};

struct ConvCycle {
    bool     flush      = false;
    unsigned ctl_win    = 0;
    bool     cand_valid = false;
    uint64_t cand_pc    = 0;
    bool     cand_ready = false;
    bool     de_ready   = false;
    DeSlot   de[6];

    bool     done_valid  = false;
    uint64_t done_pc     = 0;
    bool     done_ok     = false;
    bool     wr_valid    = false;
    uint64_t wr_pc       = 0;
    unsigned wr_type     = 0;
    bool     wr_backward = false;
    uint64_t wr_target   = 0;
    uint64_t wr_reconv   = 0;
    unsigned wr_size     = 0;

    ConvState seen;
};

// Result driven on the outputs in the cycle after the decision
struct ConvResult {
    bool     done     = false;
    bool     ok       = false;
    uint64_t pc       = 0;
    unsigned type     = 0;
    bool     backward = false;
    uint64_t target   = 0;
    uint64_t reconv   = 0;
    unsigned size     = 0;
};

class ConvModel : public Unit {
public:
    ConvModel() : Unit("conv") {}

    void configure();
    void step(const PortCycle& ports, const ConvCycle& conv);
    const ConvState&  state() const { return now_; }
    const ConvResult& result() const { return out_; }
    const ConvResult& pending() const { return next_; }

private:
    void reset();
    void compare(uint64_t cycle, const ConvCycle& conv);
    void process(const DeSlot* group);
    bool finish(bool ok, unsigned type, bool backward, uint64_t reconv, unsigned size);
    bool watched_direction(bool taken) const;

    ConvState  now_;
    unsigned   length_  = 4;
    ConvResult out_;
    ConvResult next_;
    bool       group_valid_ = false;
    DeSlot     group_[6];
};

} // namespace tlm
} // namespace lv

#endif
