// =============================================================================
// tlm_bpd.h : direction predictor model
// =============================================================================

#ifndef LV_TLM_BPD_H
#define LV_TLM_BPD_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tlm_core.h"

namespace lv {
namespace tlm {

constexpr unsigned BIM_SETS     = 4096;
constexpr unsigned TAGE_MAX     = 8;
constexpr unsigned TAGE_SETS    = 1024;
constexpr unsigned LOOP_N       = 32;
constexpr unsigned LOOP_UNKNOWN = 1023;
constexpr unsigned QUEUE_N      = 4;
constexpr unsigned META_W       = 8;
constexpr unsigned HIST_W       = 10;

using Meta = std::array<uint32_t, META_W>;

struct LoopEntry {
    bool     valid = false;
    unsigned tag   = 0;
    unsigned slot  = 0;
    bool     dir   = false;
    unsigned trip  = 0;
    unsigned spec  = 0;
    unsigned cmt   = 0;
    unsigned conf  = 0;
    unsigned age   = 0;
    bool     sync  = false;
    bool     gen   = false;
};

// Signals of lv_bpd in one cycle, ports first, then the observation point
struct BpdCycle {
    bool     p0_valid  = false;
    uint64_t p0_pc     = 0;
    unsigned taken_p1  = 0;
    unsigned taken_p2  = 0;
    Meta     meta_p2   = {};
    uint32_t hist_p2[HIST_W] = {};  // 319 bits
    bool     steal     = false;
    bool     upd_valid = false;
    bool     upd_ready = false;
    uint64_t upd_pc    = 0;
    Meta     upd_meta  = {};
    unsigned upd_cond  = 0;
    unsigned upd_taken = 0;
    bool     upd_lost  = false;

    bool     bim_we   = false;
    unsigned bim_set  = 0;
    unsigned bim_data = 0;
    unsigned tage_we  = 0;
    unsigned tage_set[TAGE_MAX]      = {};
    unsigned tage_data[TAGE_MAX][2]  = {};
    unsigned u_we     = 0;
    unsigned u_data[TAGE_MAX] = {};
    bool     sweep    = false;
    unsigned use_alt  = 0;
    unsigned lfsr     = 0;
    LoopEntry loop[LOOP_N];

    // Repair and restore inputs, loop field of the checkpoint only
    bool     fix_valid   = false;
    unsigned fix_loop    = 0;
    unsigned fix_shift   = 0;
    unsigned fix_bits    = 0;
    bool     cmt_restore = false;
};

// Configuration of the build under test
struct BpdConfig {
    unsigned tage_num = 0;     // 0 when only the bimodal table is built
    bool     observe  = false; // observation point of the table writes present
    bool     lost     = false; // lv_bpd_upd_lost predicted and compared, else taken as seen
};

class BpdModel : public Unit {
public:
    BpdModel() : Unit("bpd") {}

    void configure(const BpdConfig& config);
    void step(const PortCycle& ports, const BpdCycle& bpd);

    // Word of a queued table write
    struct TageWrite {
        unsigned set     = 0;
        bool     we[3]   = {false, false, false};
        unsigned word[3] = {0, 0, 0};
    };
    struct BimWrite {
        unsigned set  = 0;
        unsigned data = 0;
    };

    // Expected writes of one update, exposed for the self-test
    struct Training {
        bool      bim_we = false;
        BimWrite  bim;
        bool      tage_valid[TAGE_MAX] = {};
        TageWrite tage[TAGE_MAX];
    };
    Training train(uint64_t pc, const Meta& meta, unsigned cond, unsigned taken, bool lost = false);

    unsigned  use_alt() const { return use_alt_; }
    unsigned  lfsr() const { return lfsr_; }
    const LoopEntry& loop(unsigned index) const { return loop_[index]; }
    bool      sweeping() const { return sweep_active_; }

private:
    struct Cell {
        unsigned word  = 0;
        bool     known = false;
    };

    // A block read in p0, checked in p1 and p2
    struct Read {
        bool     valid = false;
        uint64_t cycle = 0;
        uint64_t pc    = 0;
        unsigned bim_set = 0;
        Cell     bim;
        unsigned index[TAGE_MAX] = {};
        unsigned tag[TAGE_MAX]   = {};
        Cell     entry[TAGE_MAX][2];
        Cell     useful[TAGE_MAX];
        bool     loop_conf[2] = {false, false};
        unsigned use_alt      = 8;
    };

    // A retired block waiting for its update
    struct Block {
        uint64_t first_pc   = 0;
        unsigned cond       = 0;
        unsigned taken      = 0;
        uint64_t dispatched = 0;
        uint64_t retired    = 0;
        bool     dropped_ok = false;
        bool     lost       = false;
    };
    struct Open {
        bool     valid    = false;
        uint64_t first_pc = 0;
        unsigned cond     = 0;
        unsigned taken    = 0;
    };

    void reset();
    void check_flops(uint64_t cycle, const BpdCycle& bpd);
    void retire(const PortCycle& ports);
    void read_p0(uint64_t cycle, const BpdCycle& bpd);
    void check_p1(uint64_t cycle, const BpdCycle& bpd);
    void check_p2(uint64_t cycle, const BpdCycle& bpd);
    void writes(uint64_t cycle, const BpdCycle& bpd);
    void update(uint64_t cycle, const BpdCycle& bpd);
    void train_loop(uint64_t pc, const Meta& meta, unsigned cond, unsigned taken, bool lost);
    void repair_loop(const BpdCycle& bpd, const LoopEntry* start);
    int  loop_hit(uint64_t pc, unsigned slot) const;
    bool copy_flushed(const Block& block) const;
    void release_kept();
    unsigned queue_max() const;

    BpdConfig config_;

    Cell bim_[BIM_SETS];
    std::vector<Cell> entry_[TAGE_MAX][2];
    std::vector<Cell> useful_[TAGE_MAX];

    std::deque<BimWrite>  bim_queue_;
    std::deque<TageWrite> tage_queue_[TAGE_MAX];

    unsigned  use_alt_ = 8;
    unsigned  lfsr_    = 0xace1;
    unsigned  updates_ = 0;
    bool      sweep_active_ = false;
    bool      reset_sweep_  = false;
    bool      flush_q_[2]   = {false, false};
    unsigned  sweep_set_    = 0;
    LoopEntry loop_[LOOP_N];

    Read pipe_[3];

    std::map<unsigned, uint64_t> dispatch_cycle_;
    bool     last_dis_tq_ = false;
    unsigned last_dis_idx_ = 0;
    std::deque<uint64_t> flushes_;
    std::map<unsigned, Open> open_;
    std::deque<Block> blocks_;
    bool kept_open_ = false;
    bool kept_seen_ = false;

    // Lost branches not yet recorded in a block, and dropped copies not yet
    // passed to a direction update
    bool lost_pending_ = false;
    bool lost_carry_   = false;

    std::map<uint64_t, std::vector<std::pair<Meta, uint64_t>>> produced_;
};

// Index and tag hashes of the specification
unsigned bim_index(uint64_t pc);
unsigned tage_index(uint64_t pc, unsigned fold_index);
unsigned tage_tag(uint64_t pc, unsigned fold_tag1, unsigned fold_tag2);
unsigned lfsr_next(unsigned value);

} // namespace tlm
} // namespace lv

#endif
