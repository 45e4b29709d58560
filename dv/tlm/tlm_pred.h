// =============================================================================
// tlm_pred.h : predication-table model
// =============================================================================

#ifndef LV_TLM_PRED_H
#define LV_TLM_PRED_H

#include <cstdint>

#include "tlm_core.h"
#include "tlm_crit.h"

namespace lv {
namespace tlm {

constexpr unsigned TABLE_N = 32;
constexpr unsigned TQ_N    = 64;
constexpr unsigned CKPT_N  = 16;

struct PredEntry {
    bool     valid    = false;
    uint64_t pc       = 0;
    uint64_t target   = 0;
    uint64_t reconv   = 0;
    unsigned type     = 0;
    bool     backward = false;
    unsigned size     = 0;
    unsigned conf     = 0;
};

// Learner write and training pulse at the ports of lv_pred, and its table
struct PredCycle {
    bool     wr_valid    = false;
    uint64_t wr_pc       = 0;
    unsigned wr_type     = 0;
    bool     wr_backward = false;
    uint64_t wr_target   = 0;
    uint64_t wr_reconv   = 0;
    unsigned wr_size     = 0;

    bool     trn_valid   = false;
    uint64_t trn_pc      = 0;
    unsigned trn_slot[2] = {0, 0};
    unsigned trn_cond    = 0;
    unsigned trn_taken   = 0;
    unsigned trn_meta    = 0;
    bool     trn_div     = false;

    // Training-queue head and rename's allocations
    unsigned tq_head   = 0;
    unsigned r2_tq_new = 0;
    unsigned r2_tq_idx[DIS_N] = {};

    bool     new_valid = false;
    unsigned new_entry = 0;
    bool     inv_valid = false;
    unsigned inv_entry = 0;
    bool     flush_avoid = false;

    PredEntry entry[TABLE_N];
    uint32_t  write_mask = 0;
    uint32_t  learn_mask = 0;
    unsigned  lfsr       = 0;
    unsigned  repl       = 0;
};

class PredModel : public Unit {
public:
    PredModel() : Unit("pred") {}

    void configure();
    void step(const PortCycle& ports, const CkptTable& ckpt, const PredCycle& pred);

    const PredEntry& entry(unsigned index) const { return table_[index]; }
    unsigned         shown_conf(unsigned index) const { return shown_[index]; }
    unsigned         lfsr() const { return lfsr_; }
    unsigned         repl() const { return repl_; }
    uint32_t         learn_mask() const { return learn_mask_; }
    uint32_t         write_mask() const { return write_mask_; }
    bool             new_pending() const { return new_valid_; }
    bool             flush_avoid() const { return flush_avoid_; }
    unsigned         new_index() const { return new_entry_; }

private:
    void reset();
    void compare(uint64_t cycle, const PredCycle& pred);
    void train(uint64_t cycle, const PredCycle& pred, const PredCycle& applied);
    void learn(const PredCycle& applied, const unsigned* held);
    void diverge();

    PredEntry table_[TABLE_N];
    unsigned  lfsr_       = 0xace1;
    unsigned  repl_       = 0;
    uint32_t  learn_mask_ = 0;
    uint32_t  write_mask_ = 0;
    bool      new_valid_  = false;
    unsigned  new_entry_  = 0;
    bool      flush_avoid_ = false;

    // Learner writes and training blocks are applied in the cycle after they
    // arrive, and a trained counter reaches its flops a cycle after that
    PredCycle arrived_;
    bool      diverged_    = false;
    // Diverged blocks by training-queue entry, and whether each checkpoint's
    // block had an entry when it was dispatched
    bool      tq_div_[TQ_N]    = {};
    bool      ckpt_tq_[CKPT_N] = {};
    uint64_t  diverged_pc_ = 0;
    unsigned  shown_[TABLE_N] = {};
    bool      due_[TABLE_N]   = {};
};

} // namespace tlm
} // namespace lv

#endif
