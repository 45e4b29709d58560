// =============================================================================
// l2_model.cpp : AXI4 read slave serving instruction-cache line fills
// =============================================================================

#include "l2_model.h"

#include <cstdio>
#include <cstring>

namespace lv {

namespace {

constexpr uint8_t AXI_OKAY   = 0;
constexpr uint8_t AXI_SLVERR = 2;

std::string hex(uint64_t value)
{
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
}

} // namespace

L2Model::L2Model(const Memory& memory_in, const L2Config& config_in)
    : memory(memory_in), config(config_in), rng(config_in.seed ^ 0x4c324d4f44454cULL)
{
    reset();
}

void L2Model::reset()
{
    for (auto& entry : burst)
        entry = Burst();
    drive        = AxiSlaveOut();
    last_id      = -1;
    ar_fire      = false;
    ar_fire_addr = 0;
    r_fire       = false;
    r_fire_addr  = 0;
}

unsigned L2Model::outstanding() const
{
    unsigned count = 0;
    for (const auto& entry : burst)
        count += entry.busy;
    return count;
}

void L2Model::error(const std::string& text)
{
    if (error_list.size() < 20)
        error_list.push_back("cycle " + std::to_string(now) + ": " + text);
}

bool L2Model::chance(unsigned percent)
{
    if (percent >= 100)
        return true;
    if (percent == 0)
        return false;
    return (rng() % 100) < percent;
}

void L2Model::clock(const AxiMasterOut& master)
{
    ar_fire = false;
    r_fire  = false;

    // Address channel
    if (drive.arready && master.arvalid) {
        const unsigned id = master.arid & (ID_N - 1);
        if (master.arlen != 3)
            error("arlen " + std::to_string(master.arlen) + " on ID " + std::to_string(id) + ", expected 3");
        if (master.arsize != 4)
            error("arsize " + std::to_string(master.arsize) + ", expected 4");
        if (master.arburst != 1)
            error("arburst " + std::to_string(master.arburst) + ", expected INCR");
        if (master.arprot != 4)
            error("arprot " + std::to_string(master.arprot) + ", expected 4");
        if (master.araddr & (LINE_BYTES - 1))
            error("araddr " + hex(master.araddr) + " is not line aligned");

        Burst& entry = burst[id];
        if (entry.busy) {
            error("second burst on ID " + std::to_string(id) + " at " + hex(master.araddr) +
                  " while " + hex(entry.addr) + " is outstanding");
        } else {
            const uint64_t line = master.araddr & ~uint64_t(LINE_BYTES - 1);
            entry.busy  = true;
            entry.addr  = line;
            entry.due   = now + config.latency + (config.jitter ? rng() % (config.jitter + 1) : 0);
            entry.order = accept_count++;
            entry.beat  = 0;
            entry.error = !memory.is_ram(line, LINE_BYTES);
            if (entry.error)
                std::memset(entry.data, 0, LINE_BYTES);
            else
                memory.read_bytes(line, entry.data, LINE_BYTES);
            counters.bursts++;
            counters.errors += entry.error;
        }
        ar_fire      = true;
        ar_fire_addr = master.araddr;
    }

    // Data channel
    bool hold = false;
    if (drive.rvalid) {
        if (master.rready) {
            Burst& entry = burst[drive.rid];
            r_fire      = true;
            r_fire_addr = entry.addr;
            entry.beat++;
            counters.beats++;
            if (entry.beat == BEATS)
                entry.busy = false;
        } else {
            hold = true;
        }
    }

    now++;

    // Next outputs
    drive.arready = chance(config.arready_percent);
    if (hold)
        return;

    drive.rvalid = false;
    drive.rlast  = false;
    drive.rresp  = AXI_OKAY;
    std::memset(drive.rdata, 0, sizeof drive.rdata);
    if (chance(config.rgap_percent))
        return;

    const unsigned id = pick_burst();
    if (id < ID_N)
        load_beat(id);
}

unsigned L2Model::pick_burst()
{
    // Without interleaving a started burst runs to its last beat
    if (!config.interleave && last_id >= 0 && burst[last_id].busy && burst[last_id].beat > 0)
        return burst[last_id].due <= now ? unsigned(last_id) : ID_N;

    unsigned oldest = ID_N;
    for (unsigned id = 0; id < ID_N; id++)
        if (burst[id].busy && (oldest == ID_N || burst[id].order < burst[oldest].order))
            oldest = id;
    if (oldest == ID_N)
        return ID_N;

    if (!config.reorder)
        return burst[oldest].due <= now ? oldest : ID_N;

    unsigned ready[ID_N];
    unsigned count = 0;
    for (unsigned id = 0; id < ID_N; id++)
        if (burst[id].busy && burst[id].due <= now)
            ready[count++] = id;
    if (count == 0)
        return ID_N;

    const unsigned choice = ready[rng() % count];
    if (choice != oldest)
        counters.reordered++;
    return choice;
}

void L2Model::load_beat(unsigned id)
{
    const Burst& entry = burst[id];
    if (last_id >= 0 && unsigned(last_id) != id && burst[last_id].busy && burst[last_id].beat > 0)
        counters.interleaved++;

    drive.rvalid = true;
    drive.rid    = uint8_t(id);
    drive.rresp  = entry.error ? AXI_SLVERR : AXI_OKAY;
    drive.rlast  = entry.beat == BEATS - 1;
    std::memcpy(drive.rdata, entry.data + entry.beat * BEAT_BYTES, BEAT_BYTES);
    last_id = int(id);
}

} // namespace lv
