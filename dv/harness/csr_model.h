// =============================================================================
// csr_model.h : control-register requester and register-map model
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <utility>
#include <vector>

// Block outputs of the control-register port in one cycle
struct CsrPort {
    bool     req_ready  = false;
    bool     resp_valid = false;
    bool     resp_err   = false;
    uint64_t resp_rdata = 0;
};

// Misprediction counter that a checkpoint's control-flow type selects
enum class CsrMispredict { NONE, COND, IND, RET };

// Events of one cycle that the testbench sees at the ports, one field a counter
struct CsrEvents {
    unsigned dispatched = 0;
    unsigned retired    = 0;
    unsigned mis_cond   = 0;
    unsigned mis_ind    = 0;
    unsigned mis_ret    = 0;
    unsigned rdr_be     = 0;
    unsigned rdr_res    = 0;
    unsigned flush      = 0;
    unsigned ic_miss    = 0;
    unsigned itlb_miss  = 0;
    unsigned stall_be   = 0;
    unsigned rgn_close  = 0;
    unsigned rgn_div    = 0;
    unsigned false_path = 0;

    // The back end's free-register counts allow a rename stall
    unsigned stall_preg_possible = 0;

    // Offers that a flush keeps from transferring, and counted mispredicted
    // swaps, reported so that a run can show it met them
    unsigned dropped_groups   = 0;
    unsigned dropped_statuses = 0;
    unsigned swap_mispredicts = 0;

    // Flush-avoided pulse of the previous cycle, known a cycle late from the
    // predication-table model
    bool     flush_avoid_known = false;
    unsigned flush_avoid_late  = 0;

    // Micro-op cache events, when the harness knows them
    bool     uc_known     = false;
    unsigned uc_hit       = 0;
    unsigned uc_miss      = 0;
    unsigned uc_blk_cache = 0;
    unsigned uc_blk_fetch = 0;
    unsigned uc_build     = 0;
    unsigned uc_drop      = 0;
    unsigned uc_inval     = 0;
};

// Register map as the interface specification gives it
namespace csr_map {

constexpr unsigned CTL_N    = 8;
constexpr unsigned CNT_BASE = 0x100;
constexpr unsigned CNT_N    = 33;

struct Control {
    const char* name;
    uint64_t    reset;
    uint64_t    low;
    uint64_t    high;
};

// Address is the index. CTL_PRED_EN and CTL_UOPC_EN keep bit 0 and are not
// clamped.
const Control CONTROL[CTL_N] = {
    {"CTL_PRED_EN",    1,  0,  1},
    {"CTL_BODY_MAX",   32, 8,  32},
    {"CTL_LEARN_WIN",  32, 8,  32},
    {"CTL_CRIT_WIN",   14, 10, 20},
    {"CTL_EPOCH_LEN",  2,  0,  4},
    {"CTL_THR_SHIFT",  5,  1,  7},
    {"CTL_THR_PERIOD", 8,  1,  15},
    {"CTL_UOPC_EN",    1,  0,  1},
};

enum Counter {
    CYCLES, DISPATCHED, RETIRED, FETCH, MIS_COND, MIS_IND, MIS_RET, RDR_BE, RDR_RES, RDR_PD,
    RDR_P2, RDR_P1, FLUSH, IC_MISS, IC_PREFETCH, ITLB_MISS, STALL_BE, STALL_PREG, STALL_CKPT,
    STALL_GTAG, RGN_OPEN, RGN_CLOSE, RGN_DIV, FALSE_PATH, FLUSH_AVOID, THR_MOVE, UC_HIT, UC_MISS,
    UC_BLK_CACHE, UC_BLK_FETCH, UC_BUILD, UC_DROP, UC_INVAL
};

const char* const COUNTER_NAME[CNT_N] = {
    "CNT_CYCLES", "CNT_DISPATCHED", "CNT_RETIRED", "CNT_FETCH", "CNT_MIS_COND", "CNT_MIS_IND",
    "CNT_MIS_RET", "CNT_RDR_BE", "CNT_RDR_RES", "CNT_RDR_PD", "CNT_RDR_P2", "CNT_RDR_P1",
    "CNT_FLUSH", "CNT_IC_MISS", "CNT_IC_PREFETCH", "CNT_ITLB_MISS", "CNT_STALL_BE",
    "CNT_STALL_PREG", "CNT_STALL_CKPT", "CNT_STALL_GTAG", "CNT_RGN_OPEN", "CNT_RGN_CLOSE",
    "CNT_RGN_DIV", "CNT_FALSE_PATH", "CNT_FLUSH_AVOID", "CNT_THR_MOVE", "CNT_UC_HIT",
    "CNT_UC_MISS", "CNT_UC_BLK_CACHE", "CNT_UC_BLK_FETCH", "CNT_UC_BUILD", "CNT_UC_DROP",
    "CNT_UC_INVAL",
};

uint64_t clamp(unsigned address, uint64_t value);

} // namespace csr_map

// Drives the control-register port: set-up writes after reset, an optional
// sweep over the map, then random requests, each response checked
class CsrRequester {
public:
    struct Request {
        bool     valid = false;
        uint16_t addr  = 0;
        bool     write = false;
        uint64_t wdata = 0;
    };

    unsigned    rate        = 0;
    bool        sweep       = false;
    bool        ctl_writes  = false;
    std::string error_text;

    void seed(uint64_t value) { rng.seed(value ^ 0x435352ULL); }

    // Writes issued after every reset, before the back end starts
    void setup(const std::vector<std::pair<uint16_t, uint64_t>>& writes) { setup_writes = writes; }

    void reset(bool first_access);

    // The back end is held until the set-up writes have their responses
    bool holding() const { return hold; }

    const Request& out() const { return drive; }

    void clock(const CsrPort& port, const CsrEvents& events);

    std::string report() const;

private:
    struct Expect {
        uint64_t cycle;
        uint16_t addr;
        bool     write;
        bool     err;
        bool     exact;
        uint64_t value;
        uint64_t ceiling;
        uint64_t stamp;
        bool     moved;
        bool     setup;
    };

    void     issue();
    void     plan_sweep();
    void     accept(const Request& request);
    void     check(const Expect& expect, const CsrPort& port);
    void     add_events(const CsrEvents& events);
    void     add_late(const CsrEvents& events);
    bool     exact_counter(unsigned index) const;
    void     fail(const std::string& text);

    std::mt19937_64                           rng;
    std::vector<std::pair<uint16_t, uint64_t>> setup_writes;
    std::deque<Request>                       script;
    std::deque<Expect>                        expects;
    Request                                   drive;
    bool                                      hold = false;
    size_t                                    setup_left = 0;
    size_t                                    setup_accepts = 0;
    uint64_t                                  cycle = 0;

    // Model state
    uint64_t control[csr_map::CTL_N] = {};
    uint64_t counter[csr_map::CNT_N] = {};
    uint64_t floor[csr_map::CNT_N]   = {};
    uint64_t ceiling[csr_map::CNT_N] = {};
    bool     write_now[csr_map::CNT_N] = {};
    bool     write_last[csr_map::CNT_N] = {};
    bool     flush_avoid_known = false;
    bool     uc_known = false;
    uint64_t written[csr_map::CNT_N]   = {};
    bool     moved[csr_map::CNT_N]     = {};   // events since the last write or reset

    // Statistics
    uint64_t reads = 0, writes = 0, errors = 0, exact_checks = 0;
    uint64_t event_checks[csr_map::CNT_N] = {};   // exact reads after an event
    uint64_t dropped_groups = 0, dropped_statuses = 0, swap_mispredicts = 0;
};
