// =============================================================================
// elf.h : ELF64 RISC-V program loader into the shared memory
// =============================================================================

#ifndef LV_ELF_H
#define LV_ELF_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "mem.h"

namespace lv {

struct ElfSegment {
    uint64_t paddr    = 0;
    uint64_t filesz   = 0;
    uint64_t memsz    = 0;
    uint32_t flags    = 0;
};

struct ElfImage {
    uint64_t                        entry = 0;
    std::vector<ElfSegment>         segments;
    std::map<std::string, uint64_t> symbols;

    bool     has_symbol(const std::string& name) const { return symbols.count(name) != 0; }
    uint64_t symbol(const std::string& name) const;
};

// Read the file, copy every PT_LOAD segment to its physical address and zero
// the rest of its memory size. Segments must lie in RAM regions of memory.
bool load_elf(const std::string& path, Memory& memory, ElfImage& image, std::string& error);

} // namespace lv

#endif
