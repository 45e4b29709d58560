// =============================================================================
// cover_monitor.cpp : test-plan cover points seen at the ports
// =============================================================================

#include "cover_monitor.h"

namespace lv {

namespace {

constexpr uint8_t CFI_BR    = 1;
constexpr uint8_t CFI_CALL  = 3;
constexpr uint8_t CFI_JALR  = 4;
constexpr uint8_t CFI_ICALL = 5;
constexpr uint8_t CFI_RET   = 6;

constexpr uint8_t FLT_IPF    = 2;
constexpr uint8_t KIND_TRAP  = 0;
constexpr uint8_t KIND_SFENCE = 3;
constexpr uint64_t INTERRUPT = uint64_t(1) << 63;

constexpr unsigned RAS_DEPTH = 32;

constexpr uint8_t ROLE_NONE   = 0;
constexpr uint8_t ROLE_GUARD  = 1;
constexpr uint8_t ROLE_BODY   = 2;
constexpr uint8_t ROLE_JUMPER = 3;

const char* const TYPE_NAME[] = {"1", "2", "3", "B"};

// Sign of the offset of a conditional branch, 32-bit or compressed
bool backward_branch(uint32_t insn, bool rvc)
{
    return rvc ? ((insn >> 12) & 1) != 0 : ((insn >> 31) & 1) != 0;
}

// Operations of OP-FP that round, by funct7 bits 6:2
bool rounds(uint32_t insn)
{
    const unsigned opcode = insn & 0x7f;
    if (opcode == 0x43 || opcode == 0x47 || opcode == 0x4b || opcode == 0x4f)
        return true;
    if (opcode != 0x53)
        return false;
    const unsigned function = insn >> 27;
    return function <= 3 || function == 0x0b || function == 0x08 || function == 0x18 || function == 0x1a;
}

std::string list(const std::set<unsigned>& values)
{
    if (values.empty())
        return "-";
    std::string text;
    for (unsigned value : values)
        text += (text.empty() ? "" : ",") + std::to_string(value);
    return text;
}

} // namespace

CoverMonitor::CoverMonitor()
{
    for (unsigned point : {1u, 2u, 3u, 4u, 5u, 6u, 8u, 9u, 16u, 19u, 23u, 24u, 25u, 27u, 28u, 32u})
        hits[point] = 0;
}

unsigned CoverMonitor::Region::type() const
{
    if (backward)
        return TYPE_BACKWARD;
    if (taken_first)
        return TYPE_THREE;
    return jumper ? TYPE_TWO : TYPE_ONE;
}

// Regions follow each other in dispatch order, so a region ends at the first
// micro-op that is not of it
void CoverMonitor::close_region()
{
    if (!open_region)
        return;
    opened[regions[open_region].type()]++;
    open_region = 0;
}

void CoverMonitor::dispatch_region(const DispatchSlot& slot)
{
    if (slot.role == ROLE_GUARD || slot.role == ROLE_NONE)
        close_region();
    if (slot.role == ROLE_GUARD) {
        // A region whose guard has resolved but whose body still waits
        for (const InFlight& older : in_flight)
            if (older.role == ROLE_BODY && regions.count(older.region) && regions[older.region].guard_done) {
                hit(32);
                break;
            }
        Region region;
        region.guard_pc     = slot.pc;
        region.fall_through = slot.pc + (slot.rvc ? 2 : 4);
        region.backward     = backward_branch(slot.insn, slot.rvc);
        open_region         = ++region_count;
        regions[open_region] = region;
        return;
    }
    if (!open_region || slot.role == ROLE_NONE)
        return;
    Region& region = regions[open_region];
    if (!region.first_seen) {
        region.first_seen  = true;
        region.taken_first = slot.pc != region.fall_through && !region.backward;
    }
    if (slot.role == ROLE_JUMPER) {
        region.jumper = true;
        hit(27);
    }
}

// Drop every micro-op younger than the one holding ckpt
void CoverMonitor::flush_after(uint8_t ckpt)
{
    for (size_t index = in_flight.size(); index-- > 0;) {
        if (in_flight[index].ckpt_valid && in_flight[index].ckpt == ckpt) {
            in_flight.erase(in_flight.begin() + long(index) + 1, in_flight.end());
            return;
        }
    }
}

void CoverMonitor::reset()
{
    priv           = 3;
    translated     = false;
    after_redirect = false;
    started        = false;
    fault_pending  = false;
    call_depth     = 0;
    open_region    = 0;
    in_flight.clear();
    regions.clear();
}

void CoverMonitor::hit(unsigned point, unsigned count)
{
    hits[point] += count;
}

void CoverMonitor::cycle(const CoverCycle& port)
{
    const RedirectOut& redirect = *port.redirect;

    // Retirements are older than any flush in the same cycle
    for (unsigned index = 0; index < RET_N; index++) {
        const RetireSlot& slot = port.retirement->slot[index];
        if (!slot.valid)
            continue;
        const bool wide = !slot.rvc;
        if (wide && (slot.pc & 31) == 30)
            hit(1);
        if (wide && (slot.pc & 63) == 62)
            hit(2);
        if (wide && (slot.pc & 0xfff) == 0xffe)
            hit(translated ? 4 : 3);

        if (slot.false_path)
            hit(28);
        if (!in_flight.empty() && in_flight.front().pc == slot.pc)
            in_flight.pop_front();
        else
            in_flight.clear();

        if (slot.cfi == CFI_CALL || slot.cfi == CFI_ICALL) {
            if (++call_depth > int(RAS_DEPTH))
                hit(8);
        } else if (slot.cfi == CFI_RET && call_depth > 0) {
            call_depth--;
        }

        if (slot.cfi == CFI_BR) {
            if (slot.taken && slot.target < slot.pc) {
                if (backward_fallen.count(slot.pc) && !backward_taken.count(slot.pc))
                    hit(19);
                backward_taken.insert(slot.pc);
            } else if (!slot.taken) {
                if (backward_taken.count(slot.pc) && !backward_fallen.count(slot.pc))
                    hit(19);
                backward_fallen.insert(slot.pc);
            }
        }
    }

    // Flushes. The start redirect after reset has the trap kind but no trap
    bool flush = false;
    if (redirect.valid) {
        flush = true;
        if (started)
            redirect_kinds.insert(redirect.kind);
        privileges.insert(redirect.priv);
        priv       = redirect.priv;
        translated = priv != 3 && (redirect.satp >> 60) != 0;
        if (redirect.kind == KIND_SFENCE)
            sfence_forms.insert(unsigned(redirect.sf_vaddr_valid) * 2 + unsigned(redirect.sf_asid_valid));
        if (redirect.kind == KIND_TRAP && started) {
            if (port.trap_cause & INTERRUPT)
                interrupts.insert(unsigned(port.trap_cause & 0xff));
            else
                causes.insert(unsigned(port.trap_cause & 0xff));
        }

        // An interrupt with the next micro-op to retire inside a region
        if (redirect.kind == KIND_TRAP && started && (port.trap_cause & INTERRUPT) && !in_flight.empty()) {
            const InFlight& next = in_flight.front();
            if ((next.role == ROLE_BODY || next.role == ROLE_JUMPER) && regions.count(next.region))
                interrupted[regions[next.region].type()]++;
        }
        in_flight.clear();
        close_region();
        fault_pending = false;
        started       = true;
    } else {
        for (unsigned index = 0; index < RES_N && !flush; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (!slot.valid || !(slot.mispredict || slot.diverged))
                continue;
            flush = true;
            if (slot.diverged)
                hit(25);
            flush_after(slot.ckpt);
            close_region();
            const uint8_t cfi = ckpt_cfi[slot.ckpt & 15];
            if (slot.mispredict && (cfi == CFI_JALR || cfi == CFI_ICALL))
                hit(9);
            if (fault_pending)
                hit(16);
            fault_pending = false;
        }
    }

    // Dispatch transfers
    const DispatchGroup& group = *port.group;
    if (group.valid && port.dis_ready && !flush) {
        for (unsigned index = 0; index < DISP_N; index++) {
            const DispatchSlot& slot = group.slot[index];
            if (!slot.valid)
                continue;
            if (after_redirect && index == 0 && !slot.rvc && (slot.pc & 63) == 62)
                hit(5);
            if (slot.rvc && slot.cfi != 0 && (slot.pc & 31) == 30)
                hit(6);
            if (slot.ckpt_valid)
                ckpt_cfi[slot.ckpt & 15] = slot.cfi;
            dispatch_region(slot);
            InFlight entry;
            entry.pc         = slot.pc;
            entry.role       = slot.role;
            entry.ckpt_valid = slot.ckpt_valid;
            entry.ckpt       = slot.ckpt;
            entry.region     = slot.role == ROLE_NONE ? 0 : open_region;
            in_flight.push_back(entry);
            if (slot.flt == FLT_IPF)
                fault_pending = true;
            if (slot.flt == 0 && rounds(slot.insn)) {
                const unsigned mode = (slot.insn >> 12) & 7;
                if (mode <= 4 || mode == 7)
                    rounding.insert(mode);
            }
        }
        after_redirect = false;
    }
    if (flush)
        after_redirect = true;

    // Resolutions of guards, and region statuses
    if (!redirect.valid) {
        for (unsigned index = 0; index < RES_N; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (!slot.valid)
                continue;
            for (const InFlight& entry : in_flight)
                if (entry.role == ROLE_GUARD && entry.ckpt_valid && entry.ckpt == slot.ckpt &&
                    regions.count(entry.region))
                    regions[entry.region].guard_done = true;
        }
    }
    if (port.rgn_valid && port.rgn_ready)
        hit(port.rgn_diverged ? 24 : 23);

    // Forget regions with nothing left in flight
    while (!regions.empty()) {
        const uint64_t oldest = regions.begin()->first;
        if (oldest == open_region)
            break;
        bool live = false;
        for (const InFlight& entry : in_flight)
            live = live || entry.region == oldest;
        if (live)
            break;
        regions.erase(regions.begin());
    }

    if (port.walk_done && !port.walk_fault)
        leaf_levels.insert(port.walk_level);
}

std::string CoverMonitor::report() const
{
    std::string text = "COVER";
    for (const auto& entry : hits)
        text += " CP" + std::to_string(entry.first) + "=" + std::to_string(entry.second);
    text += " CP11=" + list(causes);
    text += " CP12=" + list(redirect_kinds);
    text += " CP13=" + list(sfence_forms);
    text += " CP14=" + list(leaf_levels);
    text += " CP15=" + list(privileges);
    text += " CP17=" + list(interrupts);
    text += " CP20=" + list(rounding);

    std::string types;
    std::string inside;
    for (unsigned type = 0; type < TYPE_N; type++) {
        types += std::string(type ? "," : "") + TYPE_NAME[type] + ":" + std::to_string(opened[type]);
        inside += std::string(type ? "," : "") + TYPE_NAME[type] + ":" + std::to_string(interrupted[type]);
    }
    text += " CP22=" + types;
    text += " CP26=" + inside;

    // Points that need observation points inside the block, none of which
    // the testbench probes yet
    text += " CP29=uncollected CP30=uncollected CP31=uncollected";
    return text;
}

} // namespace lv
