// =============================================================================
// tlm_selftest.cpp : directed streams through the unit models
// =============================================================================

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tlm_bpd.h"
#include "tlm_conv.h"
#include "tlm_core.h"
#include "tlm_crit.h"
#include "tlm_ctl.h"
#include "tlm_pred.h"
#include "tlm_thr.h"

using namespace lv::tlm;

namespace {

std::vector<std::string> failures;
unsigned                 checks = 0;

void expect(bool condition, const std::string& text)
{
    checks++;
    if (!condition)
        failures.push_back(text);
}

void set_bits(Meta& meta, unsigned low, unsigned width, uint64_t value)
{
    for (unsigned index = 0; index < width; index++) {
        const unsigned position = low + index;
        const uint32_t mask     = 1u << (position % 32);
        if ((value >> index) & 1)
            meta[position / 32] |= mask;
        else
            meta[position / 32] &= ~mask;
    }
}

// Slot field of the meta-data
struct SlotMeta {
    unsigned provider = 0;
    unsigned counter  = 0;
    unsigned alt      = 0;
    unsigned useful   = 0;
    unsigned tagged   = 0;
};

Meta make_meta(uint64_t pc, unsigned bim, const unsigned* index, const unsigned* tag, unsigned number,
               const SlotMeta& slot0, const SlotMeta& slot1)
{
    Meta meta = {};
    set_bits(meta, 0, 12, bim_index(pc));
    set_bits(meta, 12, 4, bim);
    for (unsigned component = 0; component < number; component++) {
        set_bits(meta, 16 + 10 * component, 10, index[component]);
        set_bits(meta, 96 + 12 * component, 12, tag[component]);
    }
    const SlotMeta* slots[2] = {&slot0, &slot1};
    for (unsigned slot = 0; slot < 2; slot++) {
        const unsigned base = 192 + 32 * slot;
        set_bits(meta, base, 4, slots[slot]->provider);
        set_bits(meta, base + 4, 3, slots[slot]->counter);
        set_bits(meta, base + 7, 1, slots[slot]->alt);
        set_bits(meta, base + 8, 8, slots[slot]->useful);
        set_bits(meta, base + 16, 1, slots[slot]->tagged);
    }
    return meta;
}

// A cycle-level driver for the predictor model
struct Bench {
    BpdModel  model;
    PortCycle ports;
    BpdCycle  bpd;
    uint64_t  cycle = 0;

    explicit Bench(unsigned tage_num, bool observe, bool lost = false)
    {
        BpdConfig config;
        config.tage_num = tage_num;
        config.observe  = observe;
        config.lost     = lost;
        model.configure(config);
        bpd.use_alt  = 8;
        bpd.lfsr     = 0xace1;
        ports.rst_n  = true;
        bpd.upd_ready = true;
    }

    // One cycle; the observed flops follow the model unless a test overrides them
    void step(const std::function<void()>& drive = nullptr)
    {
        bpd.use_alt = model.use_alt();
        bpd.lfsr    = model.lfsr();
        for (unsigned index = 0; index < LOOP_N; index++)
            bpd.loop[index] = model.loop(index);
        if (drive)
            drive();
        ports.cycle = ++cycle;
        model.step(ports, bpd);
        ports = PortCycle();
        ports.rst_n = true;
        const unsigned keep_alt = bpd.use_alt, keep_lfsr = bpd.lfsr;
        bpd = BpdCycle();
        bpd.use_alt   = keep_alt;
        bpd.lfsr      = keep_lfsr;
        bpd.upd_ready = true;
    }

    // Retire one block with one conditional branch in slot 0
    void retire(uint64_t pc, unsigned tq_idx, bool taken, unsigned slot = 0)
    {
        step([&] {
            ports.dis_valid = ports.dis_ready = true;
            ports.dis[0].valid = true;
            ports.dis[0].pc = pc;
            ports.dis[0].tq_valid = true;
            ports.dis[0].tq_idx = tq_idx;
        });
        step([&] {
            RetSlot& ret = ports.ret[0];
            ret.valid = ret.tq_valid = ret.blk_end = true;
            ret.tq_idx  = tq_idx;
            ret.pc      = pc;
            ret.cfi     = CFI_BR;
            ret.br_slot = slot;
            ret.taken   = taken;
        });
    }

    // A true-path branch of a block without a training-queue entry
    void lose(uint64_t pc, bool taken)
    {
        step([&] {
            RetSlot& ret = ports.ret[0];
            ret.valid = ret.blk_end = true;
            ret.pc      = pc;
            ret.cfi     = CFI_BR;
            ret.br_slot = 0;
            ret.taken   = taken;
        });
    }

    // Update of a retired block with one conditional branch in slot 0
    void update(uint64_t pc, const Meta& meta, bool taken, bool lost)
    {
        step([&] {
            bpd.upd_valid = true;
            bpd.upd_pc    = pc;
            bpd.upd_meta  = meta;
            bpd.upd_cond  = 1;
            bpd.upd_taken = taken;
            bpd.upd_lost  = lost;
        });
    }

    // Reset sweep of the useful bits, one set a cycle with p0 stolen
    void sweep(unsigned tage_num)
    {
        for (unsigned set = 0; set < TAGE_SETS; set++)
            step([&] {
                bpd.steal = true;
                bpd.sweep = true;
                bpd.u_we  = (1u << tage_num) - 1;
                for (unsigned component = 0; component < tage_num; component++)
                    bpd.tage_set[component] = set;
            });
    }

    // p0 read of a block and its p2 output two cycles later
    void predict(uint64_t pc, const Meta& meta, unsigned taken) { predict(pc, meta, taken, taken); }

    void predict(uint64_t pc, const Meta& meta, unsigned taken_p1, unsigned taken_p2)
    {
        step([&] {
            bpd.p0_valid = true;
            bpd.p0_pc    = pc;
        });
        step([&] { bpd.taken_p1 = taken_p1; });
        step([&] {
            bpd.meta_p2  = meta;
            bpd.taken_p2 = taken_p2;
        });
    }
};

// =============================================================================
// Tests
// =============================================================================

void test_lfsr()
{
    expect(lfsr_next(0xace1) == 0x59c3, "LFSR step from the reset value");
    unsigned value = 0xace1, period = 0;
    do {
        value = lfsr_next(value);
        period++;
    } while (value != 0xace1 && period < 70000);
    expect(period == 65535, "LFSR period " + std::to_string(period));
}

void test_hashes()
{
    expect(bim_index(0x80000490) == (((0x80000490 >> 1) ^ (0x80000490 >> 13)) & 0xfff), "bimodal index");
    expect(tage_index(0x802, 0x3) == (1 ^ 1 ^ 3), "tagged index from PC and the index fold");
    expect(tage_tag(0x0, 0x001, 0x001) == 0x003, "tag with the shifted second fold");
}

// Bimodal counters through the ports, with read-back of the written set
void test_bimodal_ports()
{
    verdict().clear();
    Bench          bench(0, false);
    const uint64_t pc = 0x80001000;
    const Meta     meta = make_meta(pc, 0x6, nullptr, nullptr, 0, {}, {});
    bench.predict(pc, meta, 0x1);
    bench.retire(pc, 5, true);
    bench.step([&] {
        bench.bpd.upd_valid = true;
        bench.bpd.upd_pc    = pc;
        bench.bpd.upd_meta  = meta;
        bench.bpd.upd_cond  = 1;
        bench.bpd.upd_taken = 1;
    });
    bench.step();
    const Meta written = make_meta(pc, 0x7, nullptr, nullptr, 0, {}, {});
    bench.predict(pc, written, 0x1);
    expect(!verdict().failed, "bimodal increment read back: " + verdict().first);
    expect(bench.model.counted("bimodal reads checked") == 1, "one read-back checked");

    // The same read-back with the old counters must fail
    verdict().clear();
    bench.step([&] { bench.bpd.upd_ready = true; });
    Bench stale(0, false);
    stale.predict(pc, meta, 0x1);
    stale.retire(pc, 6, true);
    stale.step([&] {
        stale.bpd.upd_valid = true;
        stale.bpd.upd_pc    = pc;
        stale.bpd.upd_meta  = meta;
        stale.bpd.upd_cond  = 1;
        stale.bpd.upd_taken = 1;
    });
    stale.step();
    stale.predict(pc, meta, 0x1);
    expect(verdict().failed, "a write that never happened is caught at the read-back");
    verdict().clear();
}

// Update stream against the retirement stream
void test_update_stream()
{
    verdict().clear();
    Bench          bench(0, false);
    const uint64_t pc   = 0x80002000;
    const Meta     meta = make_meta(pc, 0x0, nullptr, nullptr, 0, {}, {});
    bench.predict(pc, meta, 0);
    bench.retire(pc, 1, false);
    bench.step([&] {
        bench.bpd.upd_valid = true;
        bench.bpd.upd_pc    = pc;
        bench.bpd.upd_meta  = meta;
        bench.bpd.upd_cond  = 1;
        bench.bpd.upd_taken = 1;
    });
    expect(verdict().failed && verdict().first.find("lv_bpd_upd_taken") != std::string::npos,
           "a wrong direction in the update is caught");
    verdict().clear();

    // A retired block that is never trained is reported
    Bench idle(0, false);
    idle.retire(pc, 2, true);
    for (unsigned count = 0; count < 4200; count++)
        idle.step();
    expect(verdict().failed && verdict().first.find("never trained") != std::string::npos,
           "an untrained block is caught");
    verdict().clear();

    // A flush releases only a block whose copy can still be pending
    for (const unsigned wait : {10u, 100u}) {
        Bench flushed(0, false);
        flushed.step([&] {
            flushed.ports.dis_valid = flushed.ports.dis_ready = true;
            flushed.ports.dis[0].valid    = true;
            flushed.ports.dis[0].pc       = pc;
            flushed.ports.dis[0].tq_valid = true;
            flushed.ports.dis[0].tq_idx   = 3;
        });
        for (unsigned count = 1; count < wait; count++)
            flushed.step();
        flushed.step([&] {
            flushed.ports.res[0].valid      = true;
            flushed.ports.res[0].mispredict = true;
        });
        flushed.step([&] {
            RetSlot& ret = flushed.ports.ret[0];
            ret.valid = ret.tq_valid = ret.blk_end = true;
            ret.tq_idx  = 3;
            ret.pc      = pc;
            ret.cfi     = CFI_BR;
            ret.br_slot = 0;
        });
        for (unsigned count = 0; count < 4200; count++)
            flushed.step();
        const bool caught = verdict().failed && verdict().first.find("never trained") != std::string::npos;
        if (wait < 66)
            expect(!verdict().failed, "a block whose copy a flush dropped is skipped: " + verdict().first);
        else
            expect(caught, "a block whose copy had landed before the flush is caught: " + verdict().first);
        verdict().clear();
    }

    // A back-end redirect right behind a retired block drops it, so the update
    // of the same block retired again belongs to the new instance
    Bench again(0, false);
    again.predict(pc, meta, 0);
    again.retire(pc, 4, false);
    again.step([&] { again.ports.bred_valid = true; });
    for (unsigned count = 0; count < 4; count++)
        again.step();
    again.retire(pc, 0, false);
    again.step();
    again.step();
    again.step([&] {
        again.bpd.upd_valid = true;
        again.bpd.upd_pc    = pc;
        again.bpd.upd_meta  = meta;
        again.bpd.upd_cond  = 1;
    });
    for (unsigned count = 0; count < 4200; count++)
        again.step();
    expect(!verdict().failed, "a block retired in the cycle before a redirect is dropped: " + verdict().first);
    verdict().clear();

    // A block in the update register survives the redirect and drives the
    // port once the hold ends. An idle port there shows that none survived.
    for (const bool idle : {false, true}) {
        Bench kept(0, false);
        kept.predict(pc, meta, 0);
        kept.retire(pc, 5, false);
        for (unsigned count = 0; count < 3; count++)
            kept.step();
        kept.step([&] { kept.ports.bred_valid = true; });
        kept.step();
        if (idle)
            kept.step();
        kept.step([&] {
            kept.bpd.upd_valid = true;
            kept.bpd.upd_pc    = pc;
            kept.bpd.upd_meta  = meta;
            kept.bpd.upd_cond  = 1;
        });
        if (idle)
            expect(verdict().failed && verdict().first.find("without a retired block") != std::string::npos,
                   "an update of a block dropped by a redirect is caught: " + verdict().first);
        else
            expect(!verdict().failed, "a block kept by a redirect trains: " + verdict().first);
        verdict().clear();
    }

    // Ready must follow the queue, which fills while p0 reads every cycle
    Bench full(0, false);
    for (unsigned block = 0; block < 5; block++) {
        const uint64_t address = 0x80003000 + 0x40 * block;
        const Meta     data    = make_meta(address, 0x0, nullptr, nullptr, 0, {}, {});
        full.predict(address, data, 0);
        full.retire(address, block, true);
    }
    const Meta busy = make_meta(0x80009000, 0x0, nullptr, nullptr, 0, {}, {});
    for (unsigned block = 0; block < 5; block++) {
        const uint64_t address = 0x80003000 + 0x40 * block;
        const Meta     data    = make_meta(address, 0x0, nullptr, nullptr, 0, {}, {});
        full.step([&] {
            full.bpd.meta_p2   = busy;
            full.bpd.p0_valid  = true;
            full.bpd.p0_pc     = 0x80009000;
            full.bpd.upd_valid = true;
            full.bpd.upd_ready = block < 4;
            full.bpd.steal     = block >= 4;
            full.bpd.upd_pc    = address;
            full.bpd.upd_meta  = data;
            full.bpd.upd_cond  = 1;
            full.bpd.upd_taken = 1;
        });
    }
    expect(!verdict().failed, "ready and steal with a full queue: " + verdict().first);
    verdict().clear();
}

// Tagged training rules and the observed writes
void test_tagged_training()
{
    verdict().clear();
    Bench          bench(4, true);
    const uint64_t pc        = 0x80004000;
    const unsigned index[4]  = {0x011, 0x022, 0x033, 0x044};
    const unsigned tag[4]    = {0x101, 0x202, 0x303, 0x404};

    // Provider 1 with counter 0, useful clear, alternate not taken, outcome
    // not taken: counter to -1, useful bit unchanged because d = taken differs
    // from the outcome and is cleared, use-alternate up, allocation in 2
    SlotMeta slot0;
    slot0.provider = 2;
    slot0.counter  = 0;
    slot0.alt      = 0;
    slot0.useful   = 0x0;
    slot0.tagged   = 1;
    const Meta meta = make_meta(pc, 0x5, index, tag, 4, slot0, {});
    BpdModel::Training result = bench.model.train(pc, meta, 1, 0);
    expect(result.bim_we && result.bim.data == 0x4, "bimodal trains beside the provider");
    expect(result.tage_valid[1] && result.tage[1].we[0] && result.tage[1].set == 0x022 &&
               result.tage[1].word[0] == ((0x202u << 3) | 7),
           "provider counter 0 to -1");
    expect(bench.model.use_alt() == 9, "use-alternate up for a new provider");
    expect(result.tage_valid[2] && result.tage[2].we[0] && result.tage[2].word[0] == ((0x303u << 3) | 7),
           "allocation in the lowest candidate");
    expect(result.tage_valid[3] && result.tage[3].we[0] && result.tage[3].word[0] == ((0x404u << 3) | 7),
           "allocation in the second candidate as well, LFSR bit 0 of 0xace1 being set");

    // Second candidate chosen when bit 0 of the LFSR is set (0x59c3 after one step)
    SlotMeta slot1;
    slot1.provider = 0;
    slot1.tagged   = 0;
    slot1.useful   = 0x2;
    const Meta meta2 = make_meta(pc, 0x0, index, tag, 4, {}, slot1);
    result = bench.model.train(pc, meta2, 2, 2);
    expect(result.bim_we && result.bim.data == 0x4, "bimodal slot 1 increments");
    expect(result.tage_valid[2] && result.tage[2].we[1] && result.tage[2].word[1] == (0x303u << 3),
           "second candidate with LFSR bit 1 set, component 1 skipped as useful");

    // No candidate: useful bits above the provider are cleared
    SlotMeta slot2;
    slot2.provider = 3;
    slot2.counter  = 3;
    slot2.alt      = 1;
    slot2.useful   = 0x8 | 0x4;
    slot2.tagged   = 1;
    const Meta meta3 = make_meta(pc, 0x0, index, tag, 4, slot2, {});
    result = bench.model.train(pc, meta3, 1, 0);
    expect(result.tage_valid[2] && result.tage[2].we[0] && result.tage[2].word[0] == ((0x303u << 3) | 2),
           "provider 2 counter 3 to 2");
    expect(result.tage_valid[3] && result.tage[3].we[2] && result.tage[3].word[2] == 0,
           "useful bit of component 3 cleared without a candidate");
    expect(!(result.tage[2].we[2]), "provider useful bit kept when d equals a");
}

// Observed writes must follow the queues in cycles without p0
void test_observed_writes()
{
    verdict().clear();
    Bench          bench(2, true);
    bench.sweep(2);
    expect(!verdict().failed && !bench.model.sweeping(), "reset sweep: " + verdict().first);
    const uint64_t pc       = 0x80005000;
    const unsigned index[2] = {tage_index(pc, 0), tage_index(pc, 0)};
    const unsigned tag[2]   = {tage_tag(pc, 0, 0), tage_tag(pc, 0, 0)};
    SlotMeta       slot0;
    slot0.tagged = 0;
    const Meta meta = make_meta(pc, 0x0, index, tag, 2, slot0, {});
    bench.predict(pc, meta, 0);
    bench.retire(pc, 3, true);
    bench.step([&] {
        bench.bpd.p0_valid  = true;
        bench.bpd.upd_valid = true;
        bench.bpd.upd_pc    = pc;
        bench.bpd.upd_meta  = meta;
        bench.bpd.upd_cond  = 1;
        bench.bpd.upd_taken = 1;
    });

    // Bimodal 0 to 1, allocation in components 0 and 1 (LFSR bit 0 of 0xace1
    // is set, so the second candidate is taken as well)
    bench.step([&] {
        bench.bpd.bim_we      = true;
        bench.bpd.bim_set     = bim_index(pc);
        bench.bpd.bim_data    = 0x1;
        bench.bpd.tage_we     = (1u << 0) | (1u << 2);
        bench.bpd.tage_set[0] = index[0];
        bench.bpd.tage_data[0][0] = tag[0] << 3;
        bench.bpd.tage_set[1] = index[1];
        bench.bpd.tage_data[1][0] = tag[1] << 3;
    });
    expect(!verdict().failed, "observed writes of one update: " + verdict().first);
    expect(bench.model.counted("tagged writes checked") == 2, "two tagged writes checked");

    // The same block again hits the allocated entries of components 0 and 1.
    // Component 1 provides, and the new entry of component 0 (counter 0,
    // taken) is the alternate. A write with the wrong bimodal word is caught
    verdict().clear();
    SlotMeta hit;
    hit.provider = 2;
    hit.counter  = 0;
    hit.alt      = 1;
    hit.tagged   = 1;
    const Meta again = make_meta(pc, 0x1, index, tag, 2, hit, {});
    bench.predict(pc, again, 0, 1);
    expect(!verdict().failed && bench.model.counted("providers checked") == 1,
           "hit on the allocated entry: " + verdict().first);
    bench.retire(pc, 4, true);
    bench.step([&] {
        bench.bpd.p0_valid  = true;
        bench.bpd.upd_valid = true;
        bench.bpd.upd_pc    = pc;
        bench.bpd.upd_meta  = again;
        bench.bpd.upd_cond  = 1;
        bench.bpd.upd_taken = 1;
    });
    bench.step([&] {
        bench.bpd.bim_we   = true;
        bench.bpd.bim_set  = bim_index(pc);
        bench.bpd.bim_data = 0x3;
        bench.bpd.tage_we  = 1u << 2;
        bench.bpd.u_we     = 1u << 1;
        bench.bpd.tage_set[1] = index[1];
        bench.bpd.tage_data[1][0] = (tag[1] << 3) | 1;
        bench.bpd.u_data[1] = 1;
    });
    expect(verdict().failed && verdict().first.find("lv_obs_bim_data") != std::string::npos,
           "wrong bimodal word caught");
    verdict().clear();
}

// A full queue does not steal p0 in the two cycles after a full flush
void test_flush_hold()
{
    verdict().clear();
    Bench bench(2, true);
    bench.sweep(2);
    std::vector<Meta> metas;
    for (unsigned block = 0; block < 4; block++) {
        const uint64_t address = 0x80007000 + 0x40 * block;
        const unsigned index[2] = {tage_index(address, 0), tage_index(address, 0)};
        const unsigned tag[2]   = {tage_tag(address, 0, 0), tage_tag(address, 0, 0)};
        SlotMeta       slot0;
        slot0.tagged = 1;
        metas.push_back(make_meta(address, 0x2, index, tag, 2, slot0, {}));
        bench.predict(address, metas.back(), 1);
        bench.retire(address, block, true);
    }
    const unsigned busy_index[2] = {tage_index(0x80009000, 0), tage_index(0x80009000, 0)};
    const unsigned busy_tag[2]   = {tage_tag(0x80009000, 0, 0), tage_tag(0x80009000, 0, 0)};
    const Meta     busy          = make_meta(0x80009000, 0, busy_index, busy_tag, 2, {}, {});
    for (unsigned block = 0; block < 4; block++)
        bench.step([&] {
            bench.bpd.p0_valid  = true;
            bench.bpd.p0_pc     = 0x80009000;
            bench.bpd.meta_p2   = busy;
            bench.bpd.upd_valid = true;
            bench.bpd.upd_pc    = 0x80007000 + 0x40 * block;
            bench.bpd.upd_meta  = metas[block];
            bench.bpd.upd_cond  = 1;
            bench.bpd.upd_taken = 1;
        });
    verdict().clear();

    // The bimodal queue now holds four writes and p0 stays busy, so it stays full
    auto cycle = [&](bool flush, bool steal) {
        bench.step([&] {
            bench.bpd.p0_valid     = true;
            bench.bpd.p0_pc        = 0x80009000;
            bench.bpd.meta_p2      = busy;
            bench.bpd.steal        = steal;
            bench.bpd.upd_ready    = false;
            bench.ports.bred_valid = flush;
        });
    };
    cycle(true, true);
    cycle(false, false);
    cycle(false, false);
    const bool quiet = verdict().first.find("lv_bpd_steal_p0") == std::string::npos;
    expect(quiet, "no steal in the two cycles after a flush: " + verdict().first);
    verdict().clear();
    cycle(false, false);
    expect(verdict().first.find("lv_bpd_steal_p0") != std::string::npos, "steal again in the third cycle");
    verdict().clear();
}

// Loop predictor: allocation, trip learning and confidence
void test_loop()
{
    verdict().clear();
    Bench          bench(2, false);
    const uint64_t pc       = 0x80006010;
    const unsigned index[2] = {0, 0};
    const unsigned tag[2]   = {0, 0};
    SlotMeta       taken_guess;
    taken_guess.tagged = 1;
    const Meta meta = make_meta(pc, 0, index, tag, 2, taken_guess, {});

    // Loop of four iterations taken and one exit not taken
    auto visit = [&] {
        for (unsigned iteration = 0; iteration < 5; iteration++)
            bench.model.train(pc, meta, 1, iteration < 4 ? 1 : 0);
    };
    visit();
    const LoopEntry& entry = bench.model.loop(0);
    expect(entry.valid && entry.tag == ((pc >> 1) & 0x3fff) && !entry.dir, "entry allocated at the first exit");
    expect(entry.trip == 0 && entry.age == 7, "new entry starts with trip 0");
    visit();
    expect(entry.trip == 5 && entry.conf == 0 && entry.cmt == 0, "trip learned as five");
    visit();
    visit();
    visit();
    expect(entry.conf == 3, "confidence after three matching visits");
    bench.model.train(pc, meta, 1, 0);
    expect(!entry.valid, "confident entry dropped by an early exit");
    bench.model.train(pc, meta, 1, 0);
    expect(entry.valid && entry.trip == 0, "entry allocated again at the next misprediction");
}

// An entry allocated on a body iteration inverts its direction at the next
// execution, which it takes for an exit, and then learns the real trip count
void test_loop_body()
{
    verdict().clear();
    Bench          bench(2, false);
    const uint64_t pc       = 0x80006410;
    const unsigned index[2] = {0, 0};
    const unsigned tag[2]   = {0, 0};
    SlotMeta       not_taken_guess;
    not_taken_guess.tagged = 0;
    const Meta meta = make_meta(pc, 0, index, tag, 2, not_taken_guess, {});

    bench.model.train(pc, meta, 1, 1);
    const LoopEntry& entry = bench.model.loop(0);
    expect(entry.valid && entry.dir && entry.sync && entry.trip == 0, "entry allocated with the body direction");
    bench.model.train(pc, meta, 1, 1);
    expect(entry.valid && !entry.dir && entry.trip == 0 && entry.conf == 0 && entry.cmt == 1,
           "exit after one execution inverts dir and counts one iteration");

    // The rest of the first visit, then whole visits of four taken and one not taken
    for (const bool taken : {true, true, false})
        bench.model.train(pc, meta, 1, taken);
    expect(entry.trip == 4 && entry.conf == 0, "trip of the cut first visit");
    auto visit = [&] {
        for (unsigned iteration = 0; iteration < 5; iteration++)
            bench.model.train(pc, meta, 1, iteration < 4);
    };
    visit();
    expect(entry.valid && !entry.dir && entry.trip == 5 && entry.conf == 0, "real trip count learned");
    for (unsigned count = 0; count < 3; count++)
        visit();
    expect(entry.valid && !entry.dir && entry.trip == 5 && entry.conf == 3 && entry.age == 7,
           "confident on the real trip count");
    expect(bench.model.loop(1).valid == false, "no second entry for the branch");

    // A loop of three, two taken and one not taken, allocated on its first
    // body iteration, also recovers
    Bench short_bench(2, false);
    short_bench.model.train(pc, meta, 1, 1);
    for (unsigned count = 0; count < 8; count++)
        for (const bool taken : {true, false, true})
            short_bench.model.train(pc, meta, 1, taken);
    const LoopEntry& short_entry = short_bench.model.loop(0);
    expect(short_entry.valid && !short_entry.dir && short_entry.trip == 3 && short_entry.conf == 3,
           "loop of three confident after allocation with the body direction");
}

// Meta-data of a loop block read with empty folds, so that p2 can check it
Meta loop_meta(uint64_t pc)
{
    const unsigned index[2] = {tage_index(pc, 0), tage_index(pc, 0)};
    const unsigned tag[2]   = {tage_tag(pc, 0, 0), tage_tag(pc, 0, 0)};
    SlotMeta       taken_guess;
    taken_guess.tagged = 1;
    return make_meta(pc, 0, index, tag, 2, taken_guess, {});
}

// Branches that retire without a training-queue entry set the lost flag of
// the next update, whose entry then counts to its exit without learning
void test_loop_sync()
{
    verdict().clear();
    Bench          bench(2, false, true);
    bench.sweep(2);
    const uint64_t pc   = 0x80006810;
    const Meta     meta = loop_meta(pc);
    unsigned       tq   = 0;
    bench.predict(pc, meta, 1);
    auto block = [&](bool taken, bool lost) {
        bench.retire(pc, tq, taken);
        tq = (tq + 1) % 64;
        bench.update(pc, meta, taken, lost);
    };
    for (unsigned visit = 0; visit < 5; visit++)
        for (unsigned iteration = 0; iteration < 5; iteration++)
            block(iteration < 4, false);
    const LoopEntry& entry = bench.model.loop(0);
    expect(entry.valid && entry.trip == 5 && entry.conf == 3 && entry.sync, "confident entry before the lost visit");
    expect(!verdict().failed, "flag clear while nothing is lost: " + verdict().first);

    // Two iterations of the visit never reach training
    block(true, false);
    bench.lose(pc, true);
    bench.lose(pc, true);
    block(true, true);
    expect(entry.valid && !entry.sync && entry.cmt == 2 && entry.trip == 5 && entry.conf == 3,
           "lost flag clears sync and the entry counts on");
    block(false, false);
    expect(entry.valid && entry.sync && entry.cmt == 0 && entry.trip == 5 && entry.conf == 3 && !entry.dir,
           "exit after lost executions keeps trip and conf");
    for (unsigned iteration = 0; iteration < 5; iteration++)
        block(iteration < 4, false);
    expect(entry.valid && entry.sync && entry.trip == 5 && entry.conf == 3, "next visit trains in sync");
    expect(bench.model.counted("updates with lost branches") == 1, "one update carried the flag");
    expect(!verdict().failed, "predicted lost flags: " + verdict().first);
    verdict().clear();
}

// Meta-data of a slot whose loop direction was used
Meta loop_used(Meta meta, unsigned slot, bool dir)
{
    set_bits(meta, 192 + 32 * slot + 17, 1, 1);
    set_bits(meta, 192 + 32 * slot + 18, 1, dir);
    return meta;
}

// A used loop direction that proves wrong drops the entry, in sync or not,
// and the model refuses a used direction only without conf 3
void test_loop_use()
{
    verdict().clear();
    const uint64_t pc       = 0x80006a10;
    const unsigned index[2] = {0, 0};
    const unsigned tag[2]   = {0, 0};
    SlotMeta       taken_guess;
    taken_guess.tagged = 1;
    const Meta plain = make_meta(pc, 0, index, tag, 2, taken_guess, {});

    // Visits of four taken and one not taken, the first allocating the entry
    auto visits = [&](Bench& bench, unsigned count) {
        for (unsigned visit = 0; visit < count; visit++)
            for (unsigned iteration = 0; iteration < 5; iteration++)
                bench.model.train(pc, plain, 1, iteration < 4);
    };

    // In sync, the direction from cmt agrees with the outcome
    Bench sync(2, false);
    visits(sync, 5);
    const LoopEntry& sync_entry = sync.model.loop(0);
    expect(sync_entry.valid && sync_entry.conf == 3 && sync_entry.sync && sync_entry.cmt == 0,
           "confident entry in sync");
    expect(sync_entry.spec == LOOP_UNKNOWN, "allocation leaves the count unknown");
    sync.model.train(pc, loop_used(plain, 0, true), 1, 1);
    expect(sync_entry.valid && sync_entry.cmt == 1, "a used direction that proves right trains as usual");
    sync.model.train(pc, loop_used(plain, 0, false), 1, 1);
    expect(!sync_entry.valid, "a used direction that proves wrong drops the entry in sync");

    // Out of sync, only the used direction can drop a confident entry
    Bench lost(2, false);
    visits(lost, 5);
    const LoopEntry& lost_entry = lost.model.loop(0);
    lost.model.train(pc, plain, 1, 1, true);
    expect(lost_entry.valid && !lost_entry.sync && lost_entry.cmt == 1, "lost flag clears sync");
    lost.model.train(pc, plain, 1, 0);
    expect(lost_entry.valid && lost_entry.sync && lost_entry.trip == 5 && lost_entry.conf == 3,
           "an early exit out of sync keeps trip and conf");
    lost.model.train(pc, plain, 1, 1, true);
    lost.model.train(pc, loop_used(plain, 0, false), 1, 1);
    expect(!lost_entry.valid, "a used direction that proves wrong drops the entry out of sync");

    // The rule reads only the meta-data, so it also drops an entry below conf 3
    Bench young(2, false);
    visits(young, 2);
    young.model.train(pc, loop_used(plain, 0, true), 1, 0);
    expect(!young.model.loop(0).valid, "a wrong used direction drops an entry below conf 3");

    // A committed restore leaves every count unknown
    Bench restore(2, false);
    restore.step([&] { restore.ports.bred_valid = true; });
    expect(restore.model.loop(5).spec == LOOP_UNKNOWN, "committed restore leaves the count unknown");
    verdict().clear();

    // In p2, a used direction needs conf 3, and an unused one at conf 3 is
    // taken as an unknown count. The predicted block shares the loop tag but
    // no table set with the trained one. The bimodal counters of the meta-data
    // are 0, so p1 predicts not taken.
    const uint64_t other = pc + (1u << 15);
    const Meta     seen  = loop_meta(other);
    for (const unsigned count : {4u, 5u}) {
        Bench bench(2, false);
        bench.sweep(2);
        visits(bench, count);
        expect(bench.model.loop(0).conf == count - 2, "confidence before the p2 checks");
        bench.predict(other, loop_used(seen, 0, true), 0, 1);
        if (count == 5)
            expect(!verdict().failed, "used direction at conf 3 accepted: " + verdict().first);
        else
            expect(verdict().failed && verdict().first.find("meta loop confident") != std::string::npos,
                   "used direction below conf 3 caught: " + verdict().first);
        verdict().clear();
        bench.predict(other, seen, 0, 1);
        expect(!verdict().failed, "unused direction accepted: " + verdict().first);
        verdict().clear();
    }
}

// Loop field of a repair's checkpoint
unsigned loop_field(unsigned entry, bool hit, unsigned slot, unsigned count, bool gen)
{
    return entry << 23 | unsigned(hit) << 22 | slot << 21 | count << 11 | unsigned(gen) << 10;
}

// A repair clears conf of its tracked entry when the loop direction from the
// checkpoint's known count differs from the repaired bit
void test_loop_repair()
{
    verdict().clear();
    const uint64_t pc       = 0x80006c10;
    const unsigned index[2] = {0, 0};
    const unsigned tag[2]   = {0, 0};
    SlotMeta       taken_guess;
    taken_guess.tagged = 1;
    const Meta plain = make_meta(pc, 0, index, tag, 2, taken_guess, {});

    // Entry 0 at conf 3 with trip 5 and dir 0, after five visits
    auto confident = [&](Bench& bench) {
        bench.sweep(2);
        for (unsigned visit = 0; visit < 5; visit++)
            for (unsigned iteration = 0; iteration < 5; iteration++)
                bench.model.train(pc, plain, 1, iteration < 4);
        const LoopEntry& entry = bench.model.loop(0);
        expect(entry.valid && entry.conf == 3 && entry.trip == 5 && !entry.dir, "confident entry before the repair");
    };
    auto repair = [&](Bench& bench, unsigned field, unsigned shift, unsigned bits, bool restore) {
        bench.step([&] {
            bench.bpd.fix_valid   = true;
            bench.bpd.fix_loop    = field;
            bench.bpd.fix_shift   = shift;
            bench.bpd.fix_bits    = bits;
            bench.bpd.cmt_restore = restore;
        });
    };

    // Count, repaired bit, shift, hit, slot, gen flipped, restore, conf after
    const struct {
        const char* text;
        unsigned    count;
        unsigned    bits;
        unsigned    shift;
        bool        hit;
        unsigned    slot;
        bool        other_gen;
        bool        restore;
        unsigned    conf;
    } cases[] = {
        {"count 2 predicts the body, an exit clears conf", 2, 0, 1, true, 0, false, false, 0},
        {"count 2 predicts the body, a body bit keeps conf", 2, 1, 1, true, 0, false, false, 3},
        {"count 4 predicts the exit, a body bit clears conf", 4, 1, 2, true, 0, false, false, 0},
        {"count 4 predicts the exit, an exit keeps conf", 4, 0, 3, true, 0, false, false, 3},
        {"an unknown count keeps conf", LOOP_UNKNOWN, 0, 1, true, 0, false, false, 3},
        {"a checkpoint of an older allocation keeps conf", 2, 0, 1, true, 0, true, false, 3},
        {"a block without a hit keeps conf", 2, 0, 1, false, 0, false, false, 3},
        {"a slot outside the repaired bits keeps conf", 2, 0, 0, true, 0, false, false, 3},
        {"slot 1 outside the repaired bits keeps conf", 2, 0, 1, true, 1, false, false, 3},
        {"a repair cancelled by a committed restore keeps conf", 2, 0, 1, true, 0, false, true, 3},
    };
    for (const auto& item : cases) {
        Bench bench(2, true);
        confident(bench);
        const bool gen = bench.model.loop(0).gen != item.other_gen;
        repair(bench, loop_field(0, item.hit, item.slot, item.count, gen), item.shift, item.bits, item.restore);
        expect(bench.model.loop(0).valid && bench.model.loop(0).conf == item.conf, item.text);
        expect(!verdict().failed, std::string(item.text) + ": " + verdict().first);
        verdict().clear();
    }

    // A design that keeps conf is caught at the next cycle
    Bench kept(2, true);
    confident(kept);
    repair(kept, loop_field(0, true, 0, 2, kept.model.loop(0).gen), 1, 0, false);
    kept.step([&] { kept.bpd.loop[0].conf = 3; });
    expect(verdict().failed && verdict().first.find("field conf") != std::string::npos,
           "conf kept by the design caught: " + verdict().first);
    verdict().clear();

    // The check reads conf from the start of the cycle and clears after the
    // training of the same cycle
    const Meta meta = loop_meta(pc);
    for (const unsigned visits : {4u, 5u}) {
        Bench    bench(2, false);
        unsigned tq = 0;
        bench.sweep(2);
        bench.predict(pc, meta, 1);
        auto block = [&](bool taken, unsigned field) {
            bench.retire(pc, tq, taken);
            tq = (tq + 1) % 64;
            bench.step([&] {
                bench.bpd.upd_valid = true;
                bench.bpd.upd_pc    = pc;
                bench.bpd.upd_meta  = meta;
                bench.bpd.upd_cond  = 1;
                bench.bpd.upd_taken = taken;
                if (field) {
                    bench.bpd.fix_valid = true;
                    bench.bpd.fix_loop  = field;
                    bench.bpd.fix_shift = 1;
                    bench.bpd.fix_bits  = 1;
                }
            });
        };
        for (unsigned visit = 0; visit < visits; visit++)
            for (unsigned iteration = 0; iteration < 5; iteration++)
                block(iteration < 4, 0);
        const LoopEntry& entry = bench.model.loop(0);
        const unsigned   conf  = entry.conf;
        expect(entry.valid && conf == visits - 2, "confidence before the paired repair");
        for (unsigned iteration = 0; iteration < 4; iteration++)
            block(true, 0);

        // The exit update confirms the trip, and the repair says the body
        // where count 4 predicts the exit
        block(false, loop_field(0, true, 0, 4, entry.gen));
        expect(entry.valid && entry.conf == (conf == 3 ? 0u : 3u),
               conf == 3 ? "conf 3 cleared after the same cycle's training"
                         : "conf 2 at the start of the cycle kept by the repair, then confirmed");
        expect(!verdict().failed, "paired update and repair: " + verdict().first);
        verdict().clear();
    }
}

// Two exits in a row invert dir and gen and leave the count unknown, so that
// a checkpoint taken before no longer matches
void test_loop_invert()
{
    verdict().clear();
    const uint64_t pc       = 0x80006e10;
    const unsigned index[2] = {0, 0};
    const unsigned tag[2]   = {0, 0};
    SlotMeta       not_taken_guess;
    const Meta     meta = make_meta(pc, 0, index, tag, 2, not_taken_guess, {});

    Bench bench(2, true);
    bench.sweep(2);
    bench.model.train(pc, meta, 1, 1);
    const LoopEntry& entry = bench.model.loop(0);
    const bool       first = entry.gen;
    expect(entry.valid && entry.dir && first, "allocation inverts gen from reset");
    bench.model.train(pc, meta, 1, 1);
    expect(entry.valid && !entry.dir && entry.gen != first && entry.spec == LOOP_UNKNOWN,
           "two exits in a row invert gen and leave the count unknown");
    bench.step();
    expect(!verdict().failed, "inverted entry seen as modelled: " + verdict().first);
    bench.step([&] { bench.bpd.loop[0].gen = first; });
    expect(verdict().failed && verdict().first.find("field gen") != std::string::npos,
           "gen kept by the design caught: " + verdict().first);
    verdict().clear();

    // Slot 0 inverts an entry of age 0 and slot 1 allocates it in the same
    // update. The allocation inverts gen as it stood before the update, so
    // gen ends inverted once.
    Bench twice(2, true);
    twice.sweep(2);
    twice.model.train(pc, meta, 1, 1);
    const LoopEntry& reused = twice.model.loop(0);
    for (unsigned index_other = 1; index_other < LOOP_N; index_other++)
        twice.model.train(pc + 0x40 * index_other, meta, 1, 1);
    for (unsigned decay = 0; decay < 7; decay++)
        twice.model.train(pc + 0x4000, meta, 1, 1);
    expect(reused.valid && reused.age == 0 && reused.gen, "entry 0 valid at age 0 before the update");
    twice.model.train(pc, meta, 3, 3);
    expect(reused.valid && reused.slot == 1 && reused.dir && !reused.gen,
           "inversion and allocation of one entry in one update invert gen once");
}

// The lost flag is compared on every update, and a flag that the retirement
// stream leaves open is accepted either way
void test_lost_flag()
{
    const uint64_t pc    = 0x80006c10;
    const uint64_t other = 0x80006c50;
    const Meta     meta  = loop_meta(pc);
    const Meta     meta2 = loop_meta(other);

    // Branch lost to a full queue, update without the flag
    verdict().clear();
    Bench missing(2, false, true);
    missing.sweep(2);
    missing.predict(pc, meta, 1);
    missing.lose(pc, true);
    missing.retire(pc, 1, true);
    missing.update(pc, meta, true, false);
    expect(verdict().failed && verdict().first.find("lv_bpd_upd_lost") != std::string::npos,
           "missing lost flag caught: " + verdict().first);
    verdict().clear();

    // Flag with nothing lost, and a lost false-path branch
    Bench spurious(2, false, true);
    spurious.sweep(2);
    spurious.predict(pc, meta, 1);
    spurious.step([&] {
        RetSlot& ret = spurious.ports.ret[0];
        ret.valid = ret.blk_end = ret.false_path = true;
        ret.pc  = pc;
        ret.cfi = CFI_BR;
    });
    spurious.retire(pc, 1, true);
    spurious.update(pc, meta, true, true);
    expect(verdict().failed && verdict().first.find("lv_bpd_upd_lost") != std::string::npos,
           "spurious lost flag caught: " + verdict().first);
    verdict().clear();

    // A back-end redirect sets the flag of the first update after it, past an
    // entry without a conditional slot, and of no later one
    for (const bool flag : {false, true}) {
        Bench redirect(2, false, true);
        redirect.sweep(2);
        redirect.predict(pc, meta, 1);
        redirect.step([&] { redirect.ports.bred_valid = true; });
        redirect.step([&] {
            RetSlot& ret = redirect.ports.ret[0];
            ret.valid = ret.tq_valid = ret.blk_end = true;
            ret.tq_idx = 0;
            ret.pc     = pc - 0x40;
        });
        redirect.retire(pc, 1, true);
        redirect.update(pc, meta, true, flag);
        redirect.retire(pc, 2, true);
        redirect.update(pc, meta, true, false);
        if (flag)
            expect(!verdict().failed, "flag after a back-end redirect: " + verdict().first);
        else
            expect(verdict().failed && verdict().first.find("lv_bpd_upd_lost") != std::string::npos,
                   "flag missing after a back-end redirect caught: " + verdict().first);
        verdict().clear();
    }

    // Block A1 dispatched before a full flush may have lost its copy. With an
    // equal block A2 behind it, the update is A1 without the flag or A2 with it.
    // With a different block B behind it, B must carry the flag.
    auto flushed = [&](Bench& bench, uint64_t next) {
        bench.predict(pc, meta, 1);
        bench.predict(other, meta2, 1);
        bench.step([&] {
            bench.ports.dis_valid = bench.ports.dis_ready = true;
            bench.ports.dis[0].valid    = true;
            bench.ports.dis[0].pc       = pc;
            bench.ports.dis[0].tq_valid = true;
            bench.ports.dis[0].tq_idx   = 3;
        });
        bench.step([&] {
            bench.ports.res[0].valid      = true;
            bench.ports.res[0].mispredict = true;
        });
        bench.step([&] {
            RetSlot& ret = bench.ports.ret[0];
            ret.valid = ret.tq_valid = ret.blk_end = true;
            ret.tq_idx  = 3;
            ret.pc      = pc;
            ret.cfi     = CFI_BR;
            ret.br_slot = 0;
            ret.taken   = true;
        });
        bench.retire(next, 4, true);
    };
    for (const bool flag : {false, true}) {
        Bench either(2, false, true);
        either.sweep(2);
        flushed(either, pc);
        either.update(pc, meta, true, flag);
        if (!flag)
            either.update(pc, meta, true, false);
        expect(!verdict().failed, std::string("undecided flag accepted ") + (flag ? "set: " : "clear: ") +
                                      verdict().first);
        expect(either.model.counted("lost flags undecided") == 1, "undecided flag counted");
        verdict().clear();
    }
    for (const bool flag : {false, true}) {
        Bench skipped(2, false, true);
        skipped.sweep(2);
        flushed(skipped, other);
        skipped.update(other, meta2, true, flag);
        if (flag)
            expect(!verdict().failed, "flag after a dropped copy: " + verdict().first);
        else
            expect(verdict().failed && verdict().first.find("lv_bpd_upd_lost") != std::string::npos,
                   "flag missing after a dropped copy caught: " + verdict().first);
        verdict().clear();
    }
}

// Observed flops compared every cycle
void test_flop_check()
{
    verdict().clear();
    Bench bench(2, true);
    bench.step([&] { bench.bpd.lfsr = 0x1234; });
    expect(verdict().failed && verdict().first.find("lv_lfsr_q") != std::string::npos, "LFSR mismatch caught");
    verdict().clear();

    // The sync bit of a valid loop entry
    Bench loop(2, true);
    loop.sweep(2);
    const uint64_t pc = 0x80006010;
    SlotMeta       taken_guess;
    taken_guess.tagged = 1;
    const unsigned zero[2] = {0, 0};
    loop.model.train(pc, make_meta(pc, 0, zero, zero, 2, taken_guess, {}), 1, 0);
    loop.step();
    expect(!verdict().failed && loop.model.loop(0).valid, "allocated entry seen in sync: " + verdict().first);
    loop.step([&] { loop.bpd.loop[0].sync = false; });
    expect(verdict().failed && verdict().first.find("field sync") != std::string::npos, "sync mismatch caught");
    verdict().clear();
}

// Critical table driven from the resolution port, observed state following the model
struct CritBench {
    CritModel model;
    CkptTable ckpt;
    CtlFields ctl;
    uint64_t  cycle = 0;

    CritBench() { model.configure(32); }

    CritCycle seen() const
    {
        CritCycle crit;
        for (unsigned index = 0; index < 32; index++)
            crit.entry[index] = model.entry(index);
        crit.cnt  = model.counted();
        crit.pc    = model.counted_pc();
        crit.hold = model.hold();
        crit.win  = model.window();
        crit.clear = model.window() + model.retired() >= (1u << ctl.crit_win);
        crit.ctl_win    = ctl.crit_win;
        crit.cand_valid = model.hold().valid && !model.hold().sent;
        crit.cand_pc    = model.hold().pc;
        return crit;
    }

    void step(const PortCycle& ports, CritCycle crit)
    {
        PortCycle copy = ports;
        copy.rst_n     = true;
        copy.cycle     = ++cycle;
        model.step(copy, ckpt, ctl, crit);
    }

    // One mispredicted conditional branch in the oldest quarter
    void mispredict(uint64_t pc, unsigned slot_index = 0)
    {
        ckpt.pc[3]    = pc;
        ckpt.cond[3]  = true;
        ckpt.guard[3] = false;
        PortCycle ports;
        ResSlot&  res = ports.res[slot_index];
        res.valid = res.mispredict = res.oldq = true;
        res.ckpt  = 3;
        step(ports, seen());
        step(PortCycle(), seen());
    }
};

void test_crit()
{
    verdict().clear();
    CritBench bench;
    const uint64_t pc = 0x80000104;
    const unsigned index = (pc >> 1) & 31;
    bench.mispredict(pc);
    expect(bench.model.entry(index).valid && bench.model.entry(index).miss == 1 &&
               bench.model.entry(index).util == 1,
           "allocation on the first counted misprediction");
    for (unsigned count = 1; count < 15; count++)
        bench.mispredict(pc);
    expect(bench.model.entry(index).miss == 15 && bench.model.entry(index).util == 3, "counters saturate");
    expect(bench.model.hold().valid && bench.model.hold().pc == pc, "saturated entry held");
    expect(!verdict().failed, "model against itself: " + verdict().first);

    // A conflicting PC on the held entry is dropped
    bench.mispredict(pc + 64);
    expect(bench.model.entry(index).tag == ((pc >> 6) & 0xfff), "held entry unchanged");

    // Offer, learner result and window clear
    CritCycle crit = bench.seen();
    crit.cand_ready = true;
    bench.step(PortCycle(), crit);
    expect(bench.model.hold().sent, "offer transferred");
    crit = bench.seen();
    crit.done_valid = true;
    crit.done_pc    = pc;
    crit.done_ok    = false;
    bench.step(PortCycle(), crit);
    expect(!bench.model.hold().valid && bench.model.entry(index).valid && bench.model.entry(index).miss == 0,
           "rejected candidate keeps its entry with the miss counter cleared");

    // A seen state that differs is reported
    crit = bench.seen();
    crit.entry[index].util = 0;
    bench.step(PortCycle(), crit);
    expect(verdict().failed && verdict().first.find("utility") != std::string::npos, "utility mismatch caught");
    verdict().clear();

    // Window: 2^10 true-path retirements clear the miss counters
    CritBench window;
    window.ctl.crit_win = 10;
    window.mispredict(pc);
    PortCycle ports;
    for (unsigned slot = 0; slot < 4; slot++)
        ports.ret[slot].valid = true;
    for (unsigned step = 0; step < 256; step++)
        window.step(ports, window.seen());
    expect(window.model.entry(index).miss == 1, "no clear before the window is full");
    window.step(PortCycle(), window.seen());
    expect(window.model.entry(index).miss == 0 && window.model.window() == 0, "clear when 1024 retired");

    // Guards, slot 1 behind a flushing slot 0 and young branches do not count
    CritBench quiet;
    quiet.ckpt.pc[1] = pc;
    quiet.ckpt.cond[1] = true;
    quiet.ckpt.guard[1] = true;
    PortCycle guard;
    guard.res[0].valid = guard.res[0].mispredict = guard.res[0].oldq = true;
    guard.res[0].ckpt = 1;
    guard.res[1] = guard.res[0];
    guard.res[1].ckpt = 2;
    quiet.ckpt.pc[2] = pc + 2;
    quiet.ckpt.cond[2] = true;
    quiet.step(guard, quiet.seen());
    expect(!quiet.model.counted(), "guard and the slot behind its flush not counted");
    expect(!verdict().failed, "crit directed: " + verdict().first);
    verdict().clear();
}

// Control fields follow writes two cycles later, clamped
void test_ctl()
{
    CtlModel  ctl;
    PortCycle ports;
    ports.rst_n     = true;
    ports.csr_valid = ports.csr_ready = ports.csr_write = true;
    ports.csr_addr  = 0x003;
    ports.csr_wdata = 3;
    ctl.step(ports);
    PortCycle idle;
    idle.rst_n = true;
    expect(ctl.fields().crit_win == 14, "old value in cycle a + 1");
    ctl.step(idle);
    expect(ctl.fields().crit_win == 10, "clamped new value from cycle a + 2");
}

// Throttle epochs with one involved entry
void test_thr()
{
    verdict().clear();
    ThrModel  model;
    CtlFields ctl;
    model.configure();
    uint64_t cycle = 0;

    auto step = [&](unsigned retire, bool involve, bool fresh) {
        PortCycle ports;
        ports.rst_n = true;
        ports.cycle = ++cycle;
        for (unsigned slot = 0; slot < retire; slot++)
            ports.ret[slot].valid = true;
        ThrCycle thr;
        thr.seen       = model.state();
        thr.ctl_epoch  = ctl.epoch_len;
        thr.ctl_shift  = ctl.thr_shift;
        thr.ctl_period = ctl.thr_period;
        for (unsigned entry = 0; entry < PRED_N; entry++) {
            const unsigned state = model.state().state[entry];
            const bool allow = model.state().phase ? state != THR_BAD : state == THR_GOOD;
            thr.allow |= uint32_t(allow) << entry;
        }
        const unsigned length = 4096u << model.state().code;
        thr.end       = model.state().inst + model.state().ret >= length;
        thr.inv_valid = involve;
        thr.inv_entry = 7;
        thr.new_valid = fresh;
        thr.new_entry = 7;
        thr.moves     = model.moves();
        model.step(ports, ctl, thr);
    };

    step(0, false, true);
    step(6, false, false);
    step(6, false, false);
    ctl.epoch_len = 0;
    step(6, false, false);
    expect(model.state().code == 2, "first epoch keeps the code it had when its first micro-op counted");

    // First epoch (16K) at six a cycle, off; then the on epoch (4K) at two a
    // cycle is slower, so entry 7 with saturated involvement steps toward bad
    unsigned guard = 0;
    while (model.state().phase == 0 && guard++ < 10000)
        step(6, false, false);
    expect(model.state().phase == 1 && model.state().code == 0, "on epoch with the new code");
    const unsigned off = model.state().off;
    expect(off >= 682 && off <= 686, "off epoch cycles over four " + std::to_string(off));
    for (unsigned count = 0; count < 20; count++)
        step(2, true, false);
    while (model.state().phase == 1 && guard++ < 20000)
        step(2, false, false);
    step(0, false, false);
    expect(model.state().bad, "verdict toward bad");
    step(0, false, false);
    expect(model.state().state[7] == THR_LBAD && model.state().inv[7] == 0, "entry 7 moved to LBAD");
    expect(model.state().state[6] == THR_NEUTRAL, "uninvolved entry kept");
    expect(model.moves() == 1, "one entry moved by the verdict");
    expect(!verdict().failed, "thr directed: " + verdict().first);

    // Second slow pair, with a new-entry write on entry 7 at the compare edge
    while (model.state().phase == 0 && guard++ < 30000)
        step(6, false, false);
    for (unsigned count = 0; count < 20; count++)
        step(2, true, false);
    while (model.state().phase == 1 && guard++ < 40000)
        step(2, false, false);
    step(0, false, true);
    expect(model.state().cmp && model.state().bad, "second verdict toward bad");
    step(0, false, false);
    expect(model.state().state[7] == THR_NEUTRAL && model.moves() == 0, "renewed entry not counted as moved");
    expect(!verdict().failed, "thr renewed entry: " + verdict().first);
    verdict().clear();
}

// Predication table: allocation order, training draws and throttle pulses
void test_pred()
{
    verdict().clear();
    PredModel model;
    model.configure();
    uint64_t cycle   = 0;
    bool     inv     = false;
    unsigned inv_idx = 0;

    // The observed side follows the model, with the involvement pulse a cycle
    // after the training block arrives
    auto step = [&](PredCycle pred) {
        for (unsigned index = 0; index < TABLE_N; index++) {
            pred.entry[index]      = model.entry(index);
            pred.entry[index].conf = model.shown_conf(index);
        }
        pred.write_mask = model.write_mask();
        pred.learn_mask = model.learn_mask();
        pred.lfsr       = model.lfsr();
        pred.repl       = model.repl();
        pred.new_valid  = model.new_pending();
        pred.new_entry  = model.new_index();
        pred.inv_valid  = inv;
        pred.inv_entry  = inv_idx;
        const unsigned match = pred.trn_meta & 0xff;
        inv     = pred.trn_valid && (pred.trn_cond & 1) && (match >> 7);
        inv_idx = (match >> 1) & 31;
        PortCycle ports;
        ports.rst_n = true;
        ports.cycle = ++cycle;
        model.step(ports, CkptTable(), pred);
    };
    auto idle = [&] { step(PredCycle()); };
    auto write = [&](uint64_t pc, unsigned size) {
        PredCycle pred;
        pred.wr_valid  = true;
        pred.wr_pc     = pc;
        pred.wr_type   = 1;
        pred.wr_target = pc + 0x20;
        pred.wr_reconv = pc + 0x20;
        pred.wr_size   = size;
        step(pred);
        idle();
    };

    for (unsigned index = 0; index < TABLE_N; index++)
        write(0x80001000 + 4 * index, 3);
    expect(model.entry(31).valid && model.entry(31).pc == 0x8000107c, "invalid entries filled lowest first");
    expect(model.new_pending() && model.new_index() == 31, "allocation announced in the cycle after it");
    write(0x80001004, 1);
    expect(model.entry(1).size == 1 && !model.new_pending(), "in-place write keeps the entry quiet");
    write(0x80002000, 0);
    expect(model.entry(0).pc == 0x80002000 && model.repl() == 1, "confidence below 32 from the pointer");

    // Events: entry 5 (PC 0x80001014) mispredicts until it passes half range
    auto train = [&](bool predicted, bool taken, bool guard) {
        PredCycle pred;
        pred.trn_valid   = true;
        pred.trn_pc      = 0x80001010;
        pred.trn_slot[0] = (1u << 8) | (2u << 4) | (1u << 1);
        pred.trn_cond    = 1;
        pred.trn_taken   = taken;
        pred.trn_meta    = 1u | (5u << 1) | (unsigned(predicted) << 6) | (unsigned(guard) << 7);
        step(pred);
    };
    for (unsigned count = 0; count < 40; count++)
        train(false, true, false);
    idle();
    expect(model.entry(5).conf == 40 && model.shown_conf(5) == 39, "mispredictions count up, flops a cycle behind");
    idle();
    expect(model.shown_conf(5) == 40, "counter reaches its flops");
    const unsigned before = model.lfsr();
    train(true, true, true);
    idle();
    const bool draw = (before & 0xff) < 39;
    expect(model.entry(5).conf == (draw ? 39u : 40u), "correct prediction decrements on a draw below K");
    expect(model.lfsr() == lfsr_next(before), "one draw per event");
    idle();
    expect(!verdict().failed, "pred directed: " + verdict().first);

    // Allocations go past the confident entry 5
    for (unsigned count = 0; count < 5; count++)
        write(0x80003000 + 4 * count, 0);
    expect(model.entry(5).pc == 0x80001014 && model.entry(6).pc == 0x80003010 && model.repl() == 7,
           "confident entry skipped by replacement");
    expect(!verdict().failed, "pred replacement: " + verdict().first);

    // A wrong confidence is reported
    PredCycle wrong;
    for (unsigned index = 0; index < TABLE_N; index++) {
        wrong.entry[index]      = model.entry(index);
        wrong.entry[index].conf = model.shown_conf(index);
    }
    wrong.entry[5].conf = 0;
    wrong.write_mask    = model.write_mask();
    wrong.learn_mask    = model.learn_mask();
    wrong.lfsr          = model.lfsr();
    wrong.repl          = model.repl();
    PortCycle ports;
    ports.rst_n = true;
    ports.cycle = ++cycle;
    model.step(ports, CkptTable(), wrong);
    expect(verdict().failed && verdict().first.find("confidence") != std::string::npos, "confidence mismatch caught");
    verdict().clear();
}

// Predication table driven with an observed side that follows the model
struct PredBench {
    PredModel model;
    CkptTable ckpt;
    PortCycle ports;
    uint64_t  cycle = 0;
    bool      inv   = false;
    bool      avoid = false;
    unsigned  inv_entry = 0;

    PredBench() { model.configure(); }

    void step(PredCycle pred)
    {
        for (unsigned index = 0; index < TABLE_N; index++) {
            pred.entry[index]      = model.entry(index);
            pred.entry[index].conf = model.shown_conf(index);
        }
        pred.write_mask = model.write_mask();
        pred.learn_mask = model.learn_mask();
        pred.lfsr       = model.lfsr();
        pred.repl       = model.repl();
        pred.new_valid  = model.new_pending();
        pred.new_entry  = model.new_index();
        pred.inv_valid   = inv;
        pred.inv_entry   = inv_entry;
        pred.flush_avoid = avoid;
        const unsigned match = pred.trn_meta & 0xff;
        inv       = pred.trn_valid && (pred.trn_cond & 1) && (match >> 7);
        inv_entry = (match >> 1) & 31;
        avoid     = inv && ((match >> 6) & 1) != (pred.trn_taken & 1);
        ports.rst_n = true;
        ports.cycle = ++cycle;
        model.step(ports, ckpt, pred);
        ports = PortCycle();
    }

    void idle() { step(PredCycle()); }

    // A diverged resolution of checkpoint 3 holding the PC, in the next step
    void resolve(unsigned slot, uint64_t pc, bool diverged = true, bool mispredict = false)
    {
        ckpt.pc[3]                 = pc;
        ports.res[slot].valid      = true;
        ports.res[slot].ckpt       = 3;
        ports.res[slot].diverged   = diverged;
        ports.res[slot].mispredict = mispredict;
    }

    PredCycle write(uint64_t pc) const
    {
        PredCycle pred;
        pred.wr_valid  = true;
        pred.wr_pc     = pc;
        pred.wr_type   = 1;
        pred.wr_target = pc + 0x20;
        pred.wr_reconv = pc + 0x20;
        return pred;
    }

    // Slot 0 of a block starting at the guard PC
    PredCycle train(uint64_t pc, unsigned index, bool predicted, bool taken, bool guard = false) const
    {
        PredCycle pred;
        pred.trn_valid   = true;
        pred.trn_pc      = pc;
        pred.trn_slot[0] = (1u << 8) | (1u << 1);
        pred.trn_cond    = 1;
        pred.trn_taken   = taken;
        pred.trn_meta    = 1u | (index << 1) | (unsigned(predicted) << 6) | (unsigned(guard) << 7);
        return pred;
    }
};

uint64_t guard_pc(unsigned index)
{
    return 0x80004000 + 0x40 * index;
}

// Order 3 reads the flops at the start of the write's cycle, and every
// event sets its entry's bit in the write mask
void test_pred_order()
{
    verdict().clear();
    PredBench bench;
    for (unsigned index = 0; index < TABLE_N; index++) {
        bench.step(bench.write(guard_pc(index)));
        bench.idle();
    }
    for (unsigned index = 0; index < TABLE_N; index++)
        for (unsigned count = 0; count < (index == 9 ? 31u : 40u); count++)
            bench.step(bench.train(guard_pc(index), index, false, true));
    for (unsigned count = 0; count < 3; count++)
        bench.idle();
    expect(bench.model.shown_conf(9) == 31 && bench.model.shown_conf(8) == 40, "entry 9 alone below half");
    expect(bench.model.write_mask() == 0, "no write in an idle cycle");

    // Entry 9 reaches 32 by a training of cycle W - 1, which order 3 does not see
    bench.step(bench.train(guard_pc(9), 9, false, true));
    bench.step(bench.write(0x80009000));
    bench.idle();
    expect(bench.model.entry(9).pc == 0x80009000 && bench.model.entry(9).conf == 0 && bench.model.repl() == 10,
           "order 3 compares the counters held at the start of W");
    bench.idle();
    bench.idle();
    expect(bench.model.shown_conf(9) == 0, "discarded update leaves the learner's zero");

    // A saturated counter still counts as written
    for (unsigned count = 0; count < 30; count++)
        bench.step(bench.train(guard_pc(4), 4, false, true));
    bench.idle();
    bench.idle();
    expect(bench.model.write_mask() == (1u << 4), "training write sets the mask");
    bench.idle();
    expect(bench.model.shown_conf(4) == 63 && bench.model.write_mask() == 0, "counter saturated");
    bench.step(bench.train(guard_pc(4), 4, false, true));
    bench.idle();
    bench.idle();
    expect(bench.model.write_mask() == (1u << 4), "unchanged counter sets the mask");
    expect(!verdict().failed, "pred order: " + verdict().first);

    // A divergence clears the counter after the same cycle's training event
    bench.resolve(0, guard_pc(4) + 1);
    bench.step(bench.train(guard_pc(4), 4, false, true));
    bench.idle();
    expect(bench.model.entry(4).conf == 0 && bench.model.shown_conf(4) == 63, "divergence cycle clears the entry");
    bench.idle();
    expect(bench.model.shown_conf(4) == 0 && bench.model.write_mask() == (1u << 4), "cleared counter written");

    // Slot 1 counts only behind a slot 0 that does not flush, and never with a back-end redirect
    for (unsigned count = 0; count < 10; count++)
        bench.step(bench.train(guard_pc(4), 4, false, true));
    for (unsigned count = 0; count < 3; count++)
        bench.idle();
    bench.resolve(0, guard_pc(5), false, true);
    bench.resolve(1, guard_pc(4));
    bench.idle();
    bench.ports.bred_valid = true;
    bench.resolve(0, guard_pc(4));
    bench.idle();
    for (unsigned count = 0; count < 3; count++)
        bench.idle();
    expect(bench.model.shown_conf(4) == 10 && bench.model.shown_conf(5) == 40, "suppressed divergences change nothing");
    bench.resolve(0, guard_pc(5), false, false);
    bench.resolve(1, guard_pc(4));
    for (unsigned count = 0; count < 4; count++)
        bench.idle();
    expect(bench.model.shown_conf(4) == 0, "slot 1 behind a correct slot 0 clears");
    expect(!verdict().failed, "pred divergence: " + verdict().first);

    // A guard against its recorded direction avoided a flush, even on a replaced entry
    const uint64_t avoided = bench.model.counted("flushes avoided");
    bench.step(bench.train(guard_pc(4), 4, true, false, true));
    bench.step(bench.train(guard_pc(4), 4, true, true, true));
    bench.step(bench.train(0x8000a000, 4, false, true, true));
    bench.idle();
    bench.idle();
    expect(bench.model.counted("flushes avoided") == avoided + 2 && !bench.model.flush_avoid(),
           "flush avoided on a guard with the other direction");
    expect(!verdict().failed, "pred flush avoided: " + verdict().first);

    // A mask that misses the write is reported
    bench.step(bench.train(guard_pc(4), 4, false, true));
    bench.idle();
    bench.idle();
    PredCycle wrong;
    for (unsigned index = 0; index < TABLE_N; index++) {
        wrong.entry[index]      = bench.model.entry(index);
        wrong.entry[index].conf = bench.model.shown_conf(index);
    }
    wrong.learn_mask = bench.model.learn_mask();
    wrong.lfsr       = bench.model.lfsr();
    wrong.repl       = bench.model.repl();
    PortCycle ports;
    ports.rst_n = true;
    ports.cycle = ++bench.cycle;
    bench.model.step(ports, bench.ckpt, wrong);
    expect(verdict().failed && verdict().first.find("lv_obs_mask_q") != std::string::npos, "mask mismatch caught");
    verdict().clear();
}

// Learner on a decoded stream: type 1, then a type 2 and a rejection
struct ConvBench {
    ConvModel model;
    uint64_t  cycle = 0;
    std::vector<ConvResult> results;

    ConvBench() { model.configure(); }

    void step(const std::vector<DeSlot>& group, bool offer = false, uint64_t pc = 0)
    {
        ConvCycle conv;
        conv.seen       = model.state();
        conv.cand_ready = model.state().stage == STAGE_IDLE;
        conv.cand_valid = offer;
        conv.cand_pc    = pc;
        conv.ctl_win    = 32;
        const ConvResult& want = model.pending();
        conv.done_valid  = want.done;
        conv.done_pc     = want.pc;
        conv.done_ok     = want.ok;
        conv.wr_valid    = want.done && want.ok;
        conv.wr_pc       = want.pc;
        conv.wr_type     = want.type;
        conv.wr_backward = want.backward;
        conv.wr_target   = want.target;
        conv.wr_reconv   = want.reconv;
        conv.wr_size     = want.size;
        if (want.done)
            results.push_back(want);
        conv.de_ready = true;
        for (size_t index = 0; index < group.size() && index < 6; index++)
            conv.de[index] = group[index];
        PortCycle ports;
        ports.rst_n = true;
        ports.cycle = ++cycle;
        model.step(ports, conv);
    }
};

DeSlot insn(uint64_t pc, unsigned cfi = CFI_NONE, bool taken = false, uint64_t target = 0, uint32_t imm = 0)
{
    DeSlot slot;
    slot.valid       = true;
    slot.pc          = pc;
    slot.cfi         = cfi;
    slot.pred_taken  = taken;
    slot.pred_target = target;
    slot.imm         = imm;
    slot.fu          = cfi == CFI_NONE ? 1 : 2;
    return slot;
}

void test_conv()
{
    verdict().clear();
    const uint64_t guard = 0x80001000;

    // Type 1: the not-taken path runs into the target after three instructions
    ConvBench one;
    one.step({}, true, guard);
    expect(one.model.state().stage == STAGE_INIT, "candidate taken");
    one.step({insn(guard, CFI_BR, true, guard + 0x10, 0x10)});
    one.step({});
    expect(one.model.state().stage == STAGE_NT1 && one.model.state().target == guard + 0x10, "INIT learns T");
    one.step({insn(guard, CFI_BR, false, 0, 0x10), insn(guard + 4), insn(guard + 8), insn(guard + 12),
              insn(guard + 16)});
    for (unsigned count = 0; count < 3; count++)
        one.step({});
    expect(one.results.size() == 1 && one.results[0].ok && one.results[0].type == 1 &&
               one.results[0].reconv == guard + 0x10 && one.results[0].size == 0,
           "type 1 confirmed with size code 0");
    expect(one.model.state().stage == STAGE_IDLE, "back to IDLE after the result");

    // Type 2: a jumper past T on the not-taken path, then the taken path reaches R
    ConvBench two;
    two.step({}, true, guard);
    two.step({insn(guard, CFI_BR, false, 0, 0x10)});
    two.step({insn(guard, CFI_BR, false, 0, 0x10), insn(guard + 4), insn(guard + 8, CFI_JAL, true, guard + 0x20)});
    two.step({});
    expect(two.model.state().stage == STAGE_T2 && two.model.state().reconv == guard + 0x20 &&
               two.model.state().part == 2,
           "W4 records R and the body part");
    two.step({insn(guard, CFI_BR, true, guard + 0x10, 0x10), insn(guard + 0x10), insn(guard + 0x14),
              insn(guard + 0x18), insn(guard + 0x1c), insn(guard + 0x20)});
    for (unsigned count = 0; count < 3; count++)
        two.step({});
    expect(two.results.size() == 1 && two.results[0].type == 2 && two.results[0].size == 0 &&
               two.results[0].reconv == guard + 0x20,
           "type 2 confirmed");

    // In T3 neither a jump past T nor the R of the previous candidate decides
    const uint64_t next = guard + 0x100;
    two.step({}, true, next);
    two.step({insn(next, CFI_BR, true, next + 0x40, 0x40)});
    two.step({});
    std::vector<DeSlot> away = {insn(next, CFI_BR, false, 0, 0x40)};
    for (unsigned count = 0; count < 32; count++) {
        away.push_back(insn(0x80005000 + 4 * count));
        if (away.size() == 6) {
            two.step(away);
            away.clear();
        }
    }
    two.step(away);
    two.step({});
    expect(two.model.state().stage == STAGE_T3, "NT1 window failure goes to T3");
    two.step({insn(next, CFI_BR, true, next + 0x40, 0x40), insn(next + 0x40),
              insn(next + 0x44, CFI_JAL, true, next + 0x80), insn(next + 0x80),
              insn(next + 0x84, CFI_JAL, true, guard + 0x20), insn(guard + 0x20)});
    for (unsigned count = 0; count < 3; count++)
        two.step({});
    expect(two.model.state().stage == STAGE_T3 && two.model.state().watch && two.model.state().pos == 5 &&
               two.results.size() == 1,
           "T3 goes on past a jump above T and the old R");

    // A call inside the watch rejects the candidate
    ConvBench bad;
    bad.step({}, true, guard);
    bad.step({insn(guard, CFI_BR, false, 0, 0x10)});
    bad.step({insn(guard, CFI_BR, false, 0, 0x10), insn(guard + 4, CFI_CALL, true, 0x80009000)});
    for (unsigned count = 0; count < 3; count++)
        bad.step({});
    expect(bad.results.size() == 1 && !bad.results[0].ok, "call in the body rejects");
    expect(!verdict().failed, "conv directed: " + verdict().first);

    // Backward by the sign of the immediate, even with a target above the guard
    ConvBench back;
    back.step({}, true, guard);
    back.step({insn(guard, CFI_BR, true, guard - 0x10, 0xfffffff0)});
    back.step({});
    expect(back.model.state().stage == STAGE_BK && back.model.state().target == guard - 0x10, "negative immediate goes to BK");
    ConvBench wrap;
    wrap.step({}, true, 0xfffffffffffffff0ull);
    wrap.step({insn(0xfffffffffffffff0ull, CFI_BR, true, 0x10, 0x20)});
    wrap.step({});
    expect(wrap.model.state().stage == STAGE_NT1, "positive immediate goes to NT1 across the wrap");

    // The deciding group leaves the stage IDLE, and the pulses follow in that cycle
    back.step({insn(guard, CFI_BR, true, guard - 0x10, 0xfffffff0), insn(guard - 0x10), insn(guard - 0xc),
               insn(guard - 8), insn(guard - 4), insn(guard)});
    back.step({});
    expect(back.model.state().stage == STAGE_IDLE && back.model.pending().done && back.results.empty(),
           "stage IDLE in the cycle of the done pulse");
    back.step({});
    expect(back.results.size() == 1 && back.results[0].ok && back.results[0].backward &&
               back.results[0].reconv == guard + 4 && back.results[0].size == 0,
           "backward confirmed with R = G + L");
    expect(!verdict().failed, "conv backward: " + verdict().first);

    // The model flags a learner that stays in its stage
    ConvBench stuck;
    stuck.step({}, true, guard);
    ConvCycle conv;
    conv.seen       = stuck.model.state();
    conv.seen.stage = STAGE_IDLE;
    PortCycle ports;
    ports.rst_n = true;
    ports.cycle = 99;
    stuck.model.step(ports, conv);
    expect(verdict().failed && verdict().first.find("lv_stage_q") != std::string::npos, "stage mismatch caught");
    verdict().clear();
}

} // namespace

int main()
{
    test_lfsr();
    test_hashes();
    test_bimodal_ports();
    test_update_stream();
    test_tagged_training();
    test_observed_writes();
    test_loop();
    test_loop_body();
    test_loop_sync();
    test_loop_use();
    test_loop_repair();
    test_loop_invert();
    test_lost_flag();
    test_flop_check();
    test_flush_hold();
    test_crit();
    test_ctl();
    test_thr();
    test_pred();
    test_pred_order();
    test_conv();

    for (const auto& text : failures)
        std::printf("check failed: %s\n", text.c_str());
    std::printf("%u checks, %zu failed\n", checks, failures.size());
    if (failures.empty()) {
        std::printf("PASS tlm_selftest\n");
        return 0;
    }
    std::printf("FAIL tlm_selftest: %s\n", failures.front().c_str());
    return 1;
}
