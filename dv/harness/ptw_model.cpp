// =============================================================================
// ptw_model.cpp : Sv39 and Sv48 page-table walker on the PTW port
// =============================================================================

#include "ptw_model.h"

#include <cstdio>

namespace lv {

namespace {

constexpr uint64_t PTE_V = 1u << 0;
constexpr uint64_t PTE_R = 1u << 1;
constexpr uint64_t PTE_W = 1u << 2;
constexpr uint64_t PTE_X = 1u << 3;
constexpr uint64_t PTE_U = 1u << 4;
constexpr uint64_t PTE_A = 1u << 6;
constexpr uint64_t PTE_D = 1u << 7;

constexpr unsigned SATP_MODE_SHIFT = 60;
constexpr unsigned SATP_SV39       = 8;
constexpr unsigned SATP_SV48       = 9;
constexpr uint64_t SATP_PPN_MASK   = (uint64_t(1) << 44) - 1;

constexpr unsigned PTE_PPN_SHIFT   = 10;
constexpr uint64_t PTE_PPN_MASK    = (uint64_t(1) << 44) - 1;

// Bits 63:54 (N, PBMT and reserved) must be zero without Svnapot and Svpbmt
constexpr uint64_t PTE_HIGH_MASK   = ~((uint64_t(1) << 54) - 1);

} // namespace

WalkResult walk_page_table(const Memory& memory, uint64_t satp, uint64_t vaddr)
{
    WalkResult result;
    const unsigned mode = unsigned(satp >> SATP_MODE_SHIFT);
    unsigned levels;
    if (mode == SATP_SV39)
        levels = 3;
    else if (mode == SATP_SV48)
        levels = 4;
    else {
        result.pf = true;
        return result;
    }

    // Canonical form of the virtual address
    const unsigned va_bits = 12 + 9 * levels;
    const int64_t  top     = int64_t(vaddr) >> (va_bits - 1);
    if (top != 0 && top != -1) {
        result.pf = true;
        return result;
    }

    uint64_t table = (satp & SATP_PPN_MASK) << 12;
    for (int level = int(levels) - 1; level >= 0; level--) {
        const uint64_t vpn  = (vaddr >> (12 + 9 * level)) & 0x1ff;
        const uint64_t addr = table + vpn * 8;
        if (!memory.is_ram(addr, 8)) {
            result.af = true;
            return result;
        }
        const uint64_t pte = memory.read(addr, 8);
        result.reads++;

        if (!(pte & PTE_V) || ((pte & PTE_W) && !(pte & PTE_R)) || (pte & PTE_HIGH_MASK)) {
            result.pf = true;
            return result;
        }

        const uint64_t ppn = (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK;
        if (pte & (PTE_R | PTE_X)) {
            result.ppn   = ppn;
            result.level = unsigned(level);
            result.perm  = uint8_t(pte & 0xff);
            return result;
        }

        // Pointer to the next level: D, A and U are reserved
        if (pte & (PTE_D | PTE_A | PTE_U)) {
            result.pf = true;
            return result;
        }
        table = ppn << 12;
    }

    result.pf = true;
    return result;
}

PtwModel::PtwModel(const Memory& memory_in, const PtwConfig& config_in)
    : memory(memory_in), config(config_in), rng(config_in.seed ^ 0x5054574d4f44ULL)
{
    reset();
}

void PtwModel::reset()
{
    drive    = PtwResponse();
    pending  = false;
    req_fire = false;
    due      = 0;
}

void PtwModel::error(const std::string& text)
{
    if (error_list.size() < 20)
        error_list.push_back("cycle " + std::to_string(now) + ": " + text);
}

void PtwModel::clock(const PtwRequest& request)
{
    req_fire = false;

    // A response is valid for exactly one cycle
    if (drive.valid)
        pending = false;

    if (drive.req_ready && request.valid) {
        req_fire = true;
        if (pending) {
            char text[96];
            std::snprintf(text, sizeof text, "walk request for 0x%llx while a walk is outstanding",
                          static_cast<unsigned long long>(request.vaddr));
            error(text);
        } else {
            // Bare mode, M mode and non-canonical addresses never reach the walker
            const unsigned mode = unsigned(request.satp >> SATP_MODE_SHIFT);
            char           text[96];
            if (mode != SATP_SV39 && mode != SATP_SV48) {
                std::snprintf(text, sizeof text, "walk request with satp mode %u", mode);
                error(text);
            } else {
                const unsigned va_bits = mode == SATP_SV39 ? 39 : 48;
                const int64_t  top     = int64_t(request.vaddr) >> (va_bits - 1);
                if (top != 0 && top != -1) {
                    std::snprintf(text, sizeof text, "walk request for non-canonical 0x%llx",
                                  static_cast<unsigned long long>(request.vaddr));
                    error(text);
                }
            }
            if (request.priv == 3)
                error("walk request in M mode");
            result  = walk_page_table(memory, request.satp, request.vaddr);
            pending = true;
            due     = now + 1 + config.latency_per_level * (result.reads ? result.reads : 1) +
                  (config.jitter ? rng() % (config.jitter + 1) : 0);
            counters.walks++;
            counters.page_faults += result.pf;
            counters.access_faults += result.af;
        }
    }

    now++;

    drive           = PtwResponse();
    drive.req_ready = config.ready_percent >= 100 || (rng() % 100) < config.ready_percent;
    if (pending && now >= due) {
        drive.valid = true;
        drive.pf    = result.pf;
        drive.af    = result.af;
        if (!result.pf && !result.af) {
            drive.ppn   = result.ppn;
            drive.level = uint8_t(result.level);
            drive.perm  = result.perm;
        }
    }
}

} // namespace lv
