// =============================================================================
// spike_log.cpp : Spike commit-log reader and retire-stream comparison
// =============================================================================

#include "spike_log.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace lv {

namespace {

bool parse_hex(const std::string& token, uint64_t& value, unsigned* digits = nullptr)
{
    if (token.size() < 3 || token[0] != '0' || token[1] != 'x')
        return false;
    char* end = nullptr;
    value     = std::strtoull(token.c_str() + 2, &end, 16);
    if (*end != '\0')
        return false;
    if (digits)
        *digits = unsigned(token.size() - 2);
    return true;
}

bool parse_register(const std::string& token, RegWrite& write)
{
    if (token.size() < 2)
        return false;
    const char kind = token[0];
    if (kind != 'x' && kind != 'f' && kind != 'c')
        return false;
    size_t digits = 1;
    while (digits < token.size() && token[digits] >= '0' && token[digits] <= '9')
        digits++;
    if (digits == 1)
        return false;
    if (kind == 'c' ? (digits == token.size() || token[digits] != '_') : digits != token.size())
        return false;
    write.kind  = kind;
    write.index = uint16_t(std::strtoul(token.c_str() + 1, nullptr, 10));
    return true;
}

// Register writes that the comparison looks at, in a fixed order
std::vector<RegWrite> compared_regs(const std::vector<RegWrite>& regs, bool csr)
{
    std::vector<RegWrite> list;
    for (const auto& write : regs) {
        if (write.kind == 'x' && write.index == 0)
            continue;
        if (write.kind == 'c' && !csr)
            continue;
        list.push_back(write);
    }
    std::stable_sort(list.begin(), list.end(), [](const RegWrite& a, const RegWrite& b) {
        return a.kind != b.kind ? a.kind < b.kind : a.index < b.index;
    });
    return list;
}

// Instruction formats
uint32_t type_i(unsigned opcode, unsigned funct3, unsigned rd, unsigned rs1, int32_t imm)
{
    return (uint32_t(imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t type_s(unsigned opcode, unsigned funct3, unsigned rs1, unsigned rs2, int32_t imm)
{
    return (uint32_t((imm >> 5) & 0x7f) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
           (uint32_t(imm & 0x1f) << 7) | opcode;
}

uint32_t type_r(unsigned opcode, unsigned funct3, unsigned funct7, unsigned rd, unsigned rs1,
                unsigned rs2)
{
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t type_b(unsigned funct3, unsigned rs1, unsigned rs2, int32_t imm)
{
    const uint32_t value = uint32_t(imm);
    return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3f) << 25) | (rs2 << 20) |
           (rs1 << 15) | (funct3 << 12) | (((value >> 1) & 0xf) << 8) |
           (((value >> 11) & 1) << 7) | 0x63;
}

uint32_t type_j(unsigned rd, int32_t imm)
{
    const uint32_t value = uint32_t(imm);
    return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3ff) << 21) |
           (((value >> 11) & 1) << 20) | (((value >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}

unsigned bit(uint32_t value, unsigned index)
{
    return (value >> index) & 1;
}

unsigned bits(uint32_t value, unsigned high, unsigned low)
{
    return (value >> low) & ((1u << (high - low + 1)) - 1);
}

int32_t sign(uint32_t value, unsigned width)
{
    const uint32_t top = 1u << (width - 1);
    return int32_t((value ^ top) - top);
}

constexpr unsigned OP_LOAD    = 0x03;
constexpr unsigned OP_LOAD_FP = 0x07;
constexpr unsigned OP_IMM     = 0x13;
constexpr unsigned OP_IMM_32  = 0x1b;
constexpr unsigned OP_STORE   = 0x23;
constexpr unsigned OP_STORE_FP = 0x27;
constexpr unsigned OP_REG     = 0x33;
constexpr unsigned OP_LUI     = 0x37;
constexpr unsigned OP_REG_32  = 0x3b;
constexpr unsigned OP_JALR    = 0x67;

} // namespace

// =============================================================================
// Log lines
// =============================================================================

bool parse_spike_line(const std::string& text, SpikeEntry& entry)
{
    std::istringstream stream(text);
    std::string        token;
    if (!(stream >> token) || token != "core")
        return false;
    if (!(stream >> token) || token.empty() || token.back() != ':')
        return false;

    std::string priv;
    if (!(stream >> priv) || priv.size() != 1 || priv[0] < '0' || priv[0] > '3')
        return false;

    uint64_t value;
    if (!(stream >> token) || !parse_hex(token, value))
        return false;
    entry.pc = value;

    if (!(stream >> token) || token.size() < 5 || token.front() != '(' || token.back() != ')')
        return false;
    if (!parse_hex(token.substr(1, token.size() - 2), value))
        return false;

    entry.priv = uint8_t(priv[0] - '0');
    entry.insn = uint32_t(value);
    entry.rvc  = (entry.insn & 3) != 3;
    entry.regs.clear();
    entry.mems.clear();
    entry.text = text;

    std::vector<std::string> rest;
    while (stream >> token)
        rest.push_back(token);

    for (size_t index = 0; index < rest.size(); index++) {
        if (rest[index] == "mem") {
            MemAccess access;
            if (index + 1 >= rest.size() || !parse_hex(rest[index + 1], access.addr))
                return false;
            index++;
            unsigned digits;
            if (index + 1 < rest.size() && parse_hex(rest[index + 1], value, &digits)) {
                access.write = true;
                access.value = value;
                access.size  = digits / 2;
                index++;
            }
            entry.mems.push_back(access);
            continue;
        }
        RegWrite write;
        if (!parse_register(rest[index], write) || index + 1 >= rest.size() ||
            !parse_hex(rest[index + 1], write.value))
            return false;
        entry.regs.push_back(write);
        index++;
    }
    return true;
}

bool SpikeLog::load(const std::string& path, uint64_t entry_pc, std::string& error)
{
    std::ifstream stream(path);
    if (!stream) {
        error = "cannot open Spike log " + path;
        return false;
    }
    std::vector<std::string> lines;
    std::string              line;
    while (std::getline(stream, line))
        lines.push_back(line);
    return load_lines(lines, entry_pc, error);
}

bool SpikeLog::load_lines(const std::vector<std::string>& lines, uint64_t entry_pc,
                          std::string& error)
{
    entries.clear();
    bool started = entry_pc == 0;
    for (size_t index = 0; index < lines.size(); index++) {
        SpikeEntry entry;
        if (!parse_spike_line(lines[index], entry))
            continue;
        if (!started && entry.pc != entry_pc)
            continue;
        started    = true;
        entry.line = unsigned(index + 1);
        entries.push_back(entry);
    }
    if (entries.empty()) {
        char text[96];
        std::snprintf(text, sizeof text, "Spike log has no commit at the entry 0x%llx",
                      static_cast<unsigned long long>(entry_pc));
        error = text;
        return false;
    }
    return true;
}

long SpikeLog::first_store_to(uint64_t address) const
{
    for (size_t index = 0; index < entries.size(); index++)
        for (const auto& access : entries[index].mems)
            if (access.write && access.addr == address)
                return long(index);
    return -1;
}

// =============================================================================
// RVC expansion
// =============================================================================

uint32_t expand_compressed(uint16_t insn)
{
    const unsigned quadrant = insn & 3;
    const unsigned funct3   = bits(insn, 15, 13);
    const unsigned rd       = bits(insn, 11, 7);
    const unsigned rs2      = bits(insn, 6, 2);
    const unsigned rdp      = bits(insn, 4, 2) + 8;
    const unsigned rs1p     = bits(insn, 9, 7) + 8;

    const unsigned uimm_w = (bits(insn, 12, 10) << 3) | (bit(insn, 6) << 2) | (bit(insn, 5) << 6);
    const unsigned uimm_d = (bits(insn, 12, 10) << 3) | (bits(insn, 6, 5) << 6);
    const int32_t  imm6   = sign((bit(insn, 12) << 5) | bits(insn, 6, 2), 6);

    if (quadrant == 0) {
        switch (funct3) {
        case 0: {
            const unsigned nzuimm = (bits(insn, 12, 11) << 4) | (bits(insn, 10, 7) << 6) |
                                    (bit(insn, 6) << 2) | (bit(insn, 5) << 3);
            return nzuimm ? type_i(OP_IMM, 0, rdp, 2, int32_t(nzuimm)) : 0;
        }
        case 1: return type_i(OP_LOAD_FP, 3, rdp, rs1p, int32_t(uimm_d));
        case 2: return type_i(OP_LOAD, 2, rdp, rs1p, int32_t(uimm_w));
        case 3: return type_i(OP_LOAD, 3, rdp, rs1p, int32_t(uimm_d));
        case 5: return type_s(OP_STORE_FP, 3, rs1p, rdp, int32_t(uimm_d));
        case 6: return type_s(OP_STORE, 2, rs1p, rdp, int32_t(uimm_w));
        case 7: return type_s(OP_STORE, 3, rs1p, rdp, int32_t(uimm_d));
        default: return 0;
        }
    }

    if (quadrant == 1) {
        switch (funct3) {
        case 0: return type_i(OP_IMM, 0, rd, rd, imm6);
        case 1: return rd ? type_i(OP_IMM_32, 0, rd, rd, imm6) : 0;
        case 2: return type_i(OP_IMM, 0, rd, 0, imm6);
        case 3:
            if (rd == 2) {
                const int32_t imm = sign((bit(insn, 12) << 9) | (bit(insn, 6) << 4) |
                                             (bit(insn, 5) << 6) | (bits(insn, 4, 3) << 7) |
                                             (bit(insn, 2) << 5),
                                         10);
                return imm ? type_i(OP_IMM, 0, 2, 2, imm) : 0;
            }
            return imm6 ? (uint32_t(imm6) << 12) | (rd << 7) | OP_LUI : 0;
        case 4: {
            const unsigned shamt = (bit(insn, 12) << 5) | bits(insn, 6, 2);
            switch (bits(insn, 11, 10)) {
            case 0: return type_i(OP_IMM, 5, rs1p, rs1p, int32_t(shamt));
            case 1: return type_i(OP_IMM, 5, rs1p, rs1p, int32_t(shamt | 0x400));
            case 2: return type_i(OP_IMM, 7, rs1p, rs1p, imm6);
            default: {
                static const unsigned funct3_of[4] = {0, 4, 6, 7};
                const unsigned        selector     = bits(insn, 6, 5);
                if (!bit(insn, 12))
                    return type_r(OP_REG, funct3_of[selector], selector == 0 ? 0x20 : 0, rs1p,
                                  rs1p, rdp);
                if (selector == 0)
                    return type_r(OP_REG_32, 0, 0x20, rs1p, rs1p, rdp);
                if (selector == 1)
                    return type_r(OP_REG_32, 0, 0, rs1p, rs1p, rdp);
                return 0;
            }
            }
        }
        case 5: {
            const int32_t imm = sign((bit(insn, 12) << 11) | (bit(insn, 11) << 4) |
                                         (bits(insn, 10, 9) << 8) | (bit(insn, 8) << 10) |
                                         (bit(insn, 7) << 6) | (bit(insn, 6) << 7) |
                                         (bits(insn, 5, 3) << 1) | (bit(insn, 2) << 5),
                                     12);
            return type_j(0, imm);
        }
        default: {
            const int32_t imm = sign((bit(insn, 12) << 8) | (bits(insn, 11, 10) << 3) |
                                         (bits(insn, 6, 5) << 6) | (bits(insn, 4, 3) << 1) |
                                         (bit(insn, 2) << 5),
                                     9);
            return type_b(funct3 == 6 ? 0 : 1, rs1p, 0, imm);
        }
        }
    }

    if (quadrant == 2) {
        const unsigned uimm_dsp = (bit(insn, 12) << 5) | (bits(insn, 6, 5) << 3) |
                                  (bits(insn, 4, 2) << 6);
        const unsigned uimm_wsp = (bit(insn, 12) << 5) | (bits(insn, 6, 4) << 2) |
                                  (bits(insn, 3, 2) << 6);
        const unsigned suimm_d  = (bits(insn, 12, 10) << 3) | (bits(insn, 9, 7) << 6);
        const unsigned suimm_w  = (bits(insn, 12, 9) << 2) | (bits(insn, 8, 7) << 6);
        switch (funct3) {
        case 0: return type_i(OP_IMM, 1, rd, rd, int32_t((bit(insn, 12) << 5) | rs2));
        case 1: return type_i(OP_LOAD_FP, 3, rd, 2, int32_t(uimm_dsp));
        case 2: return rd ? type_i(OP_LOAD, 2, rd, 2, int32_t(uimm_wsp)) : 0;
        case 3: return rd ? type_i(OP_LOAD, 3, rd, 2, int32_t(uimm_dsp)) : 0;
        case 4:
            if (!bit(insn, 12)) {
                if (rs2 == 0)
                    return rd ? type_i(OP_JALR, 0, 0, rd, 0) : 0;
                return type_r(OP_REG, 0, 0, rd, 0, rs2);
            }
            if (rs2 == 0)
                return rd ? type_i(OP_JALR, 0, 1, rd, 0) : 0x00100073;
            return type_r(OP_REG, 0, 0, rd, rd, rs2);
        case 5: return type_s(OP_STORE_FP, 3, 2, rs2, int32_t(suimm_d));
        case 6: return type_s(OP_STORE, 2, 2, rs2, int32_t(suimm_w));
        default: return type_s(OP_STORE, 3, 2, rs2, int32_t(suimm_d));
        }
    }
    return 0;
}

// =============================================================================
// Comparison
// =============================================================================

std::string format_record(const CommitRecord& record)
{
    char        text[96];
    std::string line;
    std::snprintf(text, sizeof text, "core   0: %u 0x%016llx (0x%0*x)", unsigned(record.priv),
                  static_cast<unsigned long long>(record.pc), record.rvc ? 4 : 8, record.insn);
    line = text;
    for (const auto& write : record.regs) {
        std::snprintf(text, sizeof text, " %c%-2u 0x%016llx", write.kind, unsigned(write.index),
                      static_cast<unsigned long long>(write.value));
        line += text;
    }
    for (const auto& access : record.mems) {
        std::snprintf(text, sizeof text, " mem 0x%016llx", static_cast<unsigned long long>(access.addr));
        line += text;
        if (access.write) {
            std::snprintf(text, sizeof text, " 0x%0*llx", int(access.size ? access.size * 2 : 16),
                          static_cast<unsigned long long>(access.value));
            line += text;
        }
    }
    return line;
}

SpikeCompare::SpikeCompare(const SpikeLog& log_in, uint64_t tohost_in, const CompareOptions& options_in)
    : log(log_in), tohost(tohost_in), options(options_in), tohost_index(log_in.first_store_to(tohost_in))
{
}

void SpikeCompare::restart()
{
    position = 0;
    end_seen = false;
    text.clear();
}

bool SpikeCompare::mismatch(const CommitRecord& record, const std::string& what)
{
    const SpikeEntry& entry = log.at(position);
    text = what + " at retired instruction " + std::to_string(position) + "\n  spike (line " +
           std::to_string(entry.line) + "): " + entry.text + "\n  run:   " + format_record(record);
    return false;
}

bool SpikeCompare::check(const CommitRecord& record)
{
    if (position >= log.size()) {
        text = "Spike log ends after " + std::to_string(log.size()) +
               " instructions, the run retires more\n  run:   " + format_record(record);
        return false;
    }
    const SpikeEntry& entry = log.at(position);

    if (record.pc != entry.pc)
        return mismatch(record, "PC mismatch");

    // A compressed instruction may be recorded as its halfword or its expansion
    bool same_insn;
    if (entry.rvc)
        same_insn = record.rvc && ((record.insn & 3) == 3 ? record.insn == expand_compressed(uint16_t(entry.insn))
                                                          : (record.insn & 0xffff) == entry.insn);
    else
        same_insn = !record.rvc && record.insn == entry.insn;
    if (!same_insn)
        return mismatch(record, "instruction mismatch");

    const auto expected = compared_regs(entry.regs, false);
    const auto seen     = compared_regs(record.regs, false);
    bool       same     = expected.size() == seen.size();
    for (size_t index = 0; same && index < expected.size(); index++)
        same = expected[index].kind == seen[index].kind && expected[index].index == seen[index].index &&
               expected[index].value == seen[index].value;
    if (!same)
        return mismatch(record, "destination mismatch");

    // Spike also logs the aliases of a written CSR (mvip with mip, for
    // instance), so each CSR write of the run must be among Spike's
    if (options.csr) {
        for (const auto& write : record.regs) {
            if (write.kind != 'c')
                continue;
            bool found = false;
            for (const auto& logged : entry.regs)
                found |= logged.kind == 'c' && logged.index == write.index && logged.value == write.value;
            if (!found)
                return mismatch(record, "CSR write mismatch");
        }
    }

    if (options.mem) {
        same = entry.mems.size() == record.mems.size();
        for (size_t index = 0; same && index < entry.mems.size(); index++) {
            const MemAccess& a = entry.mems[index];
            const MemAccess& b = record.mems[index];
            same = a.addr == b.addr && a.write == b.write;
            if (same && a.write) {
                const unsigned size = a.size ? a.size : 8;
                const uint64_t mask = size >= 8 ? ~uint64_t(0) : (uint64_t(1) << (8 * size)) - 1;
                same = (a.value & mask) == (b.value & mask) && (!b.size || b.size == size);
            }
        }
        if (!same)
            return mismatch(record, "memory access mismatch");
    }

    if (long(position) == tohost_index)
        end_seen = true;
    position++;
    return true;
}

bool SpikeCompare::check_end()
{
    if (tohost_index < 0) {
        text = "Spike log has no store to tohost";
        return false;
    }
    if (!end_seen) {
        text = "run ended after " + std::to_string(position) +
               " retired instructions, Spike stores to tohost at instruction " +
               std::to_string(tohost_index);
        return false;
    }
    if (position != log.size()) {
        text = "run ended after " + std::to_string(position) + " retired instructions, the Spike log has " +
               std::to_string(log.size());
        return false;
    }
    return true;
}

} // namespace lv
