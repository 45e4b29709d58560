// =============================================================================
// tlm_core.h : port streams, unit counts and mismatch reports
// =============================================================================

#ifndef LV_TLM_CORE_H
#define LV_TLM_CORE_H

#include <cstdint>
#include <string>
#include <vector>

namespace lv {
namespace tlm {

constexpr unsigned DIS_N = 6;
constexpr unsigned RES_N = 2;
constexpr unsigned RET_N = 6;

// Control-flow types and roles
constexpr unsigned CFI_NONE  = 0;
constexpr unsigned CFI_BR    = 1;
constexpr unsigned CFI_JAL   = 2;
constexpr unsigned CFI_CALL  = 3;
constexpr unsigned CFI_JALR  = 4;
constexpr unsigned CFI_ICALL = 5;
constexpr unsigned CFI_RET   = 6;

constexpr unsigned ROLE_NONE   = 0;
constexpr unsigned ROLE_GUARD  = 1;
constexpr unsigned ROLE_BODY   = 2;
constexpr unsigned ROLE_JUMPER = 3;

// =============================================================================
// Port streams of one cycle
// =============================================================================

struct DisSlot {
    bool     valid    = false;
    uint64_t pc       = 0;
    uint32_t insn     = 0;
    bool     rvc      = false;
    unsigned fu       = 0;
    unsigned cfi      = 0;
    unsigned br_slot  = 3;
    bool     ckpt_valid = false;
    unsigned ckpt     = 0;
    bool     tq_valid = false;
    unsigned tq_idx   = 0;
    bool     blk_end  = false;
    unsigned role     = 0;
    unsigned gtag     = 0;
    bool     path     = false;
};

struct ResSlot {
    bool     valid      = false;
    unsigned ckpt       = 0;
    unsigned tq_idx     = 0;
    bool     taken      = false;
    uint64_t target     = 0;
    bool     mispredict = false;
    bool     diverged   = false;
    bool     oldq       = false;
};

struct RetSlot {
    bool     valid      = false;
    bool     tq_valid   = false;
    unsigned tq_idx     = 0;
    bool     blk_end    = false;
    uint64_t pc         = 0;
    bool     rvc        = false;
    unsigned cfi        = 0;
    unsigned br_slot    = 3;
    bool     taken      = false;
    uint64_t target     = 0;
    bool     false_path = false;
    unsigned role       = 0;
};

struct PortCycle {
    bool     rst_n = false;
    uint64_t cycle = 0;

    bool    dis_valid = false;
    bool    dis_ready = false;
    DisSlot dis[DIS_N];

    bool     rgn_valid    = false;
    bool     rgn_ready    = false;
    unsigned rgn_gtag     = 0;
    bool     rgn_diverged = false;

    ResSlot res[RES_N];
    RetSlot ret[RET_N];

    bool     bred_valid  = false;
    unsigned bred_kind   = 0;
    uint64_t bred_target = 0;

    bool     csr_valid = false;
    bool     csr_ready = false;
    unsigned csr_addr  = 0;
    bool     csr_write = false;
    uint64_t csr_wdata = 0;

    // A group transfers unless a flush is on the ports in the same cycle
    bool dis_fire() const;
    // Back-end redirect or a flushing resolution
    bool full_flush() const;
};

// =============================================================================
// Unit bookkeeping
// =============================================================================

class Unit {
public:
    explicit Unit(const std::string& name) : name_(name) {}
    virtual ~Unit() = default;

    const std::string& name() const { return name_; }
    bool               enabled() const { return enabled_; }
    const std::string& reason() const { return reason_; }

    void enable() { enabled_ = true; }
    void disable(const std::string& reason)
    {
        enabled_ = false;
        reason_  = reason;
    }

    // Counts printed in the summary line, in the order first used
    void     count(const std::string& name, uint64_t amount = 1);
    uint64_t counted(const std::string& name) const;
    std::vector<std::pair<std::string, uint64_t>> counts() const { return counts_; }

protected:
    // Entry, field, expected and seen of a mismatch
    void mismatch(uint64_t cycle, const std::string& entry, const std::string& field, uint64_t expected,
                  uint64_t seen, const std::string& context = "");

private:
    std::string name_;
    bool        enabled_ = false;
    std::string reason_  = "not attached";
    std::vector<std::pair<std::string, uint64_t>> counts_;
};

// First mismatch of the run, and how many followed
struct Verdict {
    bool        failed = false;
    std::string first;
    uint64_t    total  = 0;
    void record(const std::string& text);
    void clear() { *this = Verdict(); }
};

Verdict& verdict();

std::string hex(uint64_t value);

// Bits [low, low + width) of a vector of 32-bit words
uint64_t field(const uint32_t* words, unsigned low, unsigned width);

} // namespace tlm
} // namespace lv

#endif
