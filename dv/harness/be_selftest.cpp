// =============================================================================
// be_selftest.cpp : back-end model against a Spike commit log
// =============================================================================

// A small in-order front end with a random direction predictor and its own
// rename feeds the model. Every retired instruction must match the Spike log.
//
//   be_selftest PROGRAM.elf SPIKE.log [SEED] [none|random|bursty|slow] [FAULT]
//               [isa=full] [ram=BYTES] [rgn=PERCENT] [div=PERCENT]
//               [lag=UOPS] [rgnmode=none|random|bursty|hold] [stepped]
//
// The Spike log is taken as run with --isa=rv64gc --pmpregions=0, or with
// Spike's default ISA and PMP when isa=full is given. With FAULT the front
// end breaks one rule once (src, dst, old, op, pc, ckpt, fetch, gtag,
// status, lose, mark, early) and the test passes only if the model
// reports that rule.
//
// With rgn the front end predicates that share of the forward hammocks it
// finds: a guard fetched not taken, its then-path, an optional JAL jumper
// to the join and the else-path, or a guard fetched taken to code that
// jumps back between its fall-through and its target. Every micro-op is
// marked with the guard tag and path.
// The region status goes out once the region has been dispatched and lag
// more micro-ops have followed the guard, with div percent of them
// diverged. A stepped log comes from Spike's interactive mode and needs
// the stepped option.

#include "be_core.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <iostream>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

using namespace lv;

namespace {

constexpr unsigned RGN_UOP_MAX = 48;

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
    bool fault_injected() const { return injected; }

    FrontEnd(Memory& memory, uint64_t seed, const std::string& fault)
        : mem(memory), rng(seed), inject(fault)
    {
        reset();
    }

    unsigned region_percent  = 0;
    unsigned diverge_percent = 0;
    unsigned status_lag      = 0;
    uint64_t regions_opened  = 0;
    uint64_t taken_first     = 0;
    uint64_t with_branches   = 0;
    uint64_t branch_jumpers  = 0;
    uint64_t largest_region  = 0;

    void reset()
    {
        fetching = false;
        drop_group();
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
        open     = OpenRegion();
        status   = Status();
        pending.clear();
        for (TagState& tag : tags)
            tag = TagState();
    }

    // Region-status port of the current cycle
    bool     rgn_valid() const { return status.valid && status.sent_at <= cycle; }
    unsigned rgn_gtag() const { return status.tag; }
    bool     rgn_diverged() const { return status.diverged; }

    const DispatchGroup&            current() const { return group; }
    const std::vector<std::string>& failures() const { return failure_list; }

    void clock(bool transferred, bool rgn_ready, const ResolutionOut& res, const RetireOut& ret,
               const RedirectOut& red)
    {
        bool flush = red.valid;
        for (const ResolutionSlot& slot : res.slot)
            flush |= slot.valid && (slot.mispredict || slot.diverged);
        bool status_taken = rgn_valid() && rgn_ready && !flush;
        cycle++;
        if (status_taken && int(status.tag) == fault_tag) {
            if (status.diverged)
                injected = false;
            fault_tag = -1;
        }
        if (status_taken) {
            if (inject == "status" && !injected && regions_opened > 20) {
                injected = true;
                status.sent_at = cycle;
            } else {
                status = Status();
            }
        }
        if (transferred) {
            for (const DispatchSlot& slot : group.slot) {
                if (!slot.valid)
                    continue;
                if (slot.role == ROLE_GUARD) {
                    tags[slot.gtag].guard_sent = true;
                    tags[slot.gtag].guard_mark = sent_uops;
                }
                sent_uops++;
            }
            group          = DispatchGroup();
            fault_in_group = false;
        }
        schedule_status();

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
            bool false_path = (oldest.role == ROLE_BODY || oldest.role == ROLE_JUMPER) &&
                              oldest.path != tags[oldest.gtag].direction;
            if (oldest.role >= ROLE_BODY && !tags[oldest.gtag].resolved)
                fail("body micro-op retired before its guard resolved");
            if (slot.false_path != false_path)
                fail("lv_ret_false_path differs from the guard direction");
            if (slot.role != oldest.role)
                fail("lv_ret_role differs from the dispatched role");
            if (oldest.ckpt_valid && !oldest.resolved)
                fail("checkpointed micro-op retired before the cycle after its resolution");
            if (slot.dst_valid) {
                commit_rat[slot.dst_class][slot.dst_lreg] = slot.dst_preg;
                if (inject == "lose" && !injected && retired_dsts++ > 3000)
                    injected = true;
                else
                    free_list[slot.dst_class].push_back(slot.dst_old);
            }
            if (oldest.role != ROLE_NONE)
                tags[oldest.gtag].live--;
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
                    check_resolution(inflight[position], slot);
                previous = position;
            }
        }

        if (red.valid) {
            while (!inflight.empty())
                drop_youngest();
            open   = OpenRegion();
            status = Status();
            for (bool& busy : ckpt_busy)
                busy = false;
            rebuild();
            drop_group();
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
                if (slot.mispredict || slot.diverged) {
                    while (!inflight.empty() &&
                           !(inflight.back().ckpt_valid && inflight.back().ckpt == slot.ckpt))
                        drop_youngest();
                    close_region();
                    if (status.valid && !tags[status.tag].guard_live)
                        status = Status();
                    rebuild();
                    drop_group();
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
        uint8_t role       = ROLE_NONE;
        uint8_t gtag       = 0;
        bool    path       = false;
    };

    // Hammock being fetched
    struct OpenRegion {
        bool     valid      = false;
        unsigned tag        = 0;
        bool     first_path = false;
        uint64_t first_lo   = 0;
        uint64_t first_hi   = 0;
        uint64_t other_lo   = 0;
        uint64_t other_hi   = 0;
        uint64_t join       = 0;
        uint64_t jumper     = 0;
        bool     has_jumper = false;
        unsigned uops       = 0;
        unsigned branches   = 0;
    };

    struct Status {
        bool     valid    = false;
        unsigned tag      = 0;
        bool     diverged = false;
        uint64_t sent_at  = 0;
    };

    struct TagState {
        bool     guard_live  = false;
        bool     guard_sent  = false;
        bool     fetching    = false;
        bool     diverged    = false;
        bool     resolved    = false;
        bool     direction   = false;
        unsigned live        = 0;
        uint64_t guard_mark  = 0;
    };

    void check_resolution(Entry& entry, const ResolutionSlot& slot)
    {
        entry.resolved = true;
        if (entry.role == ROLE_GUARD) {
            TagState& tag = tags[entry.gtag];
            if (slot.mispredict)
                fail("guard resolved as a misprediction");
            if (slot.diverged != tag.diverged)
                fail("lv_res_diverged differs from the region status");
            tag.resolved  = true;
            tag.direction = slot.taken;
        } else if (slot.diverged) {
            fail("lv_res_diverged on a micro-op that is not a guard");
        } else if (entry.role >= ROLE_BODY && entry.path != tags[entry.gtag].direction &&
                   slot.mispredict) {
            fail("false-path micro-op resolved as a misprediction");
        }
    }

    // Statuses go out in guard order
    void schedule_status()
    {
        while (!pending.empty() && !tags[pending.front()].guard_live)
            pending.pop_front();
        if (status.valid || pending.empty())
            return;
        unsigned  pending_tag = pending.front();
        TagState& tag         = tags[pending_tag];
        if (!tag.guard_sent)
            return;
        bool ready = !tag.fetching && group_empty() &&
                     (sent_uops - tag.guard_mark > status_lag || !fetching);
        if (!ready)
            return;
        status.valid    = true;
        status.tag      = pending_tag;
        status.diverged = tag.diverged;
        status.sent_at  = cycle + rng() % 3;
        pending.pop_front();
    }

    bool group_empty() const { return !group.valid; }

    void fail(const std::string& text)
    {
        if (failure_list.size() < 10)
            failure_list.push_back(text);
    }

    void drop_youngest()
    {
        const Entry& entry = inflight.back();
        if (entry.role != ROLE_NONE) {
            TagState& tag = tags[entry.gtag];
            tag.live--;
            if (entry.role == ROLE_GUARD) {
                tag.guard_live = false;
                tag.fetching   = false;
                if (int(entry.gtag) == fault_tag) {
                    injected  = false;
                    fault_tag = -1;
                }
            }
        }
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
            if (!mark_region(slot, dec, entry))
                break;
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

            if (slot.role == ROLE_JUMPER) {
                slot.pred_taken  = true;
                slot.pred_target = open.other_lo;
            }
            if (slot.role == ROLE_GUARD)
                slot.pred_taken = open.first_path;

            uint64_t next_pc = slot.pred_taken ? slot.pred_target : fall;
            corrupt(slot, next_pc);
            if (open.valid && (next_pc == open.join || slot.role == ROLE_NONE))
                close_region();

            inflight.push_back(entry);
            group.slot[count++] = slot;
            fetch_pc = next_pc;
        }

        group.valid = count > 0;
        if (count > 0)
            group.slot[count - 1].blk_end = true;
    }

    // Instructions a region body may hold: no control flow, system or
    // serializing work
    bool body_insn(uint64_t pc, uint32_t& insn, unsigned& length)
    {
        uint16_t low = 0, high = 0;
        uint8_t  fault = FLT_NONE;
        if (!fetch_half(pc, low, fault))
            return false;
        if ((low & 3) == 3 && !fetch_half(pc + 2, high, fault))
            return false;
        length = (low & 3) == 3 ? 4 : 2;
        insn   = length == 4 ? uint32_t(low) | uint32_t(high) << 16 : expand_rvc(low);
        Decoded dec = decode(insn);
        return dec.legal && !dec.reserved_rm && dec.fu != FU_CSR && dec.fu != FU_SYS &&
               dec.fu != FU_AMO && dec.fu != FU_EXC;
    }

    // Body code from at up to end. A conditional branch may skip forward
    // inside it, up to end itself when reach_end is set.
    bool straight(uint64_t at, uint64_t end, bool reach_end, OpenRegion& region)
    {
        while (at < end) {
            uint32_t insn = 0;
            unsigned size = 0;
            if (!body_insn(at, insn, size))
                return false;
            Decoded body = decode(insn);
            region.uops++;
            if (body.fu == FU_BRU) {
                uint64_t target = at + int64_t(int32_t(body.imm));
                bool     inside = target > at && (target < end || (reach_end && target == end));
                if (body.cfi != CFI_BR || !inside || ++region.branches > RGN_BR_MAX)
                    return false;
            }
            at += size;
        }
        return at == end;
    }

    // Body code from at that ends in a JAL x0 or conditional branch to a
    // join in [join_lo, join_hi), which becomes the jumper. Conditional
    // branches before it skip forward, no further than the jumper.
    bool to_jumper(uint64_t at, uint64_t limit, uint64_t join_lo, uint64_t join_hi,
                   OpenRegion& region)
    {
        uint64_t reach = 0;
        while (at < limit && region.uops < RGN_UOP_MAX) {
            uint32_t insn = 0;
            unsigned size = 0;
            if (!body_insn(at, insn, size))
                return false;
            Decoded body = decode(insn);
            region.uops++;
            if (body.fu == FU_BRU) {
                uint64_t target = at + int64_t(int32_t(body.imm));
                bool     jump   = body.op == OP_JAL && !body.dst.valid;
                if ((jump || body.cfi == CFI_BR) && target >= join_lo && target < join_hi) {
                    region.jumper     = at;
                    region.has_jumper = true;
                    region.join       = target;
                    region.first_hi   = at + size;
                    return reach <= at;
                }
                if (body.cfi != CFI_BR || target <= at || ++region.branches > RGN_BR_MAX)
                    return false;
                reach = std::max(reach, target);
            }
            at += size;
        }
        return false;
    }

    bool forward_shape(uint64_t fall, uint64_t target, OpenRegion& region)
    {
        OpenRegion shape;
        shape.uops     = 1;
        shape.first_lo = fall;
        shape.other_lo = target;
        if (to_jumper(fall, target, target + 1, UINT64_MAX, shape) && shape.first_hi == target) {
            shape.other_hi = shape.join;
            if (!straight(target, shape.join, true, shape))
                return false;
        } else {
            shape          = OpenRegion();
            shape.uops     = 1;
            shape.first_lo = fall;
            shape.first_hi = target;
            shape.other_lo = target;
            shape.other_hi = target;
            shape.join     = target;
            if (!straight(fall, target, true, shape))
                return false;
        }
        if (shape.uops > RGN_UOP_MAX)
            return false;
        region = shape;
        return true;
    }

    // Forward hammocks: the not-taken path up to the target, optionally
    // ending in a jumper past it over the else-path (first path 0), or a
    // target whose code ends in a jumper back between the fall-through and
    // the target (first path 1)
    bool find_hammock(uint64_t pc, unsigned length, const Decoded& dec, OpenRegion& region)
    {
        uint64_t target = pc + int64_t(int32_t(dec.imm));
        uint64_t fall   = pc + length;
        if (target <= fall)
            return false;

        if (target - pc <= 4 * RGN_UOP_MAX && forward_shape(fall, target, region))
            return true;

        OpenRegion shape;
        shape.uops       = 1;
        shape.first_path = true;
        shape.first_lo   = target;
        shape.other_lo   = fall;
        if (!to_jumper(target, target + 4 * RGN_UOP_MAX, fall, target, shape))
            return false;
        shape.other_hi = shape.join;
        if (!straight(fall, shape.join, true, shape) || shape.uops > RGN_UOP_MAX)
            return false;
        region = shape;
        return true;
    }

    // Role, tag and path of the next micro-op. Returns false when the region
    // must wait for a tag.
    bool mark_region(DispatchSlot& slot, const Decoded& dec, Entry& entry)
    {
        if (open.valid) {
            bool first = slot.pc >= open.first_lo && slot.pc < open.first_hi;
            bool other = open.has_jumper && slot.pc >= open.other_lo && slot.pc < open.other_hi;
            bool late  = inject_now("early") && !open.has_jumper && open.uops >= 3 &&
                         slot.pc + (slot.rvc ? 2 : 4) == open.first_hi;
            if (late) {
                place_fault();
                fault_tag = int(open.tag);
                close_region();
            } else if (first || other) {
                slot.role = slot.pc == open.jumper && open.has_jumper ? ROLE_JUMPER : ROLE_BODY;
                slot.gtag = uint8_t(open.tag);
                slot.path = first ? open.first_path : !open.first_path;
                if (inject_now("mark") && slot.pc != open.first_lo) {
                    place_fault();
                    slot.path = !slot.path;
                }
            }
        } else if (region_percent && dec.fu == FU_BRU && dec.cfi == CFI_BR &&
                   rng() % 100 < region_percent) {
            OpenRegion region;
            unsigned   tag = 0;
            if (find_hammock(slot.pc, slot.rvc ? 2 : 4, dec, region) && free_tag(tag)) {
                region.valid = true;
                region.tag   = tag;
                open         = region;
                TagState& state = tags[tag];
                state           = TagState();
                state.guard_live = true;
                state.fetching   = true;
                state.diverged   = rng() % 100 < diverge_percent;
                pending.push_back(tag);
                slot.role        = ROLE_GUARD;
                slot.gtag        = uint8_t(tag);
                regions_opened++;
                taken_first += region.first_path;
                with_branches += region.branches > 0;
                branch_jumpers += region.has_jumper && branch_at(region.jumper);
                if (region.uops > largest_region)
                    largest_region = region.uops;
            }
        }
        if (slot.role != ROLE_NONE) {
            tags[slot.gtag].live++;
            entry.role = slot.role;
            entry.gtag = slot.gtag;
            entry.path = slot.path;
        }
        return true;
    }

    bool branch_at(uint64_t pc)
    {
        uint32_t insn = 0;
        unsigned size = 0;
        return body_insn(pc, insn, size) && decode(insn).cfi == CFI_BR;
    }

    bool inject_now(const char* name) const
    {
        return inject == name && !injected && regions_opened > 20;
    }

    void close_region()
    {
        if (open.valid)
            tags[open.tag].fetching = false;
        open = OpenRegion();
    }

    // A tag is free when nothing of its last region is in flight. The gtag
    // fault gives out the tag of an unresolved guard instead.
    bool free_tag(unsigned& tag)
    {
        bool     reuse = inject == "gtag" && !injected && regions_opened > 20;
        unsigned start = unsigned(rng() % GTAG_N);
        for (unsigned pass = reuse ? 0 : 1; pass < 2; pass++) {
            for (unsigned i = 0; i < GTAG_N; i++) {
                unsigned  index = (start + i) % GTAG_N;
                TagState& state = tags[index];
                bool busy = state.live > 0 || state.fetching ||
                            std::find(pending.begin(), pending.end(), index) != pending.end() ||
                            (status.valid && status.tag == index);
                if (pass == 0 && state.guard_live && !state.resolved) {
                    place_fault();
                    tag = index;
                    return true;
                }
                if (pass == 1 && !busy) {
                    tag = index;
                    return true;
                }
            }
        }
        return false;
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
        place_fault();
    }

    // A fault placed in a dispatch slot counts once its group transfers, and
    // a region end placed early once its closed status transfers. A flush
    // that drops the group or the guard first takes the fault back, because
    // the model never sees it.
    void place_fault()
    {
        injected       = true;
        fault_in_group = true;
    }

    void drop_group()
    {
        group = DispatchGroup();
        if (fault_in_group) {
            injected  = false;
            fault_tag = -1;
        }
        fault_in_group = false;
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
    bool                 injected       = false;
    bool                 fault_in_group = false;
    int                  fault_tag      = -1;
    uint64_t             renamed  = 0;
    uint64_t             cycle    = 0;
    OpenRegion           open;
    Status               status;
    TagState             tags[GTAG_N];
    std::deque<unsigned> pending;
    uint64_t             sent_uops     = 0;
    uint64_t             retired_dsts  = 0;
};

// Text of the rule that the model's first error must name for each fault
std::string fault_rule(const std::string& fault)
{
    static const std::map<std::string, std::string> RULES = {
        {"src",    "src"},
        {"dst",    "dst_preg"},
        {"old",    "dst_old"},
        {"op",     "op expected"},
        {"pc",     "pc (predicted path)"},
        {"ckpt",   "ckpt"},
        {"fetch",  "FU_EXC"},
        {"gtag",   "guard given a tag"},
        {"status", "region status"},
        {"lose",   "dst_preg (head of"},
        {"mark",   "path (first path"},
        {"early",  "closed region"},
    };
    const auto found = RULES.find(fault);
    return found == RULES.end() ? fault : found->second;
}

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
    unsigned    region_percent  = 0;
    unsigned    diverge_percent = 0;
    unsigned    status_lag      = 0;
    std::string rgn_mode        = "none";
    bool        stepped         = false;
    for (int i = 3; i < argc; i++) {
        std::string arg = argv[i];
        if (arg.rfind("isa=", 0) == 0)
            isa = arg.substr(4);
        else if (arg.rfind("rgn=", 0) == 0)
            region_percent = unsigned(std::strtoul(arg.c_str() + 4, nullptr, 0));
        else if (arg.rfind("div=", 0) == 0)
            diverge_percent = unsigned(std::strtoul(arg.c_str() + 4, nullptr, 0));
        else if (arg.rfind("lag=", 0) == 0)
            status_lag = unsigned(std::strtoul(arg.c_str() + 4, nullptr, 0));
        else if (arg.rfind("rgnmode=", 0) == 0)
            rgn_mode = arg.substr(8);
        else if (arg == "stepped")
            stepped = true;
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

    config.spike_stepped = stepped;
    if (rgn_mode == "random")
        config.rgn_backpressure = Backpressure::RANDOM;
    else if (rgn_mode == "bursty")
        config.rgn_backpressure = Backpressure::BURSTY;
    else if (rgn_mode == "hold")
        config.rgn_backpressure = Backpressure::HOLD;

    BackEnd  be(mem, config);
    FrontEnd fe(mem, seed * 7919 + 1, fault);
    fe.region_percent  = region_percent;
    fe.diverge_percent = diverge_percent;
    fe.status_lag      = status_lag;
    be.reset(program.entry);

    size_t   matched = 0;
    bool     ok      = true;
    uint64_t limit   = 200 * (expected.size() + 1000);

    while (!be.done() && be.cycle() < limit && ok) {
        bool rgn_ready = be.rgn_ready();
        be.sample_region(fe.rgn_valid(), fe.rgn_gtag(), fe.rgn_diverged());
        bool transferred = be.sample_dispatch(fe.current());
        ResolutionOut res = be.resolution();
        RetireOut     ret = be.retirement();
        RedirectOut   red = be.redirect();
        be.tick();
        fe.clock(transferred, rgn_ready, res, ret, red);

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
    if (!fault.empty() && !fe.fault_injected()) {
        std::printf("FAIL: %s fault never injected\n", fault.c_str());
        ok = false;
    } else if (!fault.empty()) {
        bool reported = be.failed() && be.errors().front().find(fault_rule(fault)) != std::string::npos;
        std::printf("%s: injected %s fault %s by the model\n", reported ? "PASS" : "FAIL",
                    fault.c_str(), reported ? "reported" : "not reported");
        return reported ? 0 : 1;
    }

    const BackEndStats& s = be.stats();
    std::printf("%s: %zu retirements matched, %" PRIu64 " cycles, %" PRIu64 " mispredicts, %" PRIu64
                " redirects, %" PRIu64 " traps, %" PRIu64 " interrupts\n",
                ok ? "PASS" : "FAIL", matched, s.cycles, s.mispredicts, s.redirects, s.traps,
                s.interrupts);
    if (region_percent)
        std::printf("regions: %" PRIu64 " guards (%" PRIu64 " fetched taken first, %" PRIu64
                    " with body branches, %" PRIu64 " with a branch as jumper), %" PRIu64
                    " diverged, %" PRIu64 " false-path and %" PRIu64
                    " true-path body micro-ops retired, %" PRIu64
                    " interrupts in a region, largest region %" PRIu64 ", %u micro-ops held"
                    " behind a guard\n",
                    s.guards, fe.taken_first, fe.with_branches, fe.branch_jumpers, s.diverged,
                    s.false_path_retired, s.true_body_retired, s.region_interrupts,
                    fe.largest_region, s.largest_region_held);
    return ok ? 0 : 1;
}
