// =============================================================================
// elf.cpp : ELF64 RISC-V program loader into the shared memory
// =============================================================================

#include "elf.h"

#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>

namespace lv {

namespace {

constexpr uint16_t EM_RISCV     = 243;
constexpr uint32_t PT_LOAD      = 1;
constexpr uint32_t SHT_SYMTAB   = 2;
constexpr uint16_t ELF_EXEC     = 2;

template <typename T>
T get(const std::vector<uint8_t>& file, uint64_t offset)
{
    T value = 0;
    std::memcpy(&value, file.data() + offset, sizeof value);
    return value;
}

bool inside(const std::vector<uint8_t>& file, uint64_t offset, uint64_t size)
{
    return offset <= file.size() && size <= file.size() - offset;
}

} // namespace

uint64_t ElfImage::symbol(const std::string& name) const
{
    const auto found = symbols.find(name);
    return found == symbols.end() ? 0 : found->second;
}

bool load_elf(const std::string& path, Memory& memory, ElfImage& image, std::string& error)
{
    std::ifstream stream(path, std::ios::binary);
    if (!stream) {
        error = "cannot open " + path;
        return false;
    }
    const std::vector<uint8_t> file((std::istreambuf_iterator<char>(stream)),
                                    std::istreambuf_iterator<char>());
    image = ElfImage();

    // File header
    if (file.size() < 64 || std::memcmp(file.data(), "\x7f" "ELF", 4) != 0) {
        error = path + " is not an ELF file";
        return false;
    }
    if (file[4] != 2 || file[5] != 1) {
        error = path + " is not a little-endian ELF64 file";
        return false;
    }
    if (get<uint16_t>(file, 18) != EM_RISCV || get<uint16_t>(file, 16) != ELF_EXEC) {
        error = path + " is not a RISC-V executable";
        return false;
    }
    image.entry = get<uint64_t>(file, 24);
    const uint64_t phoff     = get<uint64_t>(file, 32);
    const uint64_t shoff     = get<uint64_t>(file, 40);
    const uint16_t phentsize = get<uint16_t>(file, 54);
    const uint16_t phnum     = get<uint16_t>(file, 56);
    const uint16_t shentsize = get<uint16_t>(file, 58);
    const uint16_t shnum     = get<uint16_t>(file, 60);

    // Program headers
    for (unsigned index = 0; index < phnum; index++) {
        const uint64_t header = phoff + uint64_t(index) * phentsize;
        if (phentsize < 56 || !inside(file, header, 56)) {
            error = path + ": program header outside the file";
            return false;
        }
        if (get<uint32_t>(file, header) != PT_LOAD)
            continue;

        ElfSegment segment;
        segment.flags  = get<uint32_t>(file, header + 4);
        const uint64_t offset = get<uint64_t>(file, header + 8);
        segment.paddr  = get<uint64_t>(file, header + 24);
        segment.filesz = get<uint64_t>(file, header + 32);
        segment.memsz  = get<uint64_t>(file, header + 40);
        if (segment.memsz == 0)
            continue;
        if (segment.filesz > segment.memsz || !inside(file, offset, segment.filesz)) {
            error = path + ": segment contents outside the file";
            return false;
        }
        if (!memory.is_ram(segment.paddr, segment.memsz)) {
            char text[128];
            std::snprintf(text, sizeof text, ": segment at 0x%llx of 0x%llx bytes is outside RAM",
                          static_cast<unsigned long long>(segment.paddr),
                          static_cast<unsigned long long>(segment.memsz));
            error = path + text;
            return false;
        }

        memory.write_bytes(segment.paddr, file.data() + offset, segment.filesz);
        const std::vector<uint8_t> zeros(segment.memsz - segment.filesz, 0);
        if (!zeros.empty())
            memory.write_bytes(segment.paddr + segment.filesz, zeros.data(), zeros.size());
        image.segments.push_back(segment);
    }
    if (image.segments.empty()) {
        error = path + " has no loadable segment";
        return false;
    }

    // Symbol table
    for (unsigned index = 0; index < shnum; index++) {
        const uint64_t header = shoff + uint64_t(index) * shentsize;
        if (shentsize < 64 || !inside(file, header, 64))
            break;
        if (get<uint32_t>(file, header + 4) != SHT_SYMTAB)
            continue;

        const uint64_t offset  = get<uint64_t>(file, header + 24);
        const uint64_t size    = get<uint64_t>(file, header + 32);
        const uint32_t link    = get<uint32_t>(file, header + 40);
        const uint64_t entsize = get<uint64_t>(file, header + 56);
        const uint64_t strhdr  = shoff + uint64_t(link) * shentsize;
        if (entsize < 24 || !inside(file, offset, size) || !inside(file, strhdr, 64))
            continue;
        const uint64_t stroff  = get<uint64_t>(file, strhdr + 24);
        const uint64_t strsize = get<uint64_t>(file, strhdr + 32);
        if (!inside(file, stroff, strsize))
            continue;

        for (uint64_t entry = offset; entry + entsize <= offset + size; entry += entsize) {
            const uint32_t name = get<uint32_t>(file, entry);
            if (name == 0 || name >= strsize)
                continue;
            const char*  text   = reinterpret_cast<const char*>(file.data() + stroff + name);
            const size_t length = strnlen(text, strsize - name);
            image.symbols[std::string(text, length)] = get<uint64_t>(file, entry + 8);
        }
    }
    return true;
}

} // namespace lv
