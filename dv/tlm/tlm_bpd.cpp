// =============================================================================
// tlm_bpd.cpp : direction predictor model
// =============================================================================

#include "tlm_bpd.h"

#include <algorithm>

namespace lv {
namespace tlm {

namespace {

// Meta-data layout
constexpr unsigned META_BIM_SET  = 0;
constexpr unsigned META_BIM_CTR  = 12;
constexpr unsigned META_INDEX    = 16;
constexpr unsigned META_TAG      = 96;
constexpr unsigned META_SLOT     = 192;
constexpr unsigned SLOT_PROVIDER = 0;
constexpr unsigned SLOT_COUNTER  = 4;
constexpr unsigned SLOT_ALT      = 7;
constexpr unsigned SLOT_USEFUL   = 8;
constexpr unsigned SLOT_TAGGED   = 16;
constexpr unsigned SLOT_LOOP_CONF = 17;
constexpr unsigned SLOT_LOOP_DIR = 18;

// Checkpoint layout, the loop field as its own word
constexpr unsigned HIST_FOLD    = 0;
constexpr unsigned LOOP_CK_GEN  = 10;
constexpr unsigned LOOP_CK_ITER = 11;
constexpr unsigned LOOP_CK_SLOT = 21;
constexpr unsigned LOOP_CK_HIT  = 22;
constexpr unsigned LOOP_CK_ENT  = 23;

constexpr unsigned LOOP_COUNT_MAX = 1023;
constexpr unsigned USE_ALT_MAX    = 15;
constexpr unsigned UPDATE_WRAP    = 1u << 18;

// A block trains well within this many cycles of its prediction
constexpr uint64_t PRODUCED_CYCLES = 100000;

// Longest wait of a retired block for its update that the model accepts
constexpr uint64_t TRAIN_CYCLES = 4096;

// A copy pushed in r2 lands within this many cycles, because the copy queue
// holds 64 pairs and pops one a cycle, and the write follows its read
constexpr uint64_t COPY_CYCLES = 64 + 2;

// Flushes kept for that rule, past the longest wait of a block
constexpr uint64_t FLUSH_KEEP = 100000;

// A retired block reaches the update register this many cycles after it
// retires, at the earliest
constexpr uint64_t REGISTER_CYCLES = 3;

uint64_t meta_field(const Meta& meta, unsigned low, unsigned width)
{
    return field(meta.data(), low, width);
}

unsigned slot_field(const Meta& meta, unsigned slot, unsigned low, unsigned width)
{
    return unsigned(meta_field(meta, META_SLOT + 32 * slot + low, width));
}

int counter_value(unsigned word)
{
    const unsigned counter = word & 7;
    return counter & 4 ? int(counter) - 8 : int(counter);
}

unsigned counter_word(int value)
{
    return unsigned(value) & 7;
}

std::string slot_name(unsigned component, unsigned slot)
{
    return "component " + std::to_string(component) + " slot " + std::to_string(slot);
}

} // namespace

// =============================================================================
// Hashes
// =============================================================================

unsigned bim_index(uint64_t pc)
{
    return unsigned(((pc >> 1) ^ (pc >> 13)) & 0xfff);
}

unsigned tage_index(uint64_t pc, unsigned fold_index)
{
    return unsigned(((pc >> 1) ^ (pc >> 11) ^ fold_index) & 0x3ff);
}

unsigned tage_tag(uint64_t pc, unsigned fold_tag1, unsigned fold_tag2)
{
    return unsigned(((pc >> 1) ^ fold_tag1 ^ (fold_tag2 << 1)) & 0xfff);
}

unsigned lfsr_next(unsigned value)
{
    const unsigned feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1;
    return ((value << 1) | feedback) & 0xffff;
}

// =============================================================================
// Set-up
// =============================================================================

void BpdModel::configure(const BpdConfig& config)
{
    config_ = config;
    for (unsigned component = 0; component < TAGE_MAX; component++) {
        const unsigned sets = component < config.tage_num ? TAGE_SETS : 0;
        entry_[component][0].assign(sets, Cell());
        entry_[component][1].assign(sets, Cell());
        useful_[component].assign(sets, Cell());
    }
    enable();
    reset();
}

// Flops only, the tables keep their contents
void BpdModel::reset()
{
    bim_queue_.clear();
    for (auto& queue : tage_queue_)
        queue.clear();
    use_alt_      = 8;
    lfsr_         = 0xace1;
    updates_      = 0;

    // Reset starts a sweep of the useful bits, which steals p0 until it ends
    sweep_active_ = config_.tage_num != 0;
    reset_sweep_  = sweep_active_;
    sweep_set_    = 0;
    for (auto& entry : loop_)
        entry = LoopEntry();
    for (auto& read : pipe_)
        read = Read();
    flush_q_[0] = flush_q_[1] = false;
    dispatch_cycle_.clear();
    last_dis_tq_ = false;
    flushes_.clear();
    open_.clear();
    blocks_.clear();
    kept_open_ = false;
    kept_seen_ = false;
    lost_pending_ = false;
    lost_carry_   = false;
}

unsigned BpdModel::queue_max() const
{
    size_t most = bim_queue_.size();
    for (unsigned component = 0; component < config_.tage_num; component++)
        most = std::max(most, tage_queue_[component].size());
    return unsigned(most);
}

// =============================================================================
// Cycle
// =============================================================================

void BpdModel::step(const PortCycle& ports, const BpdCycle& bpd)
{
    if (!enabled())
        return;
    if (!ports.rst_n) {
        reset();
        return;
    }
    const uint64_t cycle = ports.cycle;

    if (config_.observe)
        check_flops(cycle, bpd);

    // Loop entries as the cycle found them, for the repair's checks
    LoopEntry start[LOOP_N];
    std::copy(loop_, loop_ + LOOP_N, start);

    // Queue state is registered
    const bool full = queue_max() >= QUEUE_N;
    if (bpd.upd_ready != !full)
        mismatch(cycle, "write queues", "lv_bpd_upd_ready", !full, bpd.upd_ready,
                 "fullest queue holds " + std::to_string(queue_max()));

    // The tagged build leaves the two cycles after a full flush to the redirect target
    const bool hold  = config_.tage_num && (flush_q_[0] || flush_q_[1]);
    const bool steal = (full && !hold) || reset_sweep_;
    if (bpd.steal != steal)
        mismatch(cycle, "write queues", "lv_bpd_steal_p0", steal, bpd.steal,
                 "fullest queue holds " + std::to_string(queue_max()) + (reset_sweep_ ? ", reset sweep" : "") +
                     (hold ? ", after a flush" : ""));
    flush_q_[1] = flush_q_[0];
    flush_q_[0] = ports.full_flush();

    retire(ports);

    // Stages advance every cycle
    pipe_[2] = pipe_[1];
    pipe_[1] = pipe_[0];
    pipe_[0] = Read();
    check_p1(cycle, bpd);
    check_p2(cycle, bpd);
    read_p0(cycle, bpd);

    writes(cycle, bpd);

    // A block that a back-end redirect kept in the update register drives the
    // port from the first cycle without a hold, so that cycle tells whether
    // one was kept. It is undecided if a later block could be there instead.
    const bool train_hold = ports.full_flush() || flush_q_[1];
    if (kept_open_ && !kept_seen_ && !train_hold) {
        kept_seen_ = true;
        bool later = false;
        for (const Block& block : blocks_)
            later = later || (!block.dropped_ok && block.retired + REGISTER_CYCLES <= cycle);
        if (!bpd.upd_valid)
            release_kept();
        else if (later)
            mismatch(cycle, "back-end redirect", "update register holds a kept or a later block", 0, 1,
                     "both retired in time to be there");
    }

    if (bpd.upd_valid && bpd.upd_ready)
        update(cycle, bpd);

    // A restore in the same cycle cancels the repair
    if (config_.tage_num && bpd.fix_valid && !bpd.cmt_restore)
        repair_loop(bpd, start);

    // A retired block that no flush released must be trained
    while (!blocks_.empty() && cycle - blocks_.front().retired > TRAIN_CYCLES) {
        const Block& block = blocks_.front();
        if (!block.dropped_ok && !copy_flushed(block))
            mismatch(cycle, "retired block " + hex(block.first_pc), "update", 1, 0,
                     "retired in cycle " + std::to_string(block.retired) + ", never trained");
        else
            count("blocks released untrained by a flush");
        if (copy_flushed(block))
            lost_carry_ = true;
        blocks_.pop_front();
    }

    // A committed restore leaves every count unknown
    if (ports.bred_valid)
        for (auto& entry : loop_)
            entry.spec = LOOP_UNKNOWN;
}

// =============================================================================
// Observed flops
// =============================================================================

void BpdModel::check_flops(uint64_t cycle, const BpdCycle& bpd)
{
    if (bpd.use_alt != use_alt_)
        mismatch(cycle, "use-alternate counter", "lv_use_alt_q", use_alt_, bpd.use_alt);
    if (bpd.lfsr != lfsr_)
        mismatch(cycle, "LFSR", "lv_lfsr_q", lfsr_, bpd.lfsr);
    if (config_.tage_num == 0)
        return;

    for (unsigned index = 0; index < LOOP_N; index++) {
        const LoopEntry& want = loop_[index];
        const LoopEntry& seen = bpd.loop[index];
        const std::string entry = "loop entry " + std::to_string(index);
        if (want.valid != seen.valid) {
            mismatch(cycle, entry, "valid", want.valid, seen.valid);
            continue;
        }
        if (!want.valid)
            continue;
        const struct {
            const char* name;
            unsigned    want;
            unsigned    seen;
        } fields[] = {
            {"tag", want.tag, seen.tag},   {"slot", want.slot, seen.slot}, {"dir", want.dir, seen.dir},
            {"trip", want.trip, seen.trip}, {"cmt", want.cmt, seen.cmt},   {"conf", want.conf, seen.conf},
            {"age", want.age, seen.age},   {"sync", want.sync, seen.sync}, {"gen", want.gen, seen.gen},
        };
        for (const auto& item : fields)
            if (item.want != item.seen)
                mismatch(cycle, entry, item.name, item.want, item.seen);
    }
    count("loop entry checks", LOOP_N);
}

// =============================================================================
// Retirement stream
// =============================================================================

void BpdModel::retire(const PortCycle& ports)
{
    const uint64_t cycle = ports.cycle;

    // First dispatch of each block, for the flush rule of the training queue
    if (ports.dis_fire())
        for (const DisSlot& slot : ports.dis) {
            if (!slot.valid || !slot.tq_valid)
                continue;
            if (!last_dis_tq_ || slot.tq_idx != last_dis_idx_)
                dispatch_cycle_[slot.tq_idx] = cycle;
            last_dis_tq_  = true;
            last_dis_idx_ = slot.tq_idx;
        }

    for (const RetSlot& slot : ports.ret) {
        if (!slot.valid)
            continue;

        // A true-path branch of a block that found the training queue full
        if (!slot.tq_valid) {
            if (slot.cfi == CFI_BR && slot.br_slot < 2 && !slot.false_path) {
                lost_pending_ = true;
                count("branches retired without an entry");
            }
            continue;
        }
        Open& open = open_[slot.tq_idx];
        if (!open.valid) {
            open          = Open();
            open.valid    = true;
            open.first_pc = slot.pc;
        }
        if (slot.cfi == CFI_BR && slot.br_slot < 2 && !slot.false_path) {
            open.cond |= 1u << slot.br_slot;
            if (slot.taken)
                open.taken |= 1u << slot.br_slot;
        }
        if (!slot.blk_end)
            continue;
        // An entry without a direction update passes the flag on to the next
        if (open.cond) {
            Block block;
            block.first_pc   = open.first_pc;
            block.cond       = open.cond;
            block.taken      = open.taken;
            block.dispatched = dispatch_cycle_.count(slot.tq_idx) ? dispatch_cycle_[slot.tq_idx] : 0;
            block.retired    = cycle;
            block.lost       = lost_pending_;
            blocks_.push_back(block);
            lost_pending_ = false;
        }
        open_.erase(slot.tq_idx);
    }

    // A full flush can release waiting entries untrained, and a back-end
    // redirect drops every retired block not yet in the output register
    if (ports.full_flush()) {
        flushes_.push_back(cycle);
        last_dis_tq_ = false;
    }
    while (!flushes_.empty() && flushes_.front() + FLUSH_KEEP < cycle)
        flushes_.pop_front();
    // Of the blocks waiting at a back-end redirect, only one that has reached
    // the update register can still train. Identical blocks of a loop follow,
    // so a block that is surely dropped must leave the queue here.
    if (ports.bred_valid) {
        open_.clear();
        for (auto block = blocks_.begin(); block != blocks_.end();) {
            if (block->retired + REGISTER_CYCLES > cycle) {
                count("blocks released untrained by a flush");
                block = blocks_.erase(block);
                continue;
            }
            block->dropped_ok = true;
            ++block;
        }
        kept_open_ = !blocks_.empty();
        kept_seen_ = false;

        // Blocks retired in this cycle are released, so the next one takes the flag
        lost_pending_ = true;
    }
}

// Blocks that a back-end redirect dropped
void BpdModel::release_kept()
{
    while (!blocks_.empty() && blocks_.front().dropped_ok) {
        count("blocks released untrained by a flush");
        blocks_.pop_front();
    }
    kept_open_ = false;
}

// A full flush releases the entries whose copy is still pending
bool BpdModel::copy_flushed(const Block& block) const
{
    for (uint64_t flush : flushes_)
        if (flush >= block.dispatched && flush < block.dispatched + COPY_CYCLES)
            return true;
    return false;
}

// =============================================================================
// Prediction
// =============================================================================

int BpdModel::loop_hit(uint64_t pc, unsigned slot) const
{
    const unsigned tag = unsigned((pc >> 1) & 0x3fff);
    for (unsigned index = 0; index < LOOP_N; index++)
        if (loop_[index].valid && loop_[index].tag == tag && loop_[index].slot == slot)
            return int(index);
    return -1;
}

void BpdModel::read_p0(uint64_t cycle, const BpdCycle& bpd)
{
    if (!bpd.p0_valid)
        return;
    Read& read   = pipe_[0];
    read.valid   = true;
    read.cycle   = cycle;
    read.pc      = bpd.p0_pc;
    read.bim_set = bim_index(bpd.p0_pc);
    read.bim     = bim_[read.bim_set];

    // The history of p0 is the checkpoint output of the same cycle
    for (unsigned component = 0; component < config_.tage_num; component++) {
        const unsigned base  = HIST_FOLD + 33 * component;
        const unsigned fold0 = unsigned(field(bpd.hist_p2, base, 10));
        const unsigned fold1 = unsigned(field(bpd.hist_p2, base + 10, 12));
        const unsigned fold2 = unsigned(field(bpd.hist_p2, base + 22, 11));
        read.index[component] = tage_index(bpd.p0_pc, fold0);
        read.tag[component]   = tage_tag(bpd.p0_pc, fold1, fold2);
        for (unsigned slot = 0; slot < 2; slot++)
            read.entry[component][slot] = entry_[component][slot][read.index[component]];
        read.useful[component] = useful_[component][read.index[component]];
    }
}

void BpdModel::check_p1(uint64_t cycle, const BpdCycle& bpd)
{
    Read& read = pipe_[1];
    if (!read.valid)
        return;

    // Loop search and the use-alternate counter as they stand in p1
    read.use_alt = use_alt_;
    for (unsigned slot = 0; slot < 2; slot++) {
        const int hit = config_.tage_num ? loop_hit(read.pc, slot) : -1;
        read.loop_conf[slot] = hit >= 0 && loop_[hit].conf == 3;
    }
    if (!read.bim.known)
        return;
    const unsigned want = ((read.bim.word >> 1) & 1) | ((read.bim.word >> 2) & 2);
    if (bpd.taken_p1 != want)
        mismatch(cycle, "bimodal set " + hex(read.bim_set), "lv_bpd_taken_p1", want, bpd.taken_p1,
                 "block " + hex(read.pc));
    count("p1 directions checked");
}

void BpdModel::check_p2(uint64_t cycle, const BpdCycle& bpd)
{
    Read& read = pipe_[2];
    if (!read.valid)
        return;
    const Meta&       meta    = bpd.meta_p2;
    const std::string context = "block " + hex(read.pc) + " read in cycle " + std::to_string(read.cycle);

    auto expect = [&](const std::string& entry, const char* name, uint64_t want, uint64_t seen) {
        if (want != seen)
            mismatch(cycle, entry, name, want, seen, context);
    };

    // Bimodal set, unknown contents are taken as read
    const std::string bim_entry = "bimodal set " + hex(read.bim_set);
    expect(bim_entry, "meta set index", read.bim_set, meta_field(meta, META_BIM_SET, 12));
    const unsigned counters = unsigned(meta_field(meta, META_BIM_CTR, 4));
    if (read.bim.known) {
        expect(bim_entry, "meta counters", read.bim.word, counters);
        count("bimodal reads checked");
    } else {
        if (!bim_[read.bim_set].known)
            bim_[read.bim_set] = {counters, true};
        count("bimodal sets first read");
    }
    const unsigned bim_dir = ((counters >> 1) & 1) | ((counters >> 2) & 2);

    // Without tagged components the rest of the meta-data is zero
    if (config_.tage_num == 0) {
        for (unsigned word = 0; word < META_W; word++) {
            const uint32_t seen = word == 0 ? meta[0] >> 16 : meta[word];
            if (seen)
                mismatch(cycle, "meta-data word " + std::to_string(word), "reserved bits", 0, seen, context);
        }
        expect("block", "lv_bpd_taken_p2", bim_dir, bpd.taken_p2);
    } else {
        unsigned final_dir = 0;
        for (unsigned component = 0; component < config_.tage_num; component++) {
            const std::string entry = "component " + std::to_string(component);
            expect(entry, "meta index", read.index[component], meta_field(meta, META_INDEX + 10 * component, 10));
            expect(entry, "meta tag", read.tag[component], meta_field(meta, META_TAG + 12 * component, 12));
        }
        for (unsigned slot = 0; slot < 2; slot++) {
            const std::string slot_text = "slot " + std::to_string(slot);

            // A hit is known from the highest component down to the first unknown entry
            int  provider       = -1;
            int  alternate      = -1;
            bool provider_known = true;
            bool alt_known      = true;
            for (int component = int(config_.tage_num) - 1; component >= 0; component--) {
                const Cell& cell = read.entry[component][slot];
                if (!cell.known) {
                    if (provider < 0)
                        provider_known = false;
                    alt_known = false;
                    break;
                }
                if (((cell.word >> 3) & 0xfff) != read.tag[component])
                    continue;
                if (provider < 0) {
                    provider = component;
                } else {
                    alternate = component;
                    break;
                }
            }

            for (unsigned component = 0; component < config_.tage_num; component++) {
                Cell&          cell = read.useful[component];
                const unsigned seen = slot_field(meta, slot, SLOT_USEFUL + component, 1);
                if (cell.known)
                    expect(slot_name(component, slot), "meta useful bit", (cell.word >> slot) & 1, seen);
                else if (!useful_[component][read.index[component]].known && slot == 1) {
                    const unsigned word = slot_field(meta, 0, SLOT_USEFUL + component, 1) | (seen << 1);
                    useful_[component][read.index[component]] = {word, true};
                }
            }

            const unsigned tagged = slot_field(meta, slot, SLOT_TAGGED, 1);
            const unsigned loop_conf = slot_field(meta, slot, SLOT_LOOP_CONF, 1);
            const unsigned loop_dir  = slot_field(meta, slot, SLOT_LOOP_DIR, 1);

            // The loop direction is used only with conf 3 and a known count. The
            // model holds no count, so only a use without conf 3 is refused.
            if (loop_conf && !read.loop_conf[slot])
                mismatch(cycle, slot_text, "meta loop confident", 0, loop_conf, context);
            else if (read.loop_conf[slot])
                count(loop_conf ? "loop uses at conf 3" : "loop lookups at conf 3 not used");
            expect(slot_text, "meta bits 31:19", 0, slot_field(meta, slot, 19, 13));

            if (provider_known) {
                const unsigned seen_provider = slot_field(meta, slot, SLOT_PROVIDER, 4);
                expect(slot_text, "meta provider", unsigned(provider + 1), seen_provider);
                count("providers checked");
                unsigned want_tagged = (bim_dir >> slot) & 1;
                bool     tagged_known = provider < 0;
                if (provider >= 0) {
                    const unsigned word = read.entry[provider][slot].word;
                    expect(slot_text, "meta provider counter", word & 7, slot_field(meta, slot, SLOT_COUNTER, 3));
                    const unsigned provider_dir = counter_value(word) >= 0;
                    const unsigned useful = slot_field(meta, slot, SLOT_USEFUL + provider, 1);
                    const bool     fresh  = (counter_value(word) == 0 || counter_value(word) == -1) && !useful;
                    if (alt_known) {
                        const unsigned alt_dir = alternate >= 0
                                                     ? unsigned(counter_value(read.entry[alternate][slot].word) >= 0)
                                                     : (bim_dir >> slot) & 1;
                        expect(slot_text, "meta alternate direction", alt_dir, slot_field(meta, slot, SLOT_ALT, 1));
                        want_tagged  = fresh && (read.use_alt & 8) ? alt_dir : provider_dir;
                        tagged_known = true;
                    } else if (!(fresh && (read.use_alt & 8))) {
                        want_tagged  = provider_dir;
                        tagged_known = true;
                    }
                }
                if (tagged_known) {
                    expect(slot_text, "meta tagged direction", want_tagged, tagged);
                    count("tagged directions checked");
                }
            }
            const unsigned want_final = loop_conf ? loop_dir : tagged;
            final_dir |= want_final << slot;
        }
        expect("block", "lv_bpd_taken_p2", final_dir, bpd.taken_p2);
    }
    count("p2 predictions checked");

    // Remember what p2 produced, so an update can be traced back to it
    auto& seen = produced_[read.pc];
    bool  again = false;
    for (auto& item : seen)
        if (item.first == meta) {
            item.second = cycle;
            again       = true;
        }
    if (!again)
        seen.emplace_back(meta, cycle);
    if (seen.size() > 64)
        seen.erase(std::remove_if(seen.begin(), seen.end(),
                                  [&](const std::pair<Meta, uint64_t>& item) {
                                      return cycle - item.second > PRODUCED_CYCLES;
                                  }),
                   seen.end());
}

// =============================================================================
// Table writes
// =============================================================================

void BpdModel::writes(uint64_t cycle, const BpdCycle& bpd)
{
    const bool slot_free = !bpd.p0_valid;

    // Bimodal
    const bool bim_due = slot_free && !bim_queue_.empty();
    if (config_.observe) {
        if (bpd.bim_we != bim_due)
            mismatch(cycle, "bimodal queue", "lv_obs_bim_we", bim_due, bpd.bim_we,
                     std::to_string(bim_queue_.size()) + " queued, p0 " + (bpd.p0_valid ? "busy" : "free"));
        else if (bim_due) {
            const BimWrite& want = bim_queue_.front();
            const std::string entry = "bimodal set " + hex(want.set);
            if (bpd.bim_set != want.set)
                mismatch(cycle, entry, "lv_obs_bim_set", want.set, bpd.bim_set);
            if (bpd.bim_data != want.data)
                mismatch(cycle, entry, "lv_obs_bim_data", want.data, bpd.bim_data);
            count("bimodal writes checked");
        }
    }
    if (bim_due) {
        bim_[bim_queue_.front().set] = {bim_queue_.front().data, true};
        bim_queue_.pop_front();
        if (!config_.observe)
            count("bimodal writes applied");
    }

    // Tagged components, then the useful sweep when every queue is empty
    bool queued = !bim_queue_.empty() || bim_due;
    for (unsigned component = 0; component < config_.tage_num; component++)
        queued = queued || !tage_queue_[component].empty();
    const bool sweep_due = slot_free && sweep_active_ && !queued;
    if (config_.observe && config_.tage_num && bpd.sweep != sweep_due)
        mismatch(cycle, "useful sweep", "lv_obs_sweep", sweep_due, bpd.sweep, "set " + hex(sweep_set_));

    for (unsigned component = 0; component < config_.tage_num; component++) {
        auto&     queue = tage_queue_[component];
        TageWrite want;
        const bool due = slot_free && !queue.empty();
        if (due)
            want = queue.front();
        else if (sweep_due) {
            want.set     = sweep_set_;
            want.we[2]   = true;
            want.word[2] = 0;
        }

        if (config_.observe) {
            const bool seen_we[3] = {bool((bpd.tage_we >> (2 * component)) & 1),
                                     bool((bpd.tage_we >> (2 * component + 1)) & 1),
                                     bool((bpd.u_we >> component) & 1)};
            const unsigned seen_word[3] = {bpd.tage_data[component][0], bpd.tage_data[component][1],
                                           bpd.u_data[component]};
            static const char* ram_name[3] = {"entry RAM 0", "entry RAM 1", "useful RAM"};
            bool any = false;
            for (unsigned ram = 0; ram < 3; ram++) {
                const unsigned    set   = want.we[ram] ? want.set : bpd.tage_set[component];
                const std::string entry = "component " + std::to_string(component) + " " + ram_name[ram] +
                                          " set " + hex(set);
                if (seen_we[ram] != want.we[ram]) {
                    mismatch(cycle, entry, "write enable", want.we[ram], seen_we[ram]);
                    continue;
                }
                if (!want.we[ram])
                    continue;
                any = true;
                if (seen_word[ram] != want.word[ram])
                    mismatch(cycle, entry, "word", want.word[ram], seen_word[ram]);
            }
            if (any) {
                if (bpd.tage_set[component] != want.set)
                    mismatch(cycle, "component " + std::to_string(component), "lv_obs_tage_set", want.set,
                             bpd.tage_set[component]);
                count(sweep_due && !due ? "sweep writes checked" : "tagged writes checked");
            }
        }

        for (unsigned slot = 0; slot < 2; slot++)
            if (want.we[slot])
                entry_[component][slot][want.set] = {want.word[slot], true};
        if (want.we[2])
            useful_[component][want.set] = {want.word[2], true};
        if (due)
            queue.pop_front();
    }
    if (sweep_due && ++sweep_set_ == TAGE_SETS) {
        sweep_active_ = false;
        reset_sweep_  = false;
        sweep_set_    = 0;
    }
}

// =============================================================================
// Training
// =============================================================================

void BpdModel::update(uint64_t cycle, const BpdCycle& bpd)
{
    const std::string context = "update of block " + hex(bpd.upd_pc);
    auto same = [&](const Block& block) {
        const uint64_t gap = block.first_pc - bpd.upd_pc;
        return block.cond == bpd.upd_cond && block.taken == bpd.upd_taken && (gap == 0 || gap == 2);
    };

    // Retired blocks the update can belong to: the oldest that matches, and a
    // later one when every block before it may have been dropped. Each has its
    // own lost flag, because a dropped copy with a conditional slot sets the
    // flag of the next direction update.
    std::vector<size_t> choices;
    std::vector<bool>   flags;
    bool   dropped = lost_carry_;
    size_t stop    = 0;
    for (; stop < blocks_.size(); stop++) {
        const Block& block = blocks_[stop];
        if (same(block)) {
            choices.push_back(stop);
            flags.push_back(dropped || block.lost);
        }
        if (!block.dropped_ok && !copy_flushed(block))
            break;
        dropped = dropped || copy_flushed(block);
    }

    bool lost = bpd.upd_lost;
    if (choices.empty()) {
        for (size_t index = 0; index < stop && !blocks_.empty(); index++) {
            count("blocks released untrained by a flush");
            blocks_.pop_front();
        }
        if (blocks_.empty()) {
            mismatch(cycle, "training stream", "update without a retired block", 0, bpd.upd_cond, context);
        } else {
            const Block&      block = blocks_.front();
            const std::string entry = "retired block " + hex(block.first_pc);
            if (block.cond != bpd.upd_cond)
                mismatch(cycle, entry, "lv_bpd_upd_cond", block.cond, bpd.upd_cond, context);
            else if (block.taken != bpd.upd_taken)
                mismatch(cycle, entry, "lv_bpd_upd_taken", block.taken, bpd.upd_taken, context);
            else
                mismatch(cycle, entry, "lv_bpd_upd_pc", block.first_pc, bpd.upd_pc, context);
            blocks_.pop_front();
        }
    } else {
        // The seen flag picks between the blocks when they disagree
        size_t pick = 0;
        if (config_.lost) {
            while (pick < choices.size() && flags[pick] != bpd.upd_lost)
                pick++;
            if (pick == choices.size()) {
                pick = 0;
                const Block& block = blocks_[choices[0]];
                mismatch(cycle, "retired block " + hex(block.first_pc), "lv_bpd_upd_lost", flags[0], bpd.upd_lost,
                         context + ", retired in cycle " + std::to_string(block.retired) +
                             (block.lost ? ", lost branches recorded at its retirement" : "") +
                             (flags[0] && !block.lost ? ", a dropped copy before it" : ""));
            }
            lost = flags[pick];
            count("lost flags checked");
            if (std::find(flags.begin(), flags.end(), !flags[0]) != flags.end())
                count("lost flags undecided");
        }
        for (size_t index = 0; index < choices[pick]; index++) {
            count("blocks released untrained by a flush");
            blocks_.pop_front();
        }
        blocks_.pop_front();
    }
    lost_carry_ = false;
    if (lost)
        count("updates with lost branches");

    // Only the first update after a back-end redirect can be a kept block
    if (kept_open_)
        release_kept();

    // The meta-data must be what p2 gave for that block
    const auto found = produced_.find(bpd.upd_pc);
    bool       known = false;
    if (found != produced_.end())
        for (const auto& item : found->second)
            known = known || item.first == bpd.upd_meta;
    if (!known)
        mismatch(cycle, "training stream", "meta-data not produced by p2 for this block", 0,
                 meta_field(bpd.upd_meta, 0, 64), context);
    if (bim_index(bpd.upd_pc) != meta_field(bpd.upd_meta, META_BIM_SET, 12))
        mismatch(cycle, "training stream", "meta set index", bim_index(bpd.upd_pc),
                 meta_field(bpd.upd_meta, META_BIM_SET, 12), context);

    const Training result = train(bpd.upd_pc, bpd.upd_meta, bpd.upd_cond, bpd.upd_taken, lost);
    if (result.bim_we)
        bim_queue_.push_back(result.bim);
    for (unsigned component = 0; component < config_.tage_num; component++)
        if (result.tage_valid[component])
            tage_queue_[component].push_back(result.tage[component]);
    count("updates checked");
}

BpdModel::Training BpdModel::train(uint64_t pc, const Meta& meta, unsigned cond, unsigned taken, bool lost)
{
    Training result;
    const unsigned number = config_.tage_num;
    const unsigned lfsr   = lfsr_;

    const unsigned bim_read = unsigned(meta_field(meta, META_BIM_CTR, 4));
    unsigned       bim_word = bim_read;
    unsigned       useful_read[TAGE_MAX] = {};
    for (unsigned component = 0; component < number; component++)
        for (unsigned slot = 0; slot < 2; slot++)
            useful_read[component] |= slot_field(meta, slot, SLOT_USEFUL + component, 1) << slot;
    unsigned useful_word[TAGE_MAX];
    std::copy(useful_read, useful_read + TAGE_MAX, useful_word);

    auto index_of = [&](unsigned component) { return unsigned(meta_field(meta, META_INDEX + 10 * component, 10)); };
    auto tag_of   = [&](unsigned component) { return unsigned(meta_field(meta, META_TAG + 12 * component, 12)); };
    auto write_entry = [&](unsigned component, unsigned slot, int counter) {
        TageWrite& write    = result.tage[component];
        write.set           = index_of(component);
        write.we[slot]      = true;
        write.word[slot]    = (tag_of(component) << 3) | counter_word(counter);
        result.tage_valid[component] = true;
    };

    for (unsigned slot = 0; slot < 2; slot++) {
        if (!((cond >> slot) & 1))
            continue;
        const bool     outcome  = (taken >> slot) & 1;
        const int      provider = int(slot_field(meta, slot, SLOT_PROVIDER, 4)) - 1;
        const bool     alt_dir  = slot_field(meta, slot, SLOT_ALT, 1);
        const bool     tagged   = slot_field(meta, slot, SLOT_TAGGED, 1);

        if (provider >= 0 && unsigned(provider) < number) {
            const int  counter = counter_value(slot_field(meta, slot, SLOT_COUNTER, 3));
            const bool dir     = counter >= 0;
            const int  next    = outcome ? std::min(counter + 1, 3) : std::max(counter - 1, -4);
            if (next != counter)
                write_entry(provider, slot, next);
            const bool useful = (useful_read[provider] >> slot) & 1;
            if (dir != alt_dir) {
                if (dir == outcome)
                    useful_word[provider] |= 1u << slot;
                else
                    useful_word[provider] &= ~(1u << slot);
            }
            const bool fresh = (counter == 0 || counter == -1) && !useful;
            if (fresh && dir != alt_dir)
                use_alt_ = alt_dir == outcome ? std::min(use_alt_ + 1, USE_ALT_MAX)
                                              : (use_alt_ ? use_alt_ - 1 : 0);
        }

        // The bimodal counter trains with or without a provider
        const unsigned shift   = 2 * slot;
        const unsigned counter = (bim_word >> shift) & 3;
        const unsigned next    = outcome ? std::min(counter + 1, 3u) : (counter ? counter - 1 : 0);
        bim_word = (bim_word & ~(3u << shift)) | (next << shift);

        // Allocation above the provider
        if (tagged != outcome && provider < int(number) - 1) {
            std::vector<unsigned> candidates;
            for (unsigned component = unsigned(provider + 1); component < number; component++)
                if (!((useful_read[component] >> slot) & 1))
                    candidates.push_back(component);
            if (!candidates.empty()) {
                write_entry(candidates[0], slot, outcome ? 0 : -1);
                if (((lfsr >> slot) & 1) && candidates.size() > 1)
                    write_entry(candidates[1], slot, outcome ? 0 : -1);
            } else {
                for (unsigned component = unsigned(provider + 1); component < number; component++)
                    useful_word[component] &= ~(1u << slot);
            }
        }
    }

    if (bim_word != bim_read) {
        result.bim_we   = true;
        result.bim.set  = unsigned(meta_field(meta, META_BIM_SET, 12));
        result.bim.data = bim_word;
    }
    for (unsigned component = 0; component < number; component++)
        if (useful_word[component] != useful_read[component]) {
            TageWrite& write = result.tage[component];
            write.set        = index_of(component);
            write.we[2]      = true;
            write.word[2]    = useful_word[component];
            result.tage_valid[component] = true;
        }

    lfsr_ = lfsr_next(lfsr_);
    if (cond) {
        updates_ = (updates_ + 1) % UPDATE_WRAP;
        if (updates_ == 0 && !sweep_active_) {
            sweep_active_ = true;
            sweep_set_    = 0;
        }
    }
    if (number)
        train_loop(pc, meta, cond, taken, lost);
    return result;
}

void BpdModel::train_loop(uint64_t pc, const Meta& meta, unsigned cond, unsigned taken, bool lost)
{
    if (lost)
        for (auto& entry : loop_)
            entry.sync = false;

    int  hit[2];
    bool inverted[LOOP_N] = {};
    for (unsigned slot = 0; slot < 2; slot++)
        hit[slot] = loop_hit(pc, slot);

    for (unsigned slot = 0; slot < 2; slot++) {
        if (!((cond >> slot) & 1) || hit[slot] < 0)
            continue;
        LoopEntry&     entry    = loop_[hit[slot]];
        const bool     outcome  = (taken >> slot) & 1;
        const unsigned next     = entry.cmt + 1;
        const bool     loop_dir = next == entry.trip ? entry.dir : !entry.dir;
        const bool     used     = slot_field(meta, slot, SLOT_LOOP_CONF, 1);
        const bool     used_dir = slot_field(meta, slot, SLOT_LOOP_DIR, 1);

        // A used loop direction that proved wrong drops the entry, in sync or not
        if (used && used_dir != outcome) {
            entry.valid = false;
            count(entry.sync ? "loop entries dropped by a wrong use in sync"
                             : "loop entries dropped by a wrong use out of sync");
            continue;
        }

        // An entry out of sync counts to its next exit and learns nothing from it
        if (!entry.sync) {
            if (outcome == entry.dir) {
                entry.cmt  = 0;
                entry.sync = true;
            } else if (next == LOOP_COUNT_MAX) {
                entry.valid = false;
            } else {
                entry.cmt = next;
            }
            continue;
        }

        if (entry.conf == 3 && loop_dir != outcome) {
            entry.valid = false;
        } else if (outcome == entry.dir) {
            entry.cmt = 0;

            // Two exits in a row: the entry was allocated with the body direction,
            // and this execution is the first iteration of the other
            if (next == 1) {
                entry.dir  = !entry.dir;
                entry.cmt  = 1;
                entry.trip = 0;
                entry.conf = 0;
                entry.gen  = !entry.gen;
                entry.spec = LOOP_UNKNOWN;
                inverted[hit[slot]] = true;
                count("loop entries inverted");
            } else if (next == entry.trip) {
                entry.conf = std::min(entry.conf + 1, 3u);
                entry.age  = 7;
            } else {
                entry.trip = next;
                entry.conf = 0;
            }
        } else if (next == LOOP_COUNT_MAX) {
            entry.valid = false;
        } else {
            entry.cmt = next;
        }
    }

    // One allocation, for the lower slot that missed and was mispredicted
    for (unsigned slot = 0; slot < 2; slot++) {
        const bool outcome = (taken >> slot) & 1;
        if (!((cond >> slot) & 1) || hit[slot] >= 0 || slot_field(meta, slot, SLOT_TAGGED, 1) == outcome)
            continue;
        int victim = -1;
        for (unsigned index = 0; index < LOOP_N && victim < 0; index++)
            if (!loop_[index].valid)
                victim = int(index);
        for (unsigned index = 0; index < LOOP_N && victim < 0; index++)
            if (loop_[index].age == 0)
                victim = int(index);
        if (victim < 0) {
            for (auto& entry : loop_)
                if (entry.valid && entry.age)
                    entry.age--;
        } else {
            // Allocation inverts gen as it stood before this update
            LoopEntry& entry = loop_[victim];
            const bool gen   = inverted[victim] ? !entry.gen : entry.gen;
            entry       = LoopEntry();
            entry.valid = true;
            entry.tag   = unsigned((pc >> 1) & 0x3fff);
            entry.slot  = slot;
            entry.dir   = outcome;
            entry.spec  = LOOP_UNKNOWN;
            entry.age   = 7;
            entry.sync  = true;
            entry.gen   = !gen;
        }
        break;
    }
}

// Conf clear of the tracked entry by a repair. The checks read the entry as
// the cycle found it, and the clear follows the training of the cycle.
void BpdModel::repair_loop(const BpdCycle& bpd, const LoopEntry* start)
{
    const unsigned  field = bpd.fix_loop;
    const unsigned  index = (field >> LOOP_CK_ENT) & (LOOP_N - 1);
    const unsigned  slot  = (field >> LOOP_CK_SLOT) & 1;
    const unsigned  iter  = (field >> LOOP_CK_ITER) & LOOP_COUNT_MAX;
    const LoopEntry& was  = start[index];
    count("loop repairs");
    if (((field >> LOOP_CK_GEN) & 1) != unsigned(was.gen) || !((field >> LOOP_CK_HIT) & 1) || bpd.fix_shift <= slot ||
        was.conf != 3 || iter == LOOP_UNKNOWN)
        return;
    const bool loop_dir = iter + 1 == was.trip ? was.dir : !was.dir;
    if (loop_dir == bool((bpd.fix_bits >> slot) & 1)) {
        count("loop repairs confirming a confident entry");
        return;
    }
    loop_[index].conf = 0;
    count("loop entries cleared by a repair");
}

} // namespace tlm
} // namespace lv
