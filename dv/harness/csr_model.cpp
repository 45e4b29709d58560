// =============================================================================
// csr_model.cpp : control-register requester and register-map model
// =============================================================================

#include "csr_model.h"

#include <cinttypes>
#include <cstdio>

namespace csr_map {

uint64_t clamp(unsigned address, uint64_t value)
{
    const Control& field = CONTROL[address];
    if (field.low == 0 && field.high == 1)
        return value & 1;
    if (value < field.low)
        return field.low;
    if (value > field.high)
        return field.high;
    return value;
}

} // namespace csr_map

using namespace csr_map;

namespace {

bool is_control(unsigned address) { return address < CTL_N; }
bool is_counter(unsigned address) { return address >= CNT_BASE && address < CNT_BASE + CNT_N; }

std::string hex(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%" PRIx64, value);
    return text;
}

std::string name_of(unsigned address)
{
    if (is_control(address))
        return CONTROL[address].name;
    if (is_counter(address))
        return COUNTER_NAME[address - CNT_BASE];
    return "unmapped " + hex(address);
}

} // namespace

// =============================================================================
// Reset and set-up
// =============================================================================

void CsrRequester::reset(bool first_access)
{
    drive = Request();
    script.clear();
    expects.clear();
    cycle = 0;
    for (unsigned index = 0; index < CTL_N; index++)
        control[index] = CONTROL[index].reset;
    for (unsigned index = 0; index < CNT_N; index++) {
        counter[index]   = 0;
        floor[index]     = 0;
        ceiling[index]   = 0;
        write_now[index] = false;
        write_last[index] = false;
        written[index]   = 0;
        moved[index]     = false;
    }

    for (const auto& entry : setup_writes) {
        Request request;
        request.valid = true;
        request.addr  = entry.first;
        request.write = true;
        request.wdata = entry.second;
        script.push_back(request);
    }
    setup_left    = script.size();
    setup_accepts = script.size();
    hold       = setup_left != 0;
    if (sweep)
        plan_sweep();

    // The first cycle after reset offers a request, which must not transfer
    if (!script.empty()) {
        drive = script.front();
        script.pop_front();
    } else if (first_access && rate) {
        issue();
    }
}

// Every register read, written with illegal and legal values, read back and
// restored, then unmapped addresses
void CsrRequester::plan_sweep()
{
    auto read = [this](unsigned address) {
        Request request;
        request.valid = true;
        request.addr  = uint16_t(address);
        script.push_back(request);
    };
    auto write = [this](unsigned address, uint64_t value) {
        Request request;
        request.valid = true;
        request.addr  = uint16_t(address);
        request.write = true;
        request.wdata = value;
        script.push_back(request);
    };

    // Control values seen after the set-up writes
    uint64_t after_setup[CTL_N];
    for (unsigned index = 0; index < CTL_N; index++)
        after_setup[index] = CONTROL[index].reset;
    for (const auto& entry : setup_writes)
        if (is_control(entry.first))
            after_setup[entry.first] = clamp(entry.first, entry.second);

    for (unsigned address = 0; address < CTL_N; address++) {
        const Control& field = CONTROL[address];
        read(address);
        write(address, 0);
        read(address);
        write(address, ~0ULL);
        read(address);
        write(address, field.high + 1);
        read(address);
        write(address, (field.low + field.high) / 2);
        read(address);
        write(address, field.high);
        read(address);
        write(address, 0x100 | field.low);
        read(address);
        write(address, after_setup[address]);
        read(address);
    }
    for (unsigned index = 0; index < CNT_N; index++) {
        read(CNT_BASE + index);
        write(CNT_BASE + index, 0xFFFFFFF8ULL);
        read(CNT_BASE + index);
        read(CNT_BASE + index);
    }
    // Just past each map, the ends of a 6-bit counter index and the top bit
    for (unsigned address : {0x008u, 0x0FFu, 0x121u, 0x13Fu, 0x140u, 0x1FFu, 0x800u, 0xFFFu}) {
        read(address);
        write(address, 0x5A5A);
        read(address);
    }
}

// =============================================================================
// Cycle
// =============================================================================

void CsrRequester::clock(const CsrPort& port, const CsrEvents& events)
{
    // Responses due in this cycle, in request order
    if (!expects.empty() && expects.front().cycle == cycle) {
        const Expect expect = expects.front();
        expects.pop_front();
        if (expect.setup)
            setup_left--;
        if (!port.resp_valid)
            fail("no response two cycles after the request to " + name_of(expect.addr));
        else
            check(expect, port);
    } else if (port.resp_valid) {
        fail("response without a request");
    }

    // lv_csr_req_ready is low in the first cycle after reset only
    if (port.req_ready != (cycle != 0))
        fail(std::string("lv_csr_req_ready ") + (port.req_ready ? "high" : "low") + " in cycle " +
             std::to_string(cycle) + " after reset");

    add_late(events);
    if (drive.valid && port.req_ready) {
        accept(drive);
        drive.valid = false;
    }
    add_events(events);

    if (!drive.valid) {
        if (!script.empty()) {
            drive = script.front();
            script.pop_front();
        } else if (rate && rng() % 100 < rate) {
            issue();
        }
    }
    if (hold && setup_left == 0)
        hold = false;
    cycle++;
}

void CsrRequester::accept(const Request& request)
{
    Expect expect;
    expect.cycle = cycle + 2;
    expect.addr  = request.addr;
    expect.write = request.write;
    expect.err   = !is_control(request.addr) && !is_counter(request.addr);
    expect.exact = true;
    expect.value = 0;
    expect.ceiling = 0;
    expect.stamp = 0;
    expect.moved = false;
    expect.setup = setup_accepts != 0;
    if (setup_accepts)
        setup_accepts--;

    if (expect.err) {
        errors++;
    } else if (request.write) {
        writes++;
        if (is_control(request.addr)) {
            control[request.addr] = clamp(request.addr, request.wdata);
        } else {
            const unsigned index = request.addr - CNT_BASE;
            counter[index]   = request.wdata;
            floor[index]     = request.wdata;
            ceiling[index]   = request.wdata;
            write_now[index] = true;
            written[index]++;
            moved[index]     = false;
        }
    } else {
        reads++;
        if (is_control(request.addr)) {
            expect.value = control[request.addr];
        } else {
            const unsigned index = request.addr - CNT_BASE;
            expect.exact = exact_counter(index);
            expect.value = expect.exact ? counter[index] : floor[index];
            expect.ceiling = ceiling[index];
            expect.stamp = written[index];
            expect.moved = moved[index];
        }
    }
    expects.push_back(expect);
}

void CsrRequester::check(const Expect& expect, const CsrPort& port)
{
    const std::string what = name_of(expect.addr) + (expect.write ? " write" : " read");
    if (port.resp_err != expect.err) {
        fail(what + ": lv_csr_resp_err " + (port.resp_err ? "high" : "low"));
        return;
    }
    if (expect.err || expect.write) {
        if (port.resp_rdata != 0)
            fail(what + ": read data " + hex(port.resp_rdata) + ", expected zero");
        return;
    }
    if (expect.exact) {
        exact_checks++;
        if (is_counter(expect.addr) && expect.moved)
            event_checks[expect.addr - CNT_BASE]++;
        if (port.resp_rdata != expect.value)
            fail(what + ": " + hex(port.resp_rdata) + ", expected " + hex(expect.value));
        return;
    }

    // Counters the ports do not show must never go backwards
    const unsigned index = expect.addr - CNT_BASE;
    if (port.resp_rdata < expect.value)
        fail(what + ": " + hex(port.resp_rdata) + " below the earlier " + hex(expect.value));
    else if (index == STALL_PREG && port.resp_rdata > expect.ceiling)
        fail(what + ": " + hex(port.resp_rdata) + " above " + hex(expect.ceiling) +
             ", the cycles in which the back end's free registers allow a stall");
    else if (written[index] == expect.stamp && port.resp_rdata > floor[index])
        floor[index] = port.resp_rdata;
}

bool CsrRequester::exact_counter(unsigned index) const
{
    switch (index) {
    case CYCLES: case DISPATCHED: case RETIRED: case MIS_COND: case MIS_IND: case MIS_RET:
    case RDR_BE: case RDR_RES: case FLUSH: case IC_MISS: case ITLB_MISS: case STALL_BE:
    case RGN_CLOSE: case RGN_DIV: case FALSE_PATH:
        return true;
    case FLUSH_AVOID:
        return flush_avoid_known;
    case UC_HIT: case UC_MISS: case UC_BLK_CACHE: case UC_BLK_FETCH: case UC_BUILD: case UC_DROP:
    case UC_INVAL:
        return uc_known;
    default:
        return false;
    }
}

// Events of this cycle count from the next one, except where a write was
// accepted in this cycle
void CsrRequester::add_events(const CsrEvents& events)
{
    uint64_t count[CNT_N] = {};
    count[CYCLES]     = 1;
    count[DISPATCHED] = events.dispatched;
    count[RETIRED]    = events.retired;
    count[MIS_COND]   = events.mis_cond;
    count[MIS_IND]    = events.mis_ind;
    count[MIS_RET]    = events.mis_ret;
    count[RDR_BE]     = events.rdr_be;
    count[RDR_RES]    = events.rdr_res;
    count[FLUSH]      = events.flush;
    count[IC_MISS]    = events.ic_miss;
    count[ITLB_MISS]  = events.itlb_miss;
    count[STALL_BE]   = events.stall_be;
    count[RGN_CLOSE]  = events.rgn_close;
    count[RGN_DIV]    = events.rgn_div;
    count[FALSE_PATH] = events.false_path;

    dropped_groups   += events.dropped_groups;
    dropped_statuses += events.dropped_statuses;
    swap_mispredicts += events.swap_mispredicts;

    uc_known            = events.uc_known;
    count[UC_HIT]       = events.uc_hit;
    count[UC_MISS]      = events.uc_miss;
    count[UC_BLK_CACHE] = events.uc_blk_cache;
    count[UC_BLK_FETCH] = events.uc_blk_fetch;
    count[UC_BUILD]     = events.uc_build;
    count[UC_DROP]      = events.uc_drop;
    count[UC_INVAL]     = events.uc_inval;

    for (unsigned index = 0; index < CNT_N; index++) {
        if (!write_now[index]) {
            counter[index] += count[index];
            moved[index] = moved[index] || count[index] != 0;
            ceiling[index] += index == STALL_PREG ? events.stall_preg_possible : count[index];
        }
        write_last[index] = write_now[index];
        write_now[index]  = false;
    }
}

// Events of the previous cycle that the harness learns only now. They go in
// before this cycle's requests, unless a write was accepted in their cycle.
void CsrRequester::add_late(const CsrEvents& events)
{
    flush_avoid_known = events.flush_avoid_known;
    if (!write_last[FLUSH_AVOID]) {
        counter[FLUSH_AVOID] += events.flush_avoid_late;
        moved[FLUSH_AVOID] = moved[FLUSH_AVOID] || events.flush_avoid_late != 0;
    }
    for (bool& last : write_last)
        last = false;
}

// =============================================================================
// Random requests
// =============================================================================

void CsrRequester::issue()
{
    drive.valid = true;
    drive.write = false;
    drive.wdata = 0;
    const unsigned kind = unsigned(rng() % 100);
    if (kind < 30) {
        drive.addr  = uint16_t(rng() % CTL_N);
        drive.write = ctl_writes && (rng() & 1);
        drive.wdata = (rng() & 3) ? rng() % 40 : rng();
    } else if (kind < 75) {
        drive.addr  = uint16_t(CNT_BASE + rng() % CNT_N);
        drive.write = rng() % 10 < 3;
        switch (rng() % 3) {
        case 0:  drive.wdata = rng() & 0xFFFFFFFFFFULL; break;
        case 1:  drive.wdata = 0xFFFFFFF0ULL + rng() % 16; break;
        default: drive.wdata = 0; break;
        }
    } else {
        drive.addr  = uint16_t(rng() & 0xFFF);
        drive.write = (rng() & 1) && (ctl_writes || !is_control(drive.addr));
        drive.wdata = rng() & 0xFFFFFFFFFFULL;
    }
}

void CsrRequester::fail(const std::string& text)
{
    if (error_text.empty())
        error_text = "control-register port, cycle " + std::to_string(cycle) + " after reset: " + text;
}

std::string CsrRequester::report() const
{
    std::string checked;
    for (unsigned index = 0; index < CNT_N; index++)
        if (event_checks[index])
            checked += (checked.empty() ? "" : ",") + std::string(COUNTER_NAME[index]) + ":" +
                       std::to_string(event_checks[index]);
    return "CSR reads=" + std::to_string(reads) + " writes=" + std::to_string(writes) +
           " unmapped=" + std::to_string(errors) + " exact_checks=" + std::to_string(exact_checks) +
           " dropped_groups=" + std::to_string(dropped_groups) +
           " dropped_statuses=" + std::to_string(dropped_statuses) +
           " swap_mispredicts=" + std::to_string(swap_mispredicts) +
           " event_checks=" + (checked.empty() ? "-" : checked);
}
