// =============================================================================
// tlm_pred.cpp : predication-table model
// =============================================================================

#include "tlm_pred.h"

#include <algorithm>

#include "tlm_bpd.h"

namespace lv {
namespace tlm {

namespace {

// Decrement thresholds of the four body-size codes
constexpr unsigned DRAW_K[4] = {14, 30, 48, 69};

constexpr unsigned CONF_MAX  = 63;
constexpr unsigned CONF_HALF = 32;

// Slot match of the training meta-data
constexpr unsigned SM_W     = 8;
constexpr unsigned SM_HIT   = 0;
constexpr unsigned SM_ENTRY = 1;
constexpr unsigned SM_DIR   = 6;
constexpr unsigned SM_GUARD = 7;

uint64_t halfwords(uint64_t pc)
{
    return pc >> 1;
}

} // namespace

void PredModel::configure()
{
    enable();
    reset();
}

void PredModel::reset()
{
    for (auto& entry : table_)
        entry = PredEntry();
    lfsr_       = 0xace1;
    repl_       = 0;
    learn_mask_ = 0;
    write_mask_ = 0;
    new_valid_  = false;
    arrived_    = PredCycle();
    diverged_   = false;
    flush_avoid_ = false;
    for (auto& mark : tq_div_)
        mark = false;
    for (auto& mark : ckpt_tq_)
        mark = false;
    for (unsigned index = 0; index < TABLE_N; index++) {
        shown_[index] = 0;
        due_[index]   = false;
    }
}

void PredModel::step(const PortCycle& ports, const CkptTable& ckpt, const PredCycle& pred)
{
    if (!enabled())
        return;
    if (!ports.rst_n) {
        reset();
        return;
    }
    const uint64_t cycle = ports.cycle;
    compare(cycle, pred);
    flush_avoid_ = false;

    if (pred.new_valid != new_valid_)
        mismatch(cycle, "learner write", "lv_pred_new_valid", new_valid_, pred.new_valid);
    else if (new_valid_ && pred.new_entry != new_entry_)
        mismatch(cycle, "learner write", "lv_pred_new_entry", new_entry_, pred.new_entry);

    // Counters trained in the previous cycle are written now. Order 3 of a
    // learner write compares the flops as they stand before this write.
    unsigned held[TABLE_N];
    write_mask_ = 0;
    for (unsigned index = 0; index < TABLE_N; index++) {
        held[index] = shown_[index];
        if (due_[index]) {
            shown_[index] = table_[index].conf;
            due_[index]   = false;
            write_mask_ |= 1u << index;
        }
    }

    train(cycle, pred, arrived_);
    diverge();
    learn(arrived_, held);
    write_mask_ |= learn_mask_;

    // The arriving block's mark is read before this cycle's marks change. Its
    // entry is the one below the training-queue head.
    const bool trn_div = tq_div_[(pred.tq_head + TQ_N - 1) % TQ_N];

    for (unsigned slot = 0; slot < DIS_N; slot++)
        if ((pred.r2_tq_new >> slot) & 1)
            tq_div_[pred.r2_tq_idx[slot] % TQ_N] = false;

    // A diverged guard whose resolution takes effect, at most one a cycle
    diverged_ = false;
    for (unsigned slot = 0; slot < RES_N && !ports.bred_valid; slot++) {
        const ResSlot& res = ports.res[slot];
        if (res.valid && res.diverged) {
            diverged_    = true;
            diverged_pc_ = ckpt.pc[res.ckpt];
            if (ckpt_tq_[res.ckpt % CKPT_N]) {
                tq_div_[res.tq_idx % TQ_N] = true;
                count("diverged blocks marked");
            }
        }
        if (res.valid && (res.mispredict || res.diverged))
            break;
    }

    if (ports.dis_fire())
        for (const DisSlot& dis : ports.dis)
            if (dis.valid && dis.ckpt_valid)
                ckpt_tq_[dis.ckpt % CKPT_N] = dis.tq_valid;

    arrived_ = PredCycle();
    arrived_.wr_valid    = pred.wr_valid;
    arrived_.wr_pc       = pred.wr_pc;
    arrived_.wr_type     = pred.wr_type;
    arrived_.wr_backward = pred.wr_backward;
    arrived_.wr_target   = pred.wr_target;
    arrived_.wr_reconv   = pred.wr_reconv;
    arrived_.wr_size     = pred.wr_size;
    arrived_.trn_valid   = pred.trn_valid;
    arrived_.trn_pc      = pred.trn_pc;
    arrived_.trn_slot[0] = pred.trn_slot[0];
    arrived_.trn_slot[1] = pred.trn_slot[1];
    arrived_.trn_cond    = pred.trn_cond;
    arrived_.trn_taken   = pred.trn_taken;
    arrived_.trn_meta    = pred.trn_meta;
    arrived_.trn_div     = trn_div;
}

void PredModel::train(uint64_t cycle, const PredCycle& seen, const PredCycle& pred)
{
    bool     inv       = false;
    unsigned inv_entry = 0;
    if (pred.trn_valid) {
        for (unsigned slot = 0; slot < 2; slot++) {
            const unsigned match = (pred.trn_meta >> (SM_W * slot)) & 0xff;
            const unsigned index = (match >> SM_ENTRY) & 31;
            if (!((pred.trn_cond >> slot) & 1))
                continue;
            if ((match >> SM_GUARD) & 1) {
                inv          = true;
                inv_entry    = index;
                const bool against = ((match >> SM_DIR) & 1) != ((pred.trn_taken >> slot) & 1);
                flush_avoid_       = against && !pred.trn_div;
                if (against && pred.trn_div)
                    count("diverged guards withheld");
            }
            if (!((match >> SM_HIT) & 1))
                continue;
            PredEntry&     entry  = table_[index];
            const unsigned offset = (pred.trn_slot[slot] >> 4) & 15;
            const uint64_t pc     = pred.trn_pc + 2 * offset;
            if (!entry.valid || halfwords(entry.pc) != halfwords(pc)) {
                count("events on a replaced entry");
                continue;
            }
            const bool predicted = (match >> SM_DIR) & 1;
            const bool taken     = (pred.trn_taken >> slot) & 1;
            if (predicted != taken)
                entry.conf = std::min(entry.conf + 1, CONF_MAX);
            else if ((lfsr_ & 0xff) < DRAW_K[entry.size] && entry.conf)
                entry.conf--;
            lfsr_        = lfsr_next(lfsr_);
            due_[index]  = true;
            count("updates checked");
        }
    }
    if (seen.inv_valid != inv)
        mismatch(cycle, "training", "lv_pred_inv_valid", inv, seen.inv_valid, "block " + hex(pred.trn_pc));
    else if (inv && seen.inv_entry != inv_entry)
        mismatch(cycle, "training", "lv_pred_inv_entry", inv_entry, seen.inv_entry);
    if (seen.flush_avoid != flush_avoid_)
        mismatch(cycle, "training", "lv_pred_flush_avoid", flush_avoid_, seen.flush_avoid, "block " + hex(pred.trn_pc));
    if (flush_avoid_)
        count("flushes avoided");
}

// The entry of a diverged guard restarts from zero, after the training
// events of the same cycle and before its learner write
void PredModel::diverge()
{
    if (!diverged_)
        return;
    for (unsigned index = 0; index < TABLE_N; index++)
        if (table_[index].valid && halfwords(table_[index].pc) == halfwords(diverged_pc_)) {
            table_[index].conf = 0;
            due_[index]        = true;
            count("divergences applied");
            return;
        }
    count("divergences without an entry");
}

void PredModel::learn(const PredCycle& pred, const unsigned* held)
{
    learn_mask_ = 0;
    new_valid_  = false;
    if (!pred.wr_valid)
        return;

    // Orders 1 to 4 of the specification
    int  chosen  = -1;
    bool inplace = false;
    for (unsigned index = 0; index < TABLE_N && chosen < 0; index++)
        if (table_[index].valid && halfwords(table_[index].pc) == halfwords(pred.wr_pc)) {
            chosen  = int(index);
            inplace = true;
        }
    for (unsigned index = 0; index < TABLE_N && chosen < 0; index++)
        if (!table_[index].valid)
            chosen = int(index);
    bool moves_pointer = false;
    for (unsigned step = 0; step < TABLE_N && chosen < 0; step++) {
        const unsigned index = (repl_ + step) % TABLE_N;
        if (held[index] < CONF_HALF) {
            chosen        = int(index);
            moves_pointer = true;
        }
    }
    if (chosen < 0) {
        chosen        = int(repl_);
        moves_pointer = true;
    }

    PredEntry& entry = table_[chosen];
    entry.target     = pred.wr_target & ~1ull;
    entry.reconv     = pred.wr_reconv & ~1ull;
    entry.type       = pred.wr_type;
    entry.backward   = pred.wr_backward;
    entry.size       = pred.wr_size;
    if (!inplace) {
        entry.valid     = true;
        entry.pc        = pred.wr_pc & ~1ull;
        entry.conf      = 0;
        shown_[chosen]  = 0;
        due_[chosen]    = false;
        new_valid_      = true;
        new_entry_      = unsigned(chosen);
    }
    if (moves_pointer)
        repl_ = (unsigned(chosen) + 1) % TABLE_N;
    learn_mask_ = 1u << chosen;
    count(inplace ? "learner writes in place" : "learner allocations");
}

void PredModel::compare(uint64_t cycle, const PredCycle& pred)
{
    for (unsigned index = 0; index < TABLE_N; index++) {
        const PredEntry&  want = table_[index];
        const PredEntry&  seen = pred.entry[index];
        const std::string name = "entry " + std::to_string(index);
        if (want.valid != seen.valid) {
            mismatch(cycle, name, "valid", want.valid, seen.valid);
            continue;
        }
        const struct {
            const char* field;
            uint64_t    want;
            uint64_t    seen;
        } fields[] = {
            {"guard PC", want.pc, seen.pc},       {"target", want.target, seen.target},
            {"reconvergence", want.reconv, seen.reconv}, {"type", want.type, seen.type},
            {"backward", want.backward, seen.backward},  {"size code", want.size, seen.size},
            {"confidence", shown_[index], seen.conf},
        };
        for (const auto& item : fields)
            if (item.want != item.seen)
                mismatch(cycle, name, item.field, item.want, item.seen);
    }
    if (pred.write_mask != write_mask_)
        mismatch(cycle, "table", "lv_obs_mask_q", write_mask_, pred.write_mask);
    if (pred.learn_mask != learn_mask_)
        mismatch(cycle, "table", "lv_obs_learn_q", learn_mask_, pred.learn_mask);
    if (pred.lfsr != lfsr_)
        mismatch(cycle, "table", "lv_lfsr_q", lfsr_, pred.lfsr);
    if (pred.repl != repl_)
        mismatch(cycle, "table", "lv_repl_q", repl_, pred.repl);
}

} // namespace tlm
} // namespace lv
