// =============================================================================
// mem.h : sparse physical memory shared by the harness models
// =============================================================================
//
// One Memory object holds the physical address space of a test. The ELF
// loader declares the RAM regions and fills them, the L2 model reads lines
// for the instruction cache, the walker model reads page-table entries, and
// the back-end model loads, stores and performs AMOs.
//
//   lv::Memory mem;
//   mem.add_region(0x80000000, 0x80000000);        // RAM, 2 GiB at 2 GiB
//   mem.write_bytes(paddr, data, size);            // ELF segments
//   uint64_t pte = mem.read(paddr, 8);             // any width 1..8
//   mem.read_bytes(line_addr, beat, 16);           // line fills
//
// Bytes never written read as zero. Accesses are little-endian and may be
// unaligned or cross pages. read() and write() do not check regions, so the
// caller asks is_ram() first where an access fault is possible.

#ifndef LV_MEM_H
#define LV_MEM_H

#include <cstddef>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace lv {

class Memory {
public:
    static constexpr uint64_t PAGE_BYTES = 4096;

    // Region table
    void add_region(uint64_t base, uint64_t size);
    bool is_ram(uint64_t addr, uint64_t size = 1) const;
    void clear_regions();

    struct Region {
        uint64_t base;
        uint64_t size;
    };
    const std::vector<Region>& regions() const { return region_list; }

    // Scalar access, size 1..8
    uint64_t read(uint64_t addr, unsigned size) const;
    void     write(uint64_t addr, uint64_t value, unsigned size);

    // Block access
    void read_bytes(uint64_t addr, void* data, size_t size) const;
    void write_bytes(uint64_t addr, const void* data, size_t size);

    // Contents
    void   clear();
    size_t page_count() const { return pages.size(); }

private:
    using Page = std::vector<uint8_t>;

    const uint8_t* find_page(uint64_t addr) const;
    uint8_t*       make_page(uint64_t addr);

    std::unordered_map<uint64_t, std::unique_ptr<Page>> pages;
    std::vector<Region>                                  region_list;
};

} // namespace lv

#endif
