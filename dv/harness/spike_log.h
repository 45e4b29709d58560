// =============================================================================
// spike_log.h : Spike commit-log reader and retire-stream comparison
// =============================================================================

#ifndef LV_SPIKE_LOG_H
#define LV_SPIKE_LOG_H

#include <cstdint>
#include <string>
#include <vector>

#include "be_model.h"

namespace lv {

struct SpikeEntry {
    unsigned               line = 0;
    uint8_t                priv = 3;
    uint64_t               pc   = 0;
    uint32_t               insn = 0;
    bool                   rvc  = false;
    std::vector<RegWrite>  regs;
    std::vector<MemAccess> mems;
    std::string            text;
};

// Parse one line of --log-commits output. Returns false for lines that are
// not an instruction commit (traps, plain instruction trace, blank lines).
bool parse_spike_line(const std::string& text, SpikeEntry& entry);

class SpikeLog {
public:
    // Entries before the first one at entry_pc belong to the boot ROM and are
    // skipped. With entry_pc zero nothing is skipped.
    bool load(const std::string& path, uint64_t entry_pc, std::string& error);
    bool load_lines(const std::vector<std::string>& lines, uint64_t entry_pc, std::string& error);

    size_t            size() const { return entries.size(); }
    const SpikeEntry& at(size_t index) const { return entries[index]; }

    // Index of the first store to address, or -1
    long first_store_to(uint64_t address) const;

private:
    std::vector<SpikeEntry> entries;
};

struct CompareOptions {
    bool csr = true;
    bool mem = true;
};

// RVC instruction in its 32-bit form, or zero when the encoding is reserved
uint32_t expand_compressed(uint16_t insn);

// Line in the format of the commit log, for reports
std::string format_record(const CommitRecord& record);

class SpikeCompare {
public:
    SpikeCompare(const SpikeLog& log, uint64_t tohost, const CompareOptions& options);

    // Start again from the first entry, after a reset of the whole system
    void restart();

    // Compare the next retired instruction. Returns false on the first
    // mismatch, with both lines in message().
    bool check(const CommitRecord& record);

    // At the end of the run: the tohost store was compared, and so was every
    // entry after it, because the back end ends where Spike's slice ends
    bool check_end();

    bool               ended() const { return end_seen; }
    size_t             compared() const { return position; }
    long               end_index() const { return tohost_index; }
    const std::string& message() const { return text; }

private:
    bool mismatch(const CommitRecord& record, const std::string& what);

    const SpikeLog& log;
    uint64_t        tohost;
    CompareOptions  options;
    long            tohost_index;
    size_t          position = 0;
    bool            end_seen = false;
    std::string     text;
};

} // namespace lv

#endif
