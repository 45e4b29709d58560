// =============================================================================
// mem.cpp : sparse physical memory shared by the harness models
// =============================================================================

#include "mem.h"

#include <cstring>

namespace lv {

// =============================================================================
// Region table
// =============================================================================

void Memory::add_region(uint64_t base, uint64_t size)
{
    region_list.push_back({base, size});
}

bool Memory::is_ram(uint64_t addr, uint64_t size) const
{
    for (const Region& region : region_list) {
        if (addr >= region.base && addr - region.base < region.size &&
            size <= region.size - (addr - region.base))
            return true;
    }
    return false;
}

void Memory::clear_regions()
{
    region_list.clear();
}

// =============================================================================
// Pages
// =============================================================================

const uint8_t* Memory::find_page(uint64_t addr) const
{
    auto found = pages.find(addr / PAGE_BYTES);
    return found == pages.end() ? nullptr : found->second->data();
}

uint8_t* Memory::make_page(uint64_t addr)
{
    std::unique_ptr<Page>& page = pages[addr / PAGE_BYTES];
    if (!page)
        page = std::make_unique<Page>(PAGE_BYTES, 0);
    return page->data();
}

void Memory::clear()
{
    pages.clear();
}

// =============================================================================
// Access
// =============================================================================

void Memory::read_bytes(uint64_t addr, void* data, size_t size) const
{
    uint8_t* out = static_cast<uint8_t*>(data);
    while (size > 0) {
        uint64_t offset = addr % PAGE_BYTES;
        size_t   chunk  = PAGE_BYTES - offset;
        if (chunk > size)
            chunk = size;

        const uint8_t* page = find_page(addr);
        if (page)
            std::memcpy(out, page + offset, chunk);
        else
            std::memset(out, 0, chunk);

        out  += chunk;
        addr += chunk;
        size -= chunk;
    }
}

void Memory::write_bytes(uint64_t addr, const void* data, size_t size)
{
    const uint8_t* in = static_cast<const uint8_t*>(data);
    while (size > 0) {
        uint64_t offset = addr % PAGE_BYTES;
        size_t   chunk  = PAGE_BYTES - offset;
        if (chunk > size)
            chunk = size;

        std::memcpy(make_page(addr) + offset, in, chunk);

        in   += chunk;
        addr += chunk;
        size -= chunk;
    }
}

uint64_t Memory::read(uint64_t addr, unsigned size) const
{
    uint8_t bytes[8] = {};
    read_bytes(addr, bytes, size > 8 ? 8 : size);

    uint64_t value = 0;
    for (unsigned i = 0; i < size && i < 8; i++)
        value |= uint64_t(bytes[i]) << (8 * i);
    return value;
}

void Memory::write(uint64_t addr, uint64_t value, unsigned size)
{
    uint8_t bytes[8];
    for (unsigned i = 0; i < 8; i++)
        bytes[i] = uint8_t(value >> (8 * i));
    write_bytes(addr, bytes, size > 8 ? 8 : size);
}

} // namespace lv
