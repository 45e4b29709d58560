// =============================================================================
// ptw_model.h : Sv39 and Sv48 page-table walker on the PTW port
// =============================================================================

#ifndef LV_PTW_MODEL_H
#define LV_PTW_MODEL_H

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "mem.h"

namespace lv {

struct PtwRequest {
    bool     valid = false;
    uint64_t vaddr = 0;
    uint64_t satp  = 0;
    uint8_t  priv  = 0;
};

struct PtwResponse {
    bool     req_ready = false;
    bool     valid     = false;
    uint64_t ppn       = 0;
    uint8_t  level     = 0;
    uint8_t  perm      = 0;
    bool     pf        = false;
    bool     af        = false;
};

// Outcome of one walk, also used directly by the unit tests
struct WalkResult {
    bool     pf    = false;
    bool     af    = false;
    uint64_t ppn   = 0;
    unsigned level = 0;
    uint8_t  perm  = 0;
    unsigned reads = 0;
};

struct PtwConfig {
    unsigned latency_per_level = 4;
    unsigned jitter            = 0;
    unsigned ready_percent     = 100;
    uint64_t seed              = 1;
};

struct PtwStats {
    uint64_t walks        = 0;
    uint64_t page_faults  = 0;
    uint64_t access_faults = 0;
};

// Walk the tables of satp for vaddr, returning the leaf as found
WalkResult walk_page_table(const Memory& memory, uint64_t satp, uint64_t vaddr);

class PtwModel {
public:
    PtwModel(const Memory& memory, const PtwConfig& config);

    void reset();

    const PtwResponse& out() const { return drive; }
    void               clock(const PtwRequest& request);

    bool busy() const { return pending; }
    bool request_fired() const { return req_fire; }

    bool                            failed() const { return !error_list.empty(); }
    const std::vector<std::string>& errors() const { return error_list; }
    const PtwStats&                 stats() const { return counters; }

private:
    void error(const std::string& text);

    const Memory&            memory;
    PtwConfig                config;
    std::mt19937_64          rng;
    PtwResponse              drive;
    bool                     pending  = false;
    bool                     req_fire = false;
    uint64_t                 due      = 0;
    uint64_t                 now      = 0;
    WalkResult               result;
    std::vector<std::string> error_list;
    PtwStats                 counters;
};

} // namespace lv

#endif
