// =============================================================================
// tlm_core.cpp : port streams, unit counts and mismatch reports
// =============================================================================

#include "tlm_core.h"

#include <algorithm>
#include <cstdio>

namespace lv {
namespace tlm {

bool PortCycle::dis_fire() const
{
    return dis_valid && dis_ready && !full_flush();
}

bool PortCycle::full_flush() const
{
    if (bred_valid)
        return true;
    for (const ResSlot& slot : res)
        if (slot.valid && (slot.mispredict || slot.diverged))
            return true;
    return false;
}

void Unit::count(const std::string& name, uint64_t amount)
{
    for (auto& entry : counts_)
        if (entry.first == name) {
            entry.second += amount;
            return;
        }
    counts_.emplace_back(name, amount);
}

uint64_t Unit::counted(const std::string& name) const
{
    for (const auto& entry : counts_)
        if (entry.first == name)
            return entry.second;
    return 0;
}

void Unit::mismatch(uint64_t cycle, const std::string& entry, const std::string& field, uint64_t expected,
                    uint64_t seen, const std::string& context)
{
    std::string text = name_ + " cycle " + std::to_string(cycle) + ": " + entry + " field " + field +
                       " expected " + hex(expected) + " seen " + hex(seen);
    if (!context.empty())
        text += " (" + context + ")";
    count("mismatches");
    verdict().record(text);
}

void Verdict::record(const std::string& text)
{
    total++;
    // The first few go to the log, the first one is the verdict
    if (total <= 20)
        std::printf("TLM MISMATCH %s\n", text.c_str());
    if (!failed) {
        failed = true;
        first  = text;
    }
}

Verdict& verdict()
{
    static Verdict state;
    return state;
}

std::string hex(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
}

// Whole words at a time, at most three for a 64-bit field
uint64_t field(const uint32_t* words, unsigned low, unsigned width)
{
    uint64_t value = 0;
    for (unsigned done = 0; done < width;) {
        const unsigned position = low + done;
        const unsigned shift    = position % 32;
        const unsigned take     = std::min(32 - shift, width - done);
        const uint64_t bits     = uint64_t(words[position / 32] >> shift) & ((uint64_t(1) << take) - 1);
        value |= bits << done;
        done += take;
    }
    return value;
}

} // namespace tlm
} // namespace lv
