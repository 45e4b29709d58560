// =============================================================================
// perf_monitor.cpp : redirect latency, taken bubbles and dispatch bandwidth
// =============================================================================

#include "perf_monitor.h"

#include <algorithm>
#include <cstdio>

namespace lv {

namespace {

constexpr uint8_t CFI_NONE   = 0;
constexpr uint8_t CFI_BR     = 1;
constexpr uint8_t CFI_RET    = 6;
constexpr uint8_t CFI_SWAP   = 7;
constexpr uint8_t ROLE_GUARD = 1;

std::string hex(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
}

// The page offset of a fill is the same in both address spaces
bool same_line(uint64_t physical, uint64_t virtual_address)
{
    return ((physical ^ virtual_address) & 0xfc0) == 0;
}

} // namespace

PerfMonitor::PerfMonitor(const PerfLimits& limits_in) : limits(limits_in)
{
}

void PerfMonitor::reset()
{
    pending = Pending();
    retired = 0;
    tracked.clear();
    std::fill(std::begin(ckpt_cond), std::end(ckpt_cond), false);
    open_guards.clear();
    held_run = 0;
    priv     = 3;
    satp     = 0;
}

// Cycles from the flush to the first cycle whose free counts cover the
// group's destinations. Registers counted in cycle t are renamed in t + 1
// and the group is valid on dispatch in t + 2.
unsigned PerfMonitor::registers_ready(const DispatchGroup& group) const
{
    unsigned need[2] = {0, 0};
    for (unsigned index = 0; index < DISP_N; index++)
        if (group.slot[index].valid && group.slot[index].dst_valid)
            need[group.slot[index].dst_class]++;
    for (size_t cycle = 0; cycle < pending.free.size(); cycle++)
        if (pending.free[cycle].first >= need[0] && pending.free[cycle].second >= need[1])
            return unsigned(cycle + 1);
    return 0;
}

bool PerfMonitor::in_window() const
{
    return retired >= limits.warmup_retired && (limits.end_retired == 0 || retired < limits.end_retired);
}

bool PerfMonitor::in_second_window() const
{
    return limits.second_end && retired >= limits.second_warmup && retired < limits.second_end;
}

void PerfMonitor::cycle(const PortCycle& port)
{
    const DispatchGroup& group = *port.group;

    // Flush on the ports in this cycle, back-end redirect first, then slot 0
    bool     flush  = false;
    uint64_t target = 0;
    int      kind   = -1;
    if (port.redirect->valid) {
        flush  = true;
        target = port.redirect->target;
        kind   = port.redirect->kind;
    } else {
        for (unsigned index = 0; index < RES_N && !flush; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (slot.valid && (slot.mispredict || slot.diverged)) {
                flush  = true;
                target = slot.target;
            }
        }
    }

    // Conditional branches from dispatch to resolution
    for (unsigned index = 0; index < RES_N; index++) {
        const ResolutionSlot& slot = port.resolution->slot[index];
        const unsigned        held = slot.ckpt & 15;
        if (!slot.valid || !ckpt_cond[held])
            continue;
        ckpt_cond[held] = false;
        const unsigned latency = unsigned(now - ckpt_dispatch[held]);
        if (!in_window())
            continue;
        resolve_hist[latency < HIST_N ? latency : HIST_N - 1]++;
        resolve_sum += latency;
        resolve_samples++;
        resolve_max = std::max(resolve_max, latency);
        if (slot.mispredict) {
            missed_sum += latency;
            missed_samples++;
        }
    }

    // Returns and swaps take their target from the return stack
    for (unsigned index = 0; index < RES_N; index++) {
        const ResolutionSlot& slot = port.resolution->slot[index];
        const uint8_t         cfi  = ckpt_cfi[slot.ckpt & 15];
        if (!slot.valid || (cfi != CFI_RET && cfi != CFI_SWAP))
            continue;
        const uint64_t pc   = ckpt_pc[slot.ckpt & 15];
        const unsigned seen = ++ras_seen[pc];
        ras_resolved++;
        if (!slot.mispredict)
            continue;
        if (seen <= limits.ras_warm) {
            ras_cold++;
        } else {
            ras_mispredicts++;
            if (first_ras.empty())
                first_ras = "cycle " + std::to_string(now) + ": " + (cfi == CFI_RET ? "return" : "swap") +
                            " at " + hex(pc) + " mispredicted at its resolution " + std::to_string(seen) +
                            ", target " + hex(slot.target);
        }
    }
    if (group.valid && port.dis_ready && !flush) {
        for (unsigned index = 0; index < DISP_N; index++) {
            const DispatchSlot& slot = group.slot[index];
            if (slot.valid && slot.ckpt_valid) {
                ckpt_cfi[slot.ckpt & 15]      = slot.cfi;
                ckpt_pc[slot.ckpt & 15]       = slot.pc;
                ckpt_dispatch[slot.ckpt & 15] = now;
                ckpt_cond[slot.ckpt & 15]     = slot.cfi == CFI_BR && slot.role != ROLE_GUARD;
            }
        }
    }

    // First group after the redirect
    if (pending.active && !flush && group.valid && group.slot[0].valid) {
        const DispatchSlot& first = group.slot[0];
        if (first.pc != pending.target) {
            if (wrong_start.empty())
                wrong_start = "cycle " + std::to_string(now) + ": first group after the redirect to " +
                              hex(pending.target) + " starts at " + hex(first.pc);
        } else if (pending.missed) {
            excluded++;
        } else {
            const unsigned latency  = unsigned(now - pending.start);
            const bool     straddle = (pending.target & 0xfff) == 0xffe && !first.rvc;
            const unsigned bound    = straddle ? limits.redirect_bound : limits.redirect_bound_one;
            const unsigned nominal  = limits.redirect_bound ? bound : straddle ? 9 : 8;
            const unsigned ready    = registers_ready(group);
            if (ready + 2 > nominal && latency <= ready + 2) {
                register_waits++;
                register_wait_max = std::max(register_wait_max, latency);
            } else {
                samples++;
                hist[latency < HIST_N ? latency : HIST_N - 1]++;
                unsigned classes = pending.classes;
                classes |= 1u << (first.rvc ? RC_RVC
                                  : straddle ? RC_PAGE
                                  : (pending.target & 63) == 62 ? RC_LINE
                                                                 : RC_WIDE);
                for (unsigned index = 0; index < RC_N; index++) {
                    if (!(classes >> index & 1))
                        continue;
                    class_samples[index]++;
                    class_max[index] = std::max(class_max[index], latency);
                }
                if (pending.ftq >= 0) {
                    const unsigned bucket = std::min(unsigned(pending.ftq) / 8, FTQ_BUCKETS - 1);
                    ftq_samples[bucket]++;
                    ftq_max[bucket] = std::max(ftq_max[bucket], latency);
                }
                if (latency > latency_max)
                    latency_max = latency;
                if (pending.cond && in_window()) {
                    penalty_sum += now - pending.dispatch;
                    penalty_resolve += pending.start - pending.dispatch;
                    penalty_samples++;
                }
            }
            if (limits.redirect_bound && latency > std::max(bound, ready + 2)) {
                over_bound++;
                if (first_over.empty())
                    first_over = "cycle " + std::to_string(now) + ": " +
                                 (pending.kind < 0 ? std::string("flushing resolution")
                                                   : "redirect of kind " + std::to_string(pending.kind)) +
                                 " to " + hex(pending.target) +
                                 " took " + std::to_string(latency) + " cycles, bound " +
                                 std::to_string(bound) + ", with " + std::to_string(pending.fills) +
                                 " fills outstanding at the redirect and " + std::to_string(pending.beats) +
                                 " beats of other lines before dispatch" +
                                 (ready + 2 > bound ? ", registers free for the group after " +
                                                          std::to_string(ready) + " cycles"
                                                    : std::string());
            }
        }
        pending.active = false;
    }

    // Dispatch held, and guards that a resolution ends
    held_run = group.valid && !port.dis_ready ? held_run + 1 : 0;
    int flush_slot = -1;
    for (unsigned index = 0; index < RES_N && !port.redirect->valid; index++) {
        const ResolutionSlot& slot = port.resolution->slot[index];
        if (!slot.valid)
            continue;
        if (flush_slot < 0 && (slot.mispredict || slot.diverged))
            flush_slot = int(index);
    }

    if (flush) {
        // A region is open when a guard at or before the flush point has
        // not resolved
        const uint64_t limit  = flush_slot >= 0 ? ckpt_seq[port.resolution->slot[flush_slot].ckpt & 15]
                                                : UINT64_MAX;
        bool           region = false;
        for (const auto& guard : open_guards)
            region |= guard.second <= limit;
        if (port.redirect->valid) {
            priv = port.redirect->priv;
            satp = port.redirect->satp;
        }
        unsigned classes = 1u << (port.redirect->valid ? RC_BRED : RC_RES);
        classes |= 1u << (priv == 3 ? RC_M : priv == 1 ? RC_S : RC_U);
        if (priv != 3 && (satp >> 60) != 0)
            classes |= 1u << RC_VM;
        if (region)
            classes |= 1u << RC_REGION;
        if (held_run >= HELD_CYCLES)
            classes |= 1u << RC_HELD;

        if (pending.active)
            superseded++;
        pending.active = true;
        pending.start  = now;
        pending.target = target;
        pending.missed = false;
        pending.fills  = port.fills;
        pending.beats  = 0;
        pending.kind   = kind;
        pending.cond   = false;
        pending.classes = classes;
        pending.ftq     = ftq_now;
        pending.free.clear();
        for (unsigned index = 0; index < RES_N && kind < 0; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (slot.valid && (slot.mispredict || slot.diverged)) {
                pending.cond     = slot.mispredict && ckpt_cfi[slot.ckpt & 15] == CFI_BR;
                pending.dispatch = ckpt_dispatch[slot.ckpt & 15];
                break;
            }
        }
    } else if (pending.active && port.free_known) {
        pending.free.push_back({port.int_free, port.fp_free});
    }

    // Guards leave at their resolution and at a flush that removes them
    if (port.redirect->valid) {
        open_guards.clear();
    } else {
        for (unsigned index = 0; index < RES_N; index++) {
            const ResolutionSlot& slot = port.resolution->slot[index];
            if (!slot.valid || (flush_slot >= 0 && int(index) > flush_slot))
                continue;
            const uint8_t ckpt = slot.ckpt & 15;
            open_guards.erase(std::remove_if(open_guards.begin(), open_guards.end(),
                                             [&](const std::pair<uint8_t, uint64_t>& guard) {
                                                 return guard.first == ckpt;
                                             }),
                              open_guards.end());
        }
        if (flush_slot >= 0) {
            const uint64_t limit = ckpt_seq[port.resolution->slot[flush_slot].ckpt & 15];
            open_guards.erase(std::remove_if(open_guards.begin(), open_guards.end(),
                                             [&](const std::pair<uint8_t, uint64_t>& guard) {
                                                 return guard.second > limit;
                                             }),
                              open_guards.end());
        }
    }
    if (group.valid && port.dis_ready && !flush) {
        for (unsigned index = 0; index < DISP_N; index++) {
            const DispatchSlot& slot = group.slot[index];
            if (!slot.valid || !slot.ckpt_valid)
                continue;
            ckpt_seq[slot.ckpt & 15] = ++dispatch_seq;
            if (slot.role == ROLE_GUARD)
                open_guards.push_back({uint8_t(slot.ckpt & 15), dispatch_seq});
        }
    }

    // A walk, the answer to a walk for the target's page, or a fill of a
    // line under the target's fetch block, takes the sample out of the
    // bound. The block ends 32 bytes on or at the page end, and a target at
    // 0xFFE also needs the first line and the translation of the next page.
    if (pending.active) {
        const uint64_t page_end = (pending.target | 0xfff) + 1;
        const uint64_t last     = std::min(pending.target + 32, page_end) - 1;
        const uint64_t upper    = pending.target + 2;
        const auto     needed   = [&](uint64_t addr) {
            return same_line(addr, pending.target) || same_line(addr, last) || same_line(addr, upper);
        };
        const auto same_page = [](uint64_t left, uint64_t right) { return (left >> 12) == (right >> 12); };
        if (port.ptw_request)
            pending.missed = true;
        if (port.walk_done && (same_page(walk_vaddr, pending.target) || same_page(walk_vaddr, upper)))
            pending.missed = true;
        if (port.ar_fired && needed(port.ar_addr))
            pending.missed = true;
        if (port.r_fired && needed(port.r_addr))
            pending.missed = true;
        else if (port.r_fired)
            pending.beats++;
    }

    if (port.ptw_request)
        walk_vaddr = port.ptw_vaddr;

    // Measured window
    if (in_window()) {
        window_cycles++;
        if (flush)
            window_flushes++;
        if (group.valid && !port.dis_ready)
            window_stalls++;
        if (group.valid && port.dis_ready && !flush) {
            for (unsigned index = 0; index < DISP_N; index++) {
                const DispatchSlot& slot = group.slot[index];
                if (!slot.valid)
                    continue;
                window_uops++;
                if (slot.pred_taken && slot.cfi != CFI_NONE)
                    window_taken++;
                if (slot.blk_end) {
                    window_blocks++;
                    window_no_entry += !slot.tq_valid;
                }
            }
        }
    }

    if (in_second_window()) {
        second_cycles++;
        if (group.valid && !port.dis_ready)
            second_stalls++;
        if (group.valid && port.dis_ready && !flush)
            for (unsigned index = 0; index < DISP_N; index++)
                second_taken += group.slot[index].valid && group.slot[index].pred_taken &&
                                group.slot[index].cfi != CFI_NONE;
    }

    if (port.retirement) {
        port_tracked = true;
        track_branches(port, flush);
    }

    // The window counts true-path instructions, as Spike's log does
    unsigned true_path = port.retired;
    if (port.retirement) {
        true_path = 0;
        for (unsigned index = 0; index < RET_N; index++)
            true_path += port.retirement->slot[index].valid && !port.retirement->slot[index].false_path;
    }
    retired += true_path;
    now++;
}

void PerfMonitor::ftq_occupancy(unsigned entries)
{
    ftq_now = int(entries);
}

// A call with probe set announces the probe and counts nothing
void PerfMonitor::predecode_redirect(bool probe, bool straddle, uint64_t target)
{
    if (probe) {
        pd_probed = true;
        return;
    }
    pd_total++;
    pd_straddle_total += straddle;
    if (!in_window())
        return;
    pd_window++;
    if (!straddle)
        return;
    pd_straddle_window++;
    if (first_pd.empty())
        first_pd = "cycle " + std::to_string(now) + ": predecode redirect at a straddling instruction to " +
                   hex(target) + " after " + std::to_string(retired) + " retired instructions";
}

// =============================================================================
// Conditional branch mispredictions
// =============================================================================

// Control-flow micro-ops are kept in dispatch order with the direction they
// were dispatched with. Retirement pops them in order, a flushing resolution
// drops those younger than its checkpoint holder and a back-end redirect drops
// all. Guards and false-path instances are predicated, not predicted.
void PerfMonitor::track_branches(const PortCycle& port, bool flush)
{
    const bool window = in_window();

    for (unsigned index = 0; index < RET_N; index++) {
        const RetireSlot& slot = port.retirement->slot[index];
        if (!slot.valid || slot.cfi == CFI_NONE)
            continue;
        if (tracked.empty() || tracked.front().pc != slot.pc) {
            if (first_track_error.empty())
                first_track_error = "cycle " + std::to_string(now) + ": retired branch at " + hex(slot.pc) +
                                    " is not the oldest dispatched one";
            track_errors++;
            tracked.clear();
            continue;
        }
        const Tracked oldest = tracked.front();
        tracked.pop_front();
        if (!oldest.cond || slot.false_path || slot.role == ROLE_GUARD || !window)
            continue;
        window_cond++;
        if (oldest.pred != slot.taken)
            window_cond_missed++;
    }

    const auto youngest_holder = [&](uint8_t ckpt) {
        for (size_t index = tracked.size(); index-- > 0;)
            if (tracked[index].ckpt_valid && tracked[index].ckpt == ckpt)
                return int(index);
        return -1;
    };

    if (port.redirect->valid) {
        tracked.clear();
        return;
    }
    for (unsigned index = 0; index < RES_N; index++) {
        const ResolutionSlot& slot = port.resolution->slot[index];
        if (slot.valid && !slot.mispredict && !slot.diverged) {
            const int found = youngest_holder(slot.ckpt);
            if (found >= 0)
                tracked[size_t(found)].ckpt_valid = false;
        }
    }
    if (flush) {
        const unsigned        winner = port.resolution->slot[0].valid &&
                                        (port.resolution->slot[0].mispredict || port.resolution->slot[0].diverged)
                                           ? 0 : 1;
        const ResolutionSlot& slot   = port.resolution->slot[winner];
        const int             found  = youngest_holder(slot.ckpt);
        if (found < 0) {
            if (first_track_error.empty())
                first_track_error = "cycle " + std::to_string(now) + ": flushing resolution names checkpoint " +
                                    std::to_string(slot.ckpt) + ", held by no dispatched branch";
            track_errors++;
            tracked.clear();
            return;
        }
        tracked[size_t(found)].ckpt_valid = false;
        tracked.resize(size_t(found) + 1);
        return;
    }

    const DispatchGroup& group = *port.group;
    if (!group.valid || !port.dis_ready)
        return;
    for (unsigned index = 0; index < DISP_N; index++) {
        const DispatchSlot& slot = group.slot[index];
        if (!slot.valid || slot.cfi == CFI_NONE)
            continue;
        Tracked entry;
        entry.pc         = slot.pc;
        entry.cond       = slot.cfi == CFI_BR && slot.role != ROLE_GUARD;
        entry.pred       = slot.pred_taken;
        entry.ckpt_valid = slot.ckpt_valid;
        entry.ckpt       = slot.ckpt;
        tracked.push_back(entry);
    }
}

std::vector<std::string> PerfMonitor::report() const
{
    std::vector<std::string> lines;
    char                     text[256];

    std::string histogram;
    for (unsigned index = 0; index < HIST_N; index++) {
        if (!hist[index])
            continue;
        histogram += (histogram.empty() ? "" : ",") + std::to_string(index) +
                     (index == HIST_N - 1 ? "+" : "") + ":" + std::to_string(hist[index]);
    }
    std::snprintf(text, sizeof text,
                  "METRIC redirect_latency max=%u samples=%llu excluded=%llu superseded=%llu over_bound=%llu "
                  "register_waits=%llu register_wait_max=%u hist=%s",
                  latency_max, static_cast<unsigned long long>(samples),
                  static_cast<unsigned long long>(excluded), static_cast<unsigned long long>(superseded),
                  static_cast<unsigned long long>(over_bound), static_cast<unsigned long long>(register_waits),
                  register_wait_max, histogram.empty() ? "none" : histogram.c_str());
    lines.push_back(text);

    // Samples and longest latency of each class, as samples/max
    static const char* const class_names[RC_N] = {"res", "bred", "m",    "s",    "u",    "vm",
                                                  "region", "held", "rvc", "wide", "line", "page"};
    std::string classes = "METRIC redirect_classes";
    for (unsigned index = 0; index < RC_N; index++)
        classes += std::string(" ") + class_names[index] + "=" + std::to_string(class_samples[index]) + "/" +
                   std::to_string(class_max[index]);
    lines.push_back(classes);
    if (ftq_now >= 0) {
        std::string ftq = "METRIC redirect_ftq";
        for (unsigned index = 0; index < FTQ_BUCKETS; index++)
            ftq += " ftq" + std::to_string(index * 8) + "=" + std::to_string(ftq_samples[index]) + "/" +
                   std::to_string(ftq_max[index]);
        lines.push_back(ftq);
    }

    const double bandwidth = window_cycles ? double(window_uops) / double(window_cycles) : 0.0;
    std::snprintf(text, sizeof text,
                  "METRIC dispatch_bandwidth uops_per_cycle=%.3f uops=%llu cycles=%llu stall_cycles=%llu flushes=%llu",
                  bandwidth, static_cast<unsigned long long>(window_uops),
                  static_cast<unsigned long long>(window_cycles), static_cast<unsigned long long>(window_stalls),
                  static_cast<unsigned long long>(window_flushes));
    lines.push_back(text);

    std::snprintf(text, sizeof text, "METRIC training_queue blocks=%llu without_entry=%llu",
                  static_cast<unsigned long long>(window_blocks),
                  static_cast<unsigned long long>(window_no_entry));
    lines.push_back(text);

    // With a second window, each line names the retired instructions of its own
    const auto taken_line = [&](uint64_t cycles, uint64_t taken, uint64_t warmup, uint64_t end) {
        const double bubbles = taken ? double(cycles) / double(taken) - 1.0 : 0.0;
        std::snprintf(text, sizeof text, "METRIC taken_bubbles per_taken=%.3f taken=%llu cycles=%llu", bubbles,
                      static_cast<unsigned long long>(taken), static_cast<unsigned long long>(cycles));
        std::string line = text;
        if (limits.second_end)
            line += " window=" + std::to_string(warmup) + "-" + std::to_string(end);
        lines.push_back(line);
    };
    taken_line(window_cycles, window_taken, limits.warmup_retired, limits.end_retired);
    if (limits.second_end)
        taken_line(second_cycles, second_taken, limits.second_warmup, limits.second_end);

    std::snprintf(text, sizeof text, "METRIC return_stack resolved=%llu mispredicts=%llu cold=%llu",
                  static_cast<unsigned long long>(ras_resolved), static_cast<unsigned long long>(ras_mispredicts),
                  static_cast<unsigned long long>(ras_cold));
    lines.push_back(text);

    std::string resolution;
    for (unsigned index = 0; index < HIST_N; index++) {
        if (!resolve_hist[index])
            continue;
        resolution += (resolution.empty() ? "" : ",") + std::to_string(index) +
                      (index == HIST_N - 1 ? "+" : "") + ":" + std::to_string(resolve_hist[index]);
    }
    const auto mean = [](uint64_t sum, uint64_t count) { return count ? double(sum) / double(count) : 0.0; };
    std::snprintf(text, sizeof text,
                  "METRIC branch_resolution samples=%llu mean=%.2f max=%u mispredicted=%llu mispredicted_mean=%.2f "
                  "hist=%s",
                  static_cast<unsigned long long>(resolve_samples), mean(resolve_sum, resolve_samples), resolve_max,
                  static_cast<unsigned long long>(missed_samples), mean(missed_sum, missed_samples),
                  resolution.empty() ? "none" : resolution.c_str());
    lines.push_back(text);

    std::snprintf(text, sizeof text, "METRIC flush_penalty samples=%llu mean=%.2f back_end=%.2f front_end=%.2f",
                  static_cast<unsigned long long>(penalty_samples), mean(penalty_sum, penalty_samples),
                  mean(penalty_resolve, penalty_samples),
                  mean(penalty_sum - penalty_resolve, penalty_samples));
    lines.push_back(text);

    const double mpki = window_cond ? 1000.0 * double(window_cond_missed) / double(window_cond) : 0.0;
    std::snprintf(text, sizeof text,
                  "METRIC cond_mispredicts per_kilo=%.3f mispredicted=%llu branches=%llu track_errors=%llu", mpki,
                  static_cast<unsigned long long>(window_cond_missed), static_cast<unsigned long long>(window_cond),
                  static_cast<unsigned long long>(track_errors));
    lines.push_back(text);

    std::snprintf(text, sizeof text,
                  "METRIC predecode_redirects window=%llu total=%llu straddling_window=%llu straddling_total=%llu",
                  static_cast<unsigned long long>(pd_window), static_cast<unsigned long long>(pd_total),
                  static_cast<unsigned long long>(pd_straddle_window),
                  static_cast<unsigned long long>(pd_straddle_total));
    lines.push_back(text);
    return lines;
}

bool PerfMonitor::check(std::string& reason) const
{
    if (!wrong_start.empty()) {
        reason = wrong_start;
        return false;
    }
    if (over_bound) {
        reason = first_over + " (" + std::to_string(over_bound) + " over the bound)";
        return false;
    }
    if (limits.max_ras_mispredicts >= 0) {
        if (ras_resolved == 0) {
            reason = "no return or swap resolved";
            return false;
        }
        if (ras_mispredicts > uint64_t(limits.max_ras_mispredicts)) {
            reason = first_ras + " (" + std::to_string(ras_mispredicts) + " return-stack mispredicts)";
            return false;
        }
    }
    if (limits.max_pd_straddle >= 0) {
        if (!pd_probed) {
            reason = "predecode redirect probe not bound";
            return false;
        }
        if (retired < limits.warmup_retired) {
            reason = "run ended before the predecode redirect window";
            return false;
        }
        if (pd_straddle_window > uint64_t(limits.max_pd_straddle)) {
            reason = first_pd + " (" + std::to_string(pd_straddle_window) +
                     " predecode redirects at straddling instructions in the window)";
            return false;
        }
    }
    // Both figures are defined with a back end that never stalls
    const bool measured = limits.min_dispatch_bw >= 0.0 || limits.max_taken_bubbles >= 0.0;
    if (measured && window_cycles == 0) {
        reason = "measurement window is empty";
        return false;
    }
    if (measured && window_stalls) {
        reason = "back end stalled dispatch for " + std::to_string(window_stalls) +
                 " cycles of the measurement window";
        return false;
    }
    if (limits.min_dispatch_bw >= 0.0) {
        char text[160];
        const double bandwidth = double(window_uops) / double(window_cycles);
        if (bandwidth < limits.min_dispatch_bw) {
            std::snprintf(text, sizeof text, "dispatch bandwidth %.3f below %.3f micro-ops per cycle", bandwidth,
                          limits.min_dispatch_bw);
            reason = text;
            return false;
        }
    }
    if (limits.max_taken_bubbles >= 0.0) {
        char text[160];
        if (window_taken == 0) {
            reason = "no predicted-taken branch dispatched in the window";
            return false;
        }
        const double bubbles = double(window_cycles) / double(window_taken) - 1.0;
        if (bubbles > limits.max_taken_bubbles) {
            std::snprintf(text, sizeof text, "%.3f bubbles per taken branch, above %.3f", bubbles,
                          limits.max_taken_bubbles);
            reason = text;
            return false;
        }
    }
    if (limits.max_taken_bubbles_2 >= 0.0) {
        char text[160];
        if (!limits.second_end || second_cycles == 0) {
            reason = "second measurement window is empty";
            return false;
        }
        if (second_stalls) {
            reason = "back end stalled dispatch for " + std::to_string(second_stalls) +
                     " cycles of the second measurement window";
            return false;
        }
        if (second_taken == 0) {
            reason = "no predicted-taken branch dispatched in the second window";
            return false;
        }
        const double bubbles = double(second_cycles) / double(second_taken) - 1.0;
        if (bubbles > limits.max_taken_bubbles_2) {
            std::snprintf(text, sizeof text, "%.3f bubbles per taken branch in the second window, above %.3f",
                          bubbles, limits.max_taken_bubbles_2);
            reason = text;
            return false;
        }
    }
    if (limits.max_cond_mpki >= 0.0) {
        char text[160];
        if (!port_tracked) {
            reason = "retirement port not connected to the branch tracker";
            return false;
        }
        if (track_errors) {
            reason = first_track_error + " (" + std::to_string(track_errors) + " tracking errors)";
            return false;
        }
        if (window_cond == 0) {
            reason = "no conditional branch retired in the window";
            return false;
        }
        const double mpki = 1000.0 * double(window_cond_missed) / double(window_cond);
        if (mpki > limits.max_cond_mpki) {
            std::snprintf(text, sizeof text, "%.3f mispredictions per thousand conditional branches, above %.3f",
                          mpki, limits.max_cond_mpki);
            reason = text;
            return false;
        }
    }
    return true;
}

} // namespace lv
