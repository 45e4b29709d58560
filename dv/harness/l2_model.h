// =============================================================================
// l2_model.h : AXI4 read slave serving instruction-cache line fills
// =============================================================================

#ifndef LV_L2_MODEL_H
#define LV_L2_MODEL_H

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "mem.h"

namespace lv {

// Master side of the AXI read port, as driven by the block
struct AxiMasterOut {
    bool     arvalid = false;
    uint8_t  arid    = 0;
    uint64_t araddr  = 0;
    uint8_t  arlen   = 0;
    uint8_t  arsize  = 0;
    uint8_t  arburst = 0;
    uint8_t  arprot  = 0;
    bool     rready  = false;
};

// Slave side, as driven by the model
struct AxiSlaveOut {
    bool    arready  = false;
    bool    rvalid   = false;
    uint8_t rid      = 0;
    uint8_t rdata[16] = {};
    uint8_t rresp    = 0;
    bool    rlast    = false;
};

struct L2Config {
    unsigned latency        = 12;
    unsigned jitter         = 0;
    unsigned arready_percent = 100;
    unsigned rgap_percent   = 0;
    bool     reorder        = true;
    bool     interleave     = true;
    uint64_t seed           = 1;
};

struct L2Stats {
    uint64_t bursts      = 0;
    uint64_t beats       = 0;
    uint64_t errors      = 0;
    uint64_t interleaved = 0;
    uint64_t reordered   = 0;
};

class L2Model {
public:
    static constexpr unsigned ID_N       = 8;
    static constexpr unsigned LINE_BYTES = 64;
    static constexpr unsigned BEAT_BYTES = 16;
    static constexpr unsigned BEATS      = LINE_BYTES / BEAT_BYTES;

    L2Model(const Memory& memory, const L2Config& config);

    void reset();

    // Outputs of the current cycle
    const AxiSlaveOut& out() const { return drive; }

    // Clock edge with the block's outputs of the current cycle
    void clock(const AxiMasterOut& master);

    // Address accepted in the cycle that just ended, for the monitors
    bool     ar_fired() const { return ar_fire; }
    uint64_t ar_addr() const { return ar_fire_addr; }
    bool     r_fired() const { return r_fire; }
    uint64_t r_addr() const { return r_fire_addr; }
    unsigned outstanding() const;

    bool                            failed() const { return !error_list.empty(); }
    const std::vector<std::string>& errors() const { return error_list; }
    const L2Stats&                  stats() const { return counters; }

private:
    struct Burst {
        bool     busy      = false;
        uint64_t addr      = 0;
        uint64_t due       = 0;
        uint64_t order     = 0;
        unsigned beat      = 0;
        bool     error     = false;
        uint8_t  data[LINE_BYTES] = {};
    };

    void     error(const std::string& text);
    unsigned pick_burst();
    void     load_beat(unsigned id);
    bool     chance(unsigned percent);

    const Memory&            memory;
    L2Config                 config;
    std::mt19937_64          rng;
    Burst                    burst[ID_N];
    AxiSlaveOut              drive;
    uint64_t                 now          = 0;
    uint64_t                 accept_count = 0;
    int                      last_id      = -1;
    bool                     ar_fire      = false;
    uint64_t                 ar_fire_addr = 0;
    bool                     r_fire       = false;
    uint64_t                 r_fire_addr  = 0;
    std::vector<std::string> error_list;
    L2Stats                  counters;
};

} // namespace lv

#endif
