// =============================================================================
// be_selftest.cpp : back-end model against a Spike commit log
// =============================================================================

// A small in-order front end with a random direction predictor and its own
// rename feeds the model. Every retired instruction must match the Spike log.
//
//   be_selftest PROGRAM.elf SPIKE.log [SEED] [none|random|bursty|slow] [FAULT]
//               [isa=full] [ram=BYTES]
//
// The Spike log is taken as run with --isa=rv64gc --pmpregions=0, or with
// Spike's default ISA and PMP when isa=full is given. With FAULT the front
// end breaks one rule once (src, dst, old, op, pc, ckpt,
// fetch) and the test passes only if the model reports that rule.

#include "be_core.h"

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <iostream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

using namespace lv;

namespace {

// =============================================================================
// ELF loader
// =============================================================================

struct Program {
    uint64_t entry    = 0;
    uint64_t tohost   = 0;
    uint64_t fromhost = 0;
};

template <typename T>
T field(const std::vector<uint8_t>& image, uint64_t offset)
{
    T value{};
    if (offset + sizeof(T) <= image.size())
        std::memcpy(&value, image.data() + offset, sizeof(T));
    return value;
}

bool load_elf(const std::string& path, Memory& mem, Program& program)
{
    std::ifstream file(path, std::ios::binary);
    if (!file)
        return false;
    std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)),
                               std::istreambuf_iterator<char>());
    if (image.size() < 64 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0 || image[4] != 2)
        return false;

    program.entry      = field<uint64_t>(image, 24);
    uint64_t phoff     = field<uint64_t>(image, 32);
    uint64_t shoff     = field<uint64_t>(image, 40);
    uint16_t phentsize = field<uint16_t>(image, 54);
    uint16_t phnum     = field<uint16_t>(image, 56);
    uint16_t shentsize = field<uint16_t>(image, 58);
    uint16_t shnum     = field<uint16_t>(image, 60);

    // Loadable segments
    for (unsigned i = 0; i < phnum; i++) {
        uint64_t header = phoff + uint64_t(i) * phentsize;
        if (field<uint32_t>(image, header) != 1)
            continue;
        uint64_t offset = field<uint64_t>(image, header + 8);
        uint64_t paddr  = field<uint64_t>(image, header + 24);
        uint64_t filesz = field<uint64_t>(image, header + 32);
        uint64_t memsz  = field<uint64_t>(image, header + 40);
        if (offset + filesz > image.size())
            return false;
        mem.write_bytes(paddr, image.data() + offset, filesz);
        std::vector<uint8_t> zeros(memsz > filesz ? memsz - filesz : 0, 0);
        mem.write_bytes(paddr + filesz, zeros.data(), zeros.size());
    }

    // Symbols
    for (unsigned i = 0; i < shnum; i++) {
        uint64_t header = shoff + uint64_t(i) * shentsize;
        if (field<uint32_t>(image, header + 4) != 2)
            continue;
        uint64_t offset  = field<uint64_t>(image, header + 24);
        uint64_t size    = field<uint64_t>(image, header + 32);
        uint32_t link    = field<uint32_t>(image, header + 40);
        uint64_t strings = field<uint64_t>(image, shoff + uint64_t(link) * shentsize + 24);
        for (uint64_t entry = offset; entry + 24 <= offset + size; entry += 24) {
            uint32_t name  = field<uint32_t>(image, entry);
            uint64_t value = field<uint64_t>(image, entry + 8);
            const char* text = reinterpret_cast<const char*>(image.data() + strings + name);
            if (std::strcmp(text, "tohost") == 0)
                program.tohost = value;
            else if (std::strcmp(text, "fromhost") == 0)
                program.fromhost = value;
        }
    }
    return true;
}

// =============================================================================
// Test front end: fetch on the predicted path and rename
// =============================================================================

class FrontEnd {
public:
    FrontEnd(Memory& memory, uint64_t seed, const std::string& fault)
        : mem(memory), rng(seed), inject(fault)
    {
        reset();
    }

    void reset()
    {
        fetching = false;
        group    = DispatchGroup();
        inflight.clear();
        for (unsigned cls = 0; cls < 2; cls++) {
            free_list[cls].clear();
            unsigned count = cls ? PREG_FP_N : PREG_INT_N;
            for (unsigned preg = 32; preg < count; preg++)
                free_list[cls].push_back(uint8_t(preg));
            for (unsigned lreg = 0; lreg < 32; lreg++)
                commit_rat[cls][lreg] = rat[cls][lreg] = uint8_t(lreg);
        }
        for (bool& busy : ckpt_busy)
            busy = false;
        return_stack.clear();
    }

    const DispatchGroup&            current() const { return group; }
    const std::vector<std::string>& failures() const { return failure_list; }

    void clock(bool transferred, const ResolutionOut& res, const RetireOut& ret,
               const RedirectOut& red)
    {
        if (transferred)
            group = DispatchGroup();

        // Retirement frees the previous mappings
        bool gap = false;
        for (const RetireSlot& slot : ret.slot) {
            if (!slot.valid) {
                gap = true;
                continue;
            }
            if (gap)
                fail("retirement slots not contiguous");
            if (inflight.empty()) {
                fail("retirement with nothing in flight");
                break;
            }
            const Entry& oldest = inflight.front();
            if (slot.pc != oldest.pc)
                fail("retirement out of program order");
            if (oldest.ckpt_valid && !oldest.resolved)
                fail("checkpointed micro-op retired before the cycle after its resolution");
            if (slot.dst_valid) {
                commit_rat[slot.dst_class][slot.dst_lreg] = slot.dst_preg;
                free_list[slot.dst_class].push_back(slot.dst_old);
            }
            inflight.pop_front();
        }

        // Resolutions name a live checkpoint, slot 0 the older
        if (!red.valid) {
            size_t previous = 0;
            for (unsigned i = 0; i < RES_N; i++) {
                const ResolutionSlot& slot = res.slot[i];
                if (!slot.valid)
                    continue;
                size_t position = 0;
                while (position < inflight.size() &&
                       !(inflight[position].ckpt_valid && !inflight[position].resolved &&
                         inflight[position].ckpt == slot.ckpt))
                    position++;
                if (position == inflight.size())
                    fail("resolution for a checkpoint not in flight");
                else if (i == 1 && res.slot[0].valid && position <= previous)
                    fail("resolution slot 1 older than slot 0");
                else
                    inflight[position].resolved = true;
                previous = position;
            }
        }

        if (red.valid) {
            while (!inflight.empty())
                drop_youngest();
            for (bool& busy : ckpt_busy)
                busy = false;
            rebuild();
            group    = DispatchGroup();
            fetching = true;
            fetch_pc = red.target;
            priv     = red.priv;
            satp     = red.satp;
            return_stack.clear();
        } else {
            for (const ResolutionSlot& slot : res.slot) {
                if (!slot.valid)
                    continue;
                ckpt_busy[slot.ckpt] = false;
                if (slot.mispredict) {
                    while (!inflight.empty() &&
                           !(inflight.back().ckpt_valid && inflight.back().ckpt == slot.ckpt))
                        drop_youngest();
                    rebuild();
                    group    = DispatchGroup();
                    fetching = true;
                    fetch_pc = slot.target;
                    break;
                }
            }
        }

        if (!group.valid && fetching)
            build_group();
    }

private:
    struct Entry {
        bool    dst_valid  = false;
        bool    dst_class  = false;
        uint8_t dst_lreg   = 0;
        uint8_t dst_preg   = 0;
        bool    ckpt_valid = false;
        uint8_t ckpt       = 0;
        bool    resolved   = false;
        uint64_t pc        = 0;
    };

    void fail(const std::string& text)
    {
        if (failure_list.size() < 10)
            failure_list.push_back(text);
    }

    void drop_youngest()
    {
        const Entry& entry = inflight.back();
        if (entry.dst_valid)
            free_list[entry.dst_class].push_front(entry.dst_preg);
        if (entry.ckpt_valid)
            ckpt_busy[entry.ckpt] = false;
        inflight.pop_back();
    }

    void rebuild()
    {
        std::memcpy(rat, commit_rat, sizeof rat);
        for (const Entry& entry : inflight)
            if (entry.dst_valid)
                rat[entry.dst_class][entry.dst_lreg] = entry.dst_preg;
    }

    // Fetch-side translation, written apart from the model's
    bool fetch_half(uint64_t addr, uint16_t& half, uint8_t& fault)
    {
        uint64_t paddr = addr;
        unsigned mode  = unsigned(satp >> 60);
        if (priv != PRIV_M && mode != 0) {
            unsigned levels = mode == 8 ? 3 : 4;
            unsigned bits   = 12 + 9 * levels;
            if (uint64_t(int64_t(addr << (64 - bits)) >> (64 - bits)) != addr) {
                fault = FLT_IPF;
                return false;
            }
            uint64_t table = (satp & ((1ull << 44) - 1)) << 12;
            bool     found = false;
            for (int level = int(levels) - 1; level >= 0 && !found; level--) {
                uint64_t pte_addr = table + ((addr >> (12 + 9 * level)) & 0x1ff) * 8;
                if (!mem.is_ram(pte_addr, 8)) {
                    fault = FLT_IAF;
                    return false;
                }
                uint64_t pte = mem.read(pte_addr, 8);
                uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
                if (!(pte & 1) || ((pte & 6) == 4) || (pte >> 54)) {
                    fault = FLT_IPF;
                    return false;
                }
                if (!(pte & 10)) {
                    if (level == 0 || (pte & 0xd0)) {
                        fault = FLT_IPF;
                        return false;
                    }
                    table = ppn << 12;
                    continue;
                }
                uint64_t span = (1ull << (9 * level)) - 1;
                bool user = pte & 16;
                if (!(pte & 8) || !(pte & 64) || (ppn & span) || (priv == PRIV_U) != user) {
                    fault = FLT_IPF;
                    return false;
                }
                paddr = ((ppn & ~span) | ((addr >> 12) & span)) << 12 | (addr & 0xfff);
                found = true;
            }
            if (!found) {
                fault = FLT_IPF;
                return false;
            }
        }
        if (!mem.is_ram(paddr, 2)) {
            fault = FLT_IAF;
            return false;
        }
        half = uint16_t(mem.read(paddr, 2));
        return true;
    }

    void build_group()
    {
        bool     has_ckpt = false;
        unsigned count    = 0;

        while (count < DISP_N && fetching) {
            DispatchSlot slot;
            slot.valid = true;
            slot.pc    = fetch_pc;

            // Fetch one instruction
            uint16_t low = 0, high = 0;
            uint8_t  fault = FLT_NONE;
            uint32_t raw   = 0;
            if (!fetch_half(fetch_pc, low, fault)) {
                slot.flt  = fault;
                slot.tval = fetch_pc;
            } else if ((low & 3) == 3 && !fetch_half(fetch_pc + 2, high, fault)) {
                slot.flt  = fault;
                slot.tval = fetch_pc + 2;
            } else {
                raw = (low & 3) == 3 ? uint32_t(low) | uint32_t(high) << 16 : low;
            }
            slot.rvc  = slot.flt == FLT_NONE ? (raw & 3) != 3 : false;
            slot.insn = slot.rvc ? expand_rvc(uint16_t(raw)) : raw;

            Decoded dec = decode(slot.insn);
            if (slot.flt == FLT_NONE && (!dec.legal || dec.reserved_rm)) {
                slot.flt  = FLT_ILL;
                slot.tval = raw;
            }

            // Resources
            if (slot.flt == FLT_NONE && dec.ckpt && (has_ckpt || !free_ckpt()))
                break;
            if (slot.flt == FLT_NONE && dec.dst.valid && free_list[dec.dst.fp].empty())
                break;

            unsigned length = slot.rvc ? 2 : 4;
            if (slot.flt != FLT_NONE) {
                slot.fu  = FU_EXC;
                fetching = false;
                group.slot[count++] = slot;
                Entry entry;
                entry.pc = slot.pc;
                inflight.push_back(entry);
                break;
            }

            slot.fu      = dec.fu;
            slot.op      = dec.op;
            slot.imm     = dec.imm;
            slot.use_imm = dec.use_imm == 1;
            slot.cfi     = dec.cfi;
            for (unsigned i = 0; i < 3; i++) {
                slot.src_valid[i] = dec.src[i].valid;
                slot.src_class[i] = dec.src[i].fp;
                slot.src_preg[i]  = rat[dec.src[i].fp][dec.src[i].lreg];
            }

            Entry entry;
            entry.pc = slot.pc;
            if (dec.dst.valid) {
                unsigned cls   = dec.dst.fp;
                slot.dst_valid = true;
                slot.dst_class = cls;
                slot.dst_lreg  = dec.dst.lreg;
                slot.dst_old   = rat[cls][dec.dst.lreg];
                slot.dst_preg  = free_list[cls].front();
                free_list[cls].pop_front();
                rat[cls][dec.dst.lreg] = slot.dst_preg;
                entry.dst_valid = true;
                entry.dst_class = cls;
                entry.dst_lreg  = dec.dst.lreg;
                entry.dst_preg  = slot.dst_preg;
            }

            // Prediction
            uint64_t fall = fetch_pc + length;
            slot.br_slot = 3;
            if (dec.fu == FU_BRU) {
                int64_t offset = int64_t(int32_t(dec.imm));
                if (dec.op == OP_JAL) {
                    slot.pred_taken  = true;
                    slot.pred_target = fetch_pc + offset;
                } else if (dec.op == OP_JALR) {
                    slot.pred_taken  = true;
                    slot.pred_target = fall;
                    if ((dec.cfi == CFI_RET || dec.cfi == CFI_SWAP) && !return_stack.empty()) {
                        slot.pred_target = return_stack.back();
                        return_stack.pop_back();
                    }
                } else {
                    slot.pred_taken  = rng() % 2;
                    slot.pred_target = fetch_pc + offset;
                }
                if (dec.cfi == CFI_CALL || dec.cfi == CFI_ICALL || dec.cfi == CFI_SWAP)
                    return_stack.push_back(fall);
            }
            if (dec.ckpt) {
                unsigned index = take_ckpt();
                slot.ckpt_valid  = true;
                slot.ckpt        = uint8_t(index);
                entry.ckpt_valid = true;
                entry.ckpt       = uint8_t(index);
                has_ckpt         = true;
            }
            slot.blk_end = slot.pred_taken;
            slot.tq_valid = false;

            uint64_t next_pc = slot.pred_taken ? slot.pred_target : fall;
            corrupt(slot, next_pc);

            inflight.push_back(entry);
            group.slot[count++] = slot;
            fetch_pc = next_pc;
        }

        group.valid = count > 0;
        if (count > 0)
            group.slot[count - 1].blk_end = true;
    }

    // One broken rule, late enough for the pipeline to be full
    void corrupt(DispatchSlot& slot, uint64_t& next_pc)
    {
        if (inject.empty() || injected || ++renamed < 2000)
            return;
        if (inject == "src" && slot.src_valid[0] && slot.src_preg[0] != 0) {
            slot.src_preg[0] = free_list[slot.src_class[0]].back();
        } else if (inject == "dst" && slot.dst_valid) {
            unsigned other = slot.dst_lreg == 31 ? 1 : slot.dst_lreg + 1;
            slot.dst_preg  = rat[slot.dst_class][other];
        } else if (inject == "old" && slot.dst_valid) {
            slot.dst_old = free_list[slot.dst_class].back();
        } else if (inject == "op" && slot.fu == FU_ALU) {
            slot.op ^= 1;
        } else if (inject == "pc" && slot.fu == FU_ALU) {
            next_pc += slot.rvc ? 2 : 4;
        } else if (inject == "ckpt" && slot.ckpt_valid && busy_other(slot.ckpt) < CKPT_N) {
            slot.ckpt = uint8_t(busy_other(slot.ckpt));
        } else if (inject == "fetch" && slot.fu == FU_ALU) {
            slot.fu  = FU_EXC;
            slot.flt = FLT_IPF;
            slot.tval = slot.pc;
        } else {
            return;
        }
        injected = true;
    }

    unsigned busy_other(unsigned own) const
    {
        for (unsigned i = 0; i < CKPT_N; i++)
            if (ckpt_busy[i] && i != own)
                return i;
        return CKPT_N;
    }

    bool free_ckpt() const
    {
        for (bool busy : ckpt_busy)
            if (!busy)
                return true;
        return false;
    }

    unsigned take_ckpt()
    {
        unsigned start = unsigned(rng() % CKPT_N);
        for (unsigned i = 0; i < CKPT_N; i++) {
            unsigned index = (start + i) % CKPT_N;
            if (!ckpt_busy[index]) {
                ckpt_busy[index] = true;
                return index;
            }
        }
        return 0;
    }

    Memory&              mem;
    std::mt19937_64      rng;
    DispatchGroup        group;
    bool                 fetching = false;
    uint64_t             fetch_pc = 0;
    unsigned             priv     = PRIV_M;
    uint64_t             satp     = 0;
    uint8_t              rat[2][32];
    uint8_t              commit_rat[2][32];
    std::deque<uint8_t>  free_list[2];
    bool                 ckpt_busy[CKPT_N];
    std::deque<Entry>    inflight;
    std::vector<uint64_t> return_stack;
    std::vector<std::string> failure_list;
    std::string          inject;
    bool                 injected = false;
    uint64_t             renamed  = 0;
};

} // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv)
{
    if (argc < 3) {
        std::fprintf(stderr, "usage: %s PROGRAM.elf SPIKE.log [SEED] [none|random|bursty|slow] "
                             "[FAULT] [isa=full] [ram=BYTES]\n",
                     argv[0]);
        return 2;
    }
    // Positional SEED MODE FAULT, then options isa=full and ram=BYTES
    std::vector<std::string> positional;
    std::string isa      = "default";
    uint64_t    ram_size = 0x80000000ull;
    for (int i = 3; i < argc; i++) {
        std::string arg = argv[i];
        if (arg.rfind("isa=", 0) == 0)
            isa = arg.substr(4);
        else if (arg.rfind("ram=", 0) == 0)
            ram_size = std::strtoull(arg.c_str() + 4, nullptr, 0);
        else
            positional.push_back(arg);
    }
    uint64_t    seed  = positional.size() > 0 ? std::strtoull(positional[0].c_str(), nullptr, 0) : 1;
    std::string mode  = positional.size() > 1 ? positional[1] : "none";
    std::string fault = positional.size() > 2 ? positional[2] : "";

    Memory mem;
    mem.add_region(0x80000000ull, ram_size);
    Program program;
    if (!load_elf(argv[1], mem, program)) {
        std::fprintf(stderr, "FAIL: cannot load %s\n", argv[1]);
        return 1;
    }

    std::ifstream log(argv[2]);
    if (!log) {
        std::fprintf(stderr, "FAIL: cannot read %s\n", argv[2]);
        return 1;
    }
    std::vector<std::string> expected;
    for (std::string line; std::getline(log, line);) {
        if (line.rfind("core", 0) != 0)
            continue;
        uint64_t pc = std::strtoull(line.c_str() + 12, nullptr, 16);
        if (pc >= 0x1000 && pc < 0x2000)
            continue;
        expected.push_back(line);
    }

    BackEndConfig config;
    config.seed                 = seed;
    config.tohost               = program.tohost;
    config.fromhost             = program.fromhost;
    config.issue_jitter_percent = 20;
    config.htif_stdout          = false;
    if (isa == "full") {
        config.counters    = true;
        config.pmp_regions = 16;
    }
    if (mode == "random")
        config.backpressure = Backpressure::RANDOM;
    else if (mode == "bursty")
        config.backpressure = Backpressure::BURSTY;
    else if (mode == "slow") {
        config.long_load_base = 0x80000000ull;
        config.long_load_size = 0x80000000ull;
    }

    BackEnd  be(mem, config);
    FrontEnd fe(mem, seed * 7919 + 1, fault);
    be.reset(program.entry);

    size_t   matched = 0;
    bool     ok      = true;
    uint64_t limit   = 200 * (expected.size() + 1000);

    while (!be.done() && be.cycle() < limit && ok) {
        bool transferred = be.sample_dispatch(fe.current());
        ResolutionOut res = be.resolution();
        RetireOut     ret = be.retirement();
        RedirectOut   red = be.redirect();
        be.tick();
        fe.clock(transferred, res, ret, red);

        while (be.commit_available() && ok) {
            std::string seen = be.pop_commit().str();
            if (matched >= expected.size()) {
                std::printf("FAIL: retired beyond the Spike log: %s\n", seen.c_str());
                ok = false;
            } else if (seen != expected[matched]) {
                std::printf("FAIL: retirement %zu differs\n  spike: %s\n  model: %s\n", matched,
                            expected[matched].c_str(), seen.c_str());
                ok = false;
            } else {
                matched++;
            }
        }
        if (be.failed() || !fe.failures().empty())
            ok = false;
    }

    for (const std::string& text : be.errors())
        std::printf("FAIL: %s\n", text.c_str());
    for (const std::string& text : fe.failures()) {
        std::printf("FAIL: port rule: %s\n", text.c_str());
        ok = false;
    }
    if (ok && !be.done()) {
        std::printf("FAIL: no exit after %" PRIu64 " cycles\n", be.cycle());
        ok = false;
    }
    if (ok && matched != expected.size()) {
        std::printf("FAIL: %zu of %zu Spike retirements seen\n", matched, expected.size());
        ok = false;
    }
    if (ok && be.exit_code() != 0) {
        std::printf("FAIL: exit code %d\n", be.exit_code());
        ok = false;
    }

    // A broken rule must be reported by the model itself
    if (!fault.empty()) {
        bool reported = be.failed();
        std::printf("%s: injected %s fault %s by the model\n", reported ? "PASS" : "FAIL",
                    fault.c_str(), reported ? "reported" : "not reported");
        return reported ? 0 : 1;
    }

    const BackEndStats& s = be.stats();
    std::printf("%s: %zu retirements matched, %" PRIu64 " cycles, %" PRIu64 " mispredicts, %" PRIu64
                " redirects, %" PRIu64 " traps, %" PRIu64 " interrupts\n",
                ok ? "PASS" : "FAIL", matched, s.cycles, s.mispredicts, s.redirects, s.traps,
                s.interrupts);
    return ok ? 0 : 1;
}
