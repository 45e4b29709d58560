// =============================================================================
// cover_monitor.cpp : test-plan cover points seen at the ports
// =============================================================================

#include "cover_monitor.h"

#include <algorithm>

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

const char* const TYPE_NAME[]  = {"1", "2", "3", "B"};
const char* const CAUSE_NAME[] = {"reconv", "guard", "fault", "size", "ckpt", "unknown"};
const char* const THROTTLE_STATE[] = {"N", "LG", "G", "LB", "B"};
const char* const FLUSH_KIND[]     = {"BE", "RES", "PD", "P2", "P1", "OT"};
const char* const KILL_KIND[]      = {"K", "K1", "K1J2", "K1J3", "KJ"};
const char* const FLUSH_MEET[]     = {"hit", "offer", "miss", "fill", "walk", "wresp", "wpf", "late", "latepf", "dis", "f0", "flt", "take"};

constexpr unsigned POINT_FTQ_FULL  = 10;
constexpr unsigned POINT_LEARN     = 18;
constexpr unsigned POINT_BODY_MAX  = 29;
constexpr unsigned POINT_ADOPT     = 30;
constexpr unsigned POINT_THROTTLE  = 31;
constexpr unsigned POINT_MEET      = 33;
constexpr unsigned POINT_PAIR      = 34;
constexpr unsigned POINT_KILL      = 35;
constexpr unsigned FLUSH_KINDS     = 6;
constexpr unsigned FLUSH_MEETS     = 13;
constexpr unsigned THROTTLE_STATES = 5;
constexpr unsigned KILL_KINDS      = 5;
constexpr unsigned PROBE_PRESENT   = 0xffff;

// Region limits of region marking
constexpr unsigned RGN_BR_MAX   = 8;
constexpr unsigned BODY_SLACK   = 8;
constexpr unsigned BODY_MAX_MIN = 8;
constexpr unsigned BODY_MAX_MAX = 32;
constexpr size_t   REGIONS_KEPT = 64;

constexpr unsigned BW_BLOCK      = 8;
constexpr unsigned BW_PERIODS[]  = {16, 17};
constexpr size_t   BW_RUN_KEPT   = 18;
constexpr uint64_t LEARN_BACKWARD = 4;

// Sign of the offset of a conditional branch, 32-bit or compressed
bool backward_branch(uint32_t insn, bool rvc)
{
    return rvc ? ((insn >> 12) & 1) != 0 : ((insn >> 31) & 1) != 0;
}

int64_t sign_extend(uint64_t value, unsigned bits)
{
    const uint64_t sign = uint64_t(1) << (bits - 1);
    return int64_t((value ^ sign) - sign);
}

// Encoded target of a conditional branch or direct jump, 0 for anything else
uint64_t encoded_target(uint64_t pc, uint32_t insn, bool rvc)
{
    if (rvc) {
        const unsigned quadrant = insn & 3;
        const unsigned funct3   = (insn >> 13) & 7;
        if (quadrant != 1)
            return 0;
        if (funct3 == 5) {
            const uint64_t offset = ((insn >> 12) & 1) << 11 | ((insn >> 11) & 1) << 4 | ((insn >> 9) & 3) << 8 |
                                    ((insn >> 8) & 1) << 10 | ((insn >> 7) & 1) << 6 | ((insn >> 6) & 1) << 7 |
                                    ((insn >> 3) & 7) << 1 | ((insn >> 2) & 1) << 5;
            return pc + sign_extend(offset, 12);
        }
        if (funct3 == 6 || funct3 == 7) {
            const uint64_t offset = ((insn >> 12) & 1) << 8 | ((insn >> 10) & 3) << 3 | ((insn >> 5) & 3) << 6 |
                                    ((insn >> 3) & 3) << 1 | ((insn >> 2) & 1) << 5;
            return pc + sign_extend(offset, 9);
        }
        return 0;
    }
    const unsigned opcode = insn & 0x7f;
    if (opcode == 0x63) {
        const uint64_t offset = ((insn >> 31) & 1) << 12 | ((insn >> 7) & 1) << 11 | ((insn >> 25) & 0x3f) << 5 |
                                ((insn >> 8) & 0xf) << 1;
        return pc + sign_extend(offset, 13);
    }
    if (opcode == 0x6f) {
        const uint64_t offset = ((insn >> 31) & 1) << 20 | ((insn >> 12) & 0xff) << 12 | ((insn >> 20) & 1) << 11 |
                                ((insn >> 21) & 0x3ff) << 1;
        return pc + sign_extend(offset, 21);
    }
    return 0;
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
    for (unsigned point : {1u, 2u, 3u, 4u, 5u, 6u, 8u, 9u, 16u, 19u, 21u, 23u, 24u, 25u, 27u, 28u, 32u})
        hits[point] = 0;
    for (unsigned period : BW_PERIODS)
        taken_periods[period] = 0;
}

// Retire-order control flow behind CP7 and CP21
void CoverMonitor::retire_flow(const RetireSlot& slot)
{
    const uint64_t next     = slot.pc + (slot.rvc ? 2 : 4);
    const bool     transfer = slot.taken || (slot.cfi != 0 && slot.cfi != CFI_BR);

    // A loop of N blocks repeats its taken PCs with period N, none twice in between
    since_taken++;
    if (transfer) {
        if (since_taken != BW_BLOCK)
            taken_run.clear();
        taken_run.push_back(slot.pc);
        if (taken_run.size() > BW_RUN_KEPT)
            taken_run.pop_front();
        for (unsigned period : BW_PERIODS) {
            if (taken_run.size() < period + 1 || taken_run.back() != taken_run[taken_run.size() - 1 - period])
                continue;
            std::set<uint64_t> distinct(taken_run.end() - period, taken_run.end());
            if (distinct.size() == period)
                taken_periods[period]++;
        }
        since_taken = 0;
    }

    if (in_hammock && (slot.pc <= hammock_guard || slot.pc >= hammock_reconv))
        in_hammock = false;
    if (slot.cfi == CFI_BR && !slot.taken && branch_targets.count(slot.pc) && branch_targets[slot.pc] > next) {
        in_hammock     = true;
        hammock_guard  = slot.pc;
        hammock_reconv = branch_targets[slot.pc];
    }
    retired_any   = true;
    last_pc       = slot.pc;
    last_next     = next;
    last_transfer = transfer;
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
// micro-op that is not of it. E1, E2 and E3 let that micro-op leave de, and
// the rules are applied to it in their order. E4 and E5 cut the region before
// a group that then waits for the guard's divergence flush, so no micro-op
// after such a region is ever dispatched (diverged_flush).
void CoverMonitor::close_region(const DispatchSlot* next)
{
    if (!open_region)
        return;
    Region& region = regions[open_region];
    opened[region.type()]++;
    region.ended = true;
    if (next) {
        if (region.reconv_known && next->pc == region.reconv)
            region.cause = END_RECONV;
        else if (next->role == ROLE_GUARD)
            region.cause = END_GUARD;
        else if (next->flt != 0)
            region.cause = END_FAULT;
        else if (!region.described && !region.jumper && region.type() == TYPE_THREE)
            region.cause = END_RECONV;
    }
    count_cause(region);
    open_region = 0;
}

// A divergence flush that takes effect. When the open region is the guard's
// own, nothing after it left de, so a limit cut ended it.
void CoverMonitor::diverged_flush(const ResolutionSlot& slot)
{
    size_t guard = in_flight.size();
    for (size_t index = 0; index < in_flight.size(); index++)
        if (in_flight[index].role == ROLE_GUARD && in_flight[index].ckpt_valid && in_flight[index].ckpt == slot.ckpt)
            guard = index;
    if (guard == in_flight.size())
        return;

    for (size_t index = guard + 1; index < in_flight.size(); index++)
        if (in_flight[index].role == ROLE_GUARD) {
            younger_flushed++;
            break;
        }

    if (!open_region || in_flight[guard].region != open_region)
        return;
    // The cut group is never seen. E4 can end the region at any of its slots,
    // and E5 at its one checkpoint, so a region near both limits is not told.
    Region&    region     = regions[open_region];
    const bool ckpts_full = region.body_ckpts >= RGN_BR_MAX;
    const bool size_reach = region.body + DISP_N - 1 >= region.limit;
    if (region.body >= region.limit || (size_reach && !ckpts_full))
        region.cause = END_SIZE;
    else if (ckpts_full && !size_reach)
        region.cause = END_CKPT;
    close_region(nullptr);
}

void CoverMonitor::count_cause(Region& region)
{
    if (region.ended && region.status_seen && region.diverged)
        causes_seen[region.cause]++;
}

void CoverMonitor::dispatch_region(const DispatchSlot& slot)
{
    if (slot.role == ROLE_GUARD || slot.role == ROLE_NONE)
        close_region(&slot);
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
        region.target       = encoded_target(slot.pc, slot.insn, slot.rvc);
        region.backward     = backward_branch(slot.insn, slot.rvc);
        region.gtag         = slot.gtag;
        region.reconv       = region.backward ? region.fall_through : region.target;
        region.limit        = std::min(std::max(body_max, BODY_MAX_MIN), BODY_MAX_MAX) + BODY_SLACK;
        if (descriptors.count(slot.pc)) {
            region.reconv       = descriptors[slot.pc];
            region.reconv_known = true;
            region.described    = true;
        }
        open_region         = ++region_count;
        regions[open_region] = region;
        while (regions.size() > REGIONS_KEPT)
            regions.erase(regions.begin());
        return;
    }
    if (!open_region || slot.role == ROLE_NONE)
        return;
    Region& region = regions[open_region];
    if (!region.first_seen) {
        region.first_seen  = true;
        region.taken_first = slot.pc != region.fall_through && !region.backward;
        if (!region.described)
            region.reconv_known = region.type() == TYPE_ONE || region.backward;
    }
    region.body++;
    if (slot.ckpt_valid)
        region.body_ckpts++;
    if (slot.role == ROLE_JUMPER) {
        if (!region.jumper && !region.described) {
            region.reconv       = encoded_target(slot.pc, slot.insn, slot.rvc);
            region.reconv_known = region.reconv != 0;
        }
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
    since_taken    = 0;
    taken_run.clear();
    in_hammock     = false;
    retired_any    = false;
    descriptors.clear();
}

void CoverMonitor::descriptor(uint64_t pc, uint64_t reconv)
{
    descriptors[pc] = reconv;
}

void CoverMonitor::observe(unsigned point, unsigned value)
{
    if (point == POINT_BODY_MAX)
        body_max = value;
    if (point == POINT_FTQ_FULL) {
        ftq_probed = true;
        if (value != PROBE_PRESENT)
            ftq_full_flushes++;
    }
    if (point == POINT_LEARN) {
        learn_probed = true;
        if (value != PROBE_PRESENT)
            learned[value]++;
    }
    if (point == POINT_ADOPT) {
        adopt_probed = true;
        if (value != PROBE_PRESENT)
            adoptions++;
    }
    if (point == POINT_MEET) {
        meet_probed = true;
        if (value != PROBE_PRESENT)
            flush_meets[value]++;
    }
    if (point == POINT_PAIR) {
        pair_probed = true;
        if (value != PROBE_PRESENT)
            flush_pairs[value]++;
    }
    if (point == POINT_KILL) {
        kill_probed = true;
        if (value != PROBE_PRESENT)
            kills[value]++;
    }
    if (point != POINT_THROTTLE)
        return;
    throttle_probed = true;
    if (value != PROBE_PRESENT)
        throttle_moves[value]++;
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
        else
            retire_flow(slot);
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

        // An interrupt whose next instruction lies inside a body that the
        // guard fell through into
        if (redirect.kind == KIND_TRAP && started && (port.trap_cause & INTERRUPT) && in_hammock &&
            retired_any && !last_transfer && last_pc >= hammock_guard && last_next < hammock_reconv)
            hit(21);

        // An interrupt with the next micro-op to retire inside a region, by
        // type and by the guard direction that put that micro-op on the true path
        if (redirect.kind == KIND_TRAP && started && (port.trap_cause & INTERRUPT) && !in_flight.empty()) {
            const InFlight& next = in_flight.front();
            if ((next.role == ROLE_BODY || next.role == ROLE_JUMPER) && regions.count(next.region))
                interrupted[regions[next.region].type()][next.path]++;
        }
        in_flight.clear();
        close_region(nullptr);
        fault_pending = false;
        started       = true;
    } else {
        for (unsigned index = 0; index < RES_N && !flush; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (!slot.valid || !(slot.mispredict || slot.diverged))
                continue;
            flush = true;
            if (slot.diverged) {
                hit(25);
                diverged_flush(slot);
            }
            flush_after(slot.ckpt);
            close_region(nullptr);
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
            if (slot.cfi == CFI_BR && slot.flt == 0)
                branch_targets[slot.pc] = encoded_target(slot.pc, slot.insn, slot.rvc);
            dispatch_region(slot);
            InFlight entry;
            entry.pc         = slot.pc;
            entry.role       = slot.role;
            entry.ckpt_valid = slot.ckpt_valid;
            entry.ckpt       = slot.ckpt;
            entry.region     = slot.role == ROLE_NONE ? 0 : open_region;
            entry.path       = slot.path;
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
    if (port.rgn_valid && port.rgn_ready) {
        hit(port.rgn_diverged ? 24 : 23);
        for (auto entry = regions.rbegin(); entry != regions.rend(); ++entry) {
            Region& region = entry->second;
            if (region.gtag != port.rgn_gtag || region.status_seen)
                continue;
            region.status_seen = true;
            region.diverged    = port.rgn_diverged;
            count_cause(region);
            break;
        }
    }

    if (port.walk_done && !port.walk_fault)
        leaf_levels.insert(port.walk_level);
}

std::string CoverMonitor::report() const
{
    std::string text = "COVER";
    for (const auto& entry : hits)
        text += " CP" + std::to_string(entry.first) + "=" + std::to_string(entry.second);
    std::string periods;
    for (const auto& period : taken_periods)
        periods += std::string(periods.empty() ? "" : ",") + std::to_string(period.first) + ":" +
                   std::to_string(period.second);
    text += " CP7=" + periods;
    text += " CP10=" + (ftq_probed ? std::to_string(ftq_full_flushes) : std::string("uncollected"));
    text += " CP11=" + list(causes);
    text += " CP12=" + list(redirect_kinds);
    text += " CP13=" + list(sfence_forms);
    text += " CP14=" + list(leaf_levels);
    text += " CP15=" + list(privileges);
    text += " CP17=" + list(interrupts);
    text += " CP20=" + list(rounding);

    std::string confirmed;
    for (const auto& entry : learned)
        confirmed += std::string(confirmed.empty() ? "" : ",") +
                     (entry.first & LEARN_BACKWARD ? "B" : "") + std::to_string(entry.first & 3) + ":" +
                     std::to_string(entry.second);
    text += " CP18=" + (learn_probed ? (confirmed.empty() ? std::string("-") : confirmed) : std::string("uncollected"));

    std::string types;
    std::string inside;
    std::string directions;
    for (unsigned type = 0; type < TYPE_N; type++) {
        types += std::string(type ? "," : "") + TYPE_NAME[type] + ":" + std::to_string(opened[type]);
        inside += std::string(type ? "," : "") + TYPE_NAME[type] + ":" +
                  std::to_string(interrupted[type][0] + interrupted[type][1]);
        for (unsigned taken = 0; taken < 2; taken++)
            directions += std::string(",") + TYPE_NAME[type] + (taken ? "T" : "N") + ":" +
                          std::to_string(interrupted[type][taken]);
    }
    text += " CP22=" + types;
    text += " CP26=" + inside + directions;

    std::string ends;
    for (unsigned cause = 0; cause < END_N; cause++)
        ends += std::string(cause ? "," : "") + CAUSE_NAME[cause] + ":" + std::to_string(causes_seen[cause]);
    text += " CP29=" + ends;
    text += " C3=" + std::to_string(younger_flushed);

    text += " CP30=" + (adopt_probed ? std::to_string(adoptions) : std::string("uncollected"));

    std::string moves;
    for (const auto& move : throttle_moves) {
        const unsigned from = move.first / 8;
        const unsigned to   = move.first % 8;
        moves += moves.empty() ? "" : ",";
        if (from < THROTTLE_STATES && to < THROTTLE_STATES)
            moves += std::string(THROTTLE_STATE[from]) + ">" + THROTTLE_STATE[to];
        else
            moves += std::to_string(from) + ">" + std::to_string(to);
        moves += ":" + std::to_string(move.second);
    }
    text += " CP31=" + (throttle_probed ? (moves.empty() ? std::string("-") : moves) : std::string("uncollected"));

    // Flush kind and what it met, value kind * 16 + event
    std::string meets;
    for (const auto& meet : flush_meets) {
        const unsigned kind  = meet.first / 16;
        const unsigned event = meet.first % 16;
        meets += meets.empty() ? "" : ",";
        if (kind < FLUSH_KINDS && event < FLUSH_MEETS)
            meets += std::string(FLUSH_KIND[kind]) + "." + FLUSH_MEET[event];
        else
            meets += std::to_string(kind) + "." + std::to_string(event);
        meets += ":" + std::to_string(meet.second);
    }
    text += " CP33=" + (meet_probed ? (meets.empty() ? std::string("-") : meets) : std::string("uncollected"));

    // Flushes in consecutive cycles, value older kind * 8 + younger kind
    std::string pairs;
    for (const auto& pair : flush_pairs) {
        const unsigned first  = pair.first / 8;
        const unsigned second = pair.first % 8;
        pairs += pairs.empty() ? "" : ",";
        if (first < FLUSH_KINDS && second < FLUSH_KINDS)
            pairs += std::string(FLUSH_KIND[first]) + ">" + FLUSH_KIND[second];
        else
            pairs += std::to_string(first) + ">" + std::to_string(second);
        pairs += ":" + std::to_string(pair.second);
    }
    text += " CP34=" + (pair_probed ? (pairs.empty() ? std::string("-") : pairs) : std::string("uncollected"));

    // Learner writes that end an open region
    std::string killed;
    for (const auto& kill : kills) {
        killed += killed.empty() ? "" : ",";
        killed += kill.first < KILL_KINDS ? std::string(KILL_KIND[kill.first]) : std::to_string(kill.first);
        killed += ":" + std::to_string(kill.second);
    }
    text += " CP48=" + (kill_probed ? (killed.empty() ? std::string("-") : killed) : std::string("uncollected"));
    return text;
}

} // namespace lv
