// =============================================================================
// tlm_thr.cpp : throttle model
// =============================================================================

#include "tlm_thr.h"

#include <algorithm>

namespace lv {
namespace tlm {

namespace {

constexpr unsigned CYC_MAX = (1u << 18) - 1;
constexpr unsigned INV_MAX = 15;

unsigned toward_bad(unsigned state)
{
    switch (state) {
    case THR_NEUTRAL: return THR_LBAD;
    case THR_LGOOD:   return THR_NEUTRAL;
    case THR_LBAD:    return THR_BAD;
    default:          return state;
    }
}

unsigned toward_good(unsigned state)
{
    switch (state) {
    case THR_NEUTRAL: return THR_LGOOD;
    case THR_LGOOD:   return THR_GOOD;
    case THR_LBAD:    return THR_NEUTRAL;
    default:          return state;
    }
}

bool allowed(unsigned state, unsigned phase)
{
    return phase ? state != THR_BAD : state == THR_GOOD;
}

} // namespace

void ThrModel::configure()
{
    enable();
    reset();
}

void ThrModel::reset()
{
    now_       = ThrState();
    moves_     = 0;
    new_q_     = false;
    inv_q_     = false;
}

void ThrModel::step(const PortCycle& ports, const CtlFields& ctl, const ThrCycle& thr)
{
    if (!enabled())
        return;
    if (!ports.rst_n) {
        reset();
        return;
    }
    const uint64_t cycle = ports.cycle;
    compare(cycle, thr);

    if (thr.ctl_epoch != ctl.epoch_len)
        mismatch(cycle, "control field", "lv_ctl_epoch_len", ctl.epoch_len, thr.ctl_epoch);
    if (thr.ctl_shift != ctl.thr_shift)
        mismatch(cycle, "control field", "lv_ctl_thr_shift", ctl.thr_shift, thr.ctl_shift);
    if (thr.ctl_period != ctl.thr_period)
        mismatch(cycle, "control field", "lv_ctl_thr_period", ctl.thr_period, thr.ctl_period);

    ThrState next = now_;

    // Epoch length in true-path micro-ops, counted one cycle late
    const unsigned length = 4096u << now_.code;
    const unsigned inst   = now_.inst + now_.ret;
    const bool     end    = inst >= length;
    if (thr.end != end)
        mismatch(cycle, "epoch", "lv_thr_end", end, thr.end, "count " + std::to_string(inst));

    // Cycle counter behind the prescaler
    const unsigned wrap = (1u << now_.code) - 1;
    const unsigned pre  = (now_.pre + 1) & wrap;
    unsigned       cyc  = now_.cyc;
    if (pre == 0)
        cyc = std::min(cyc + 1, CYC_MAX);

    next.go = false;
    if (end) {
        if (now_.phase)
            next.on = cyc;
        else
            next.off = cyc;
        next.go    = now_.phase != 0;
        next.phase = now_.phase ^ 1;
        next.inst  = 0;
        next.pre   = 0;
        next.cyc   = 0;
        count("epochs");
    } else {
        next.inst = inst;
        next.pre  = pre;
        next.cyc  = cyc;
    }

    // The code follows the field until the first micro-op of the epoch counts
    if (end || now_.inst == 0)
        next.code = std::min(ctl.epoch_len, 4u);
    next.margin = now_.off >> std::max(ctl.thr_shift, 1u);

    next.ret = 0;
    for (const RetSlot& slot : ports.ret)
        next.ret += slot.valid && !slot.false_path;

    // Verdict in E + 1, applied at the end of E + 2
    next.cmp   = now_.go;
    next.bad   = false;
    next.good  = false;
    next.reset = false;
    if (now_.go) {
        const unsigned on     = now_.on;
        const unsigned off    = now_.off;
        const unsigned margin = now_.margin;
        const unsigned pairs  = now_.pairs + 1;
        if (pairs >= (1u << std::max(ctl.thr_period, 1u))) {
            next.reset = true;
            next.pairs = 0;
        } else {
            next.pairs = pairs;
            if (on == CYC_MAX && off != CYC_MAX)
                next.bad = true;
            else if (on == CYC_MAX && off == CYC_MAX)
                ;
            else if (on > off + margin)
                next.bad = true;
            else if (on < off - margin)
                next.good = true;
        }
    }

    unsigned moved = 0;
    for (unsigned entry = 0; entry < PRED_N; entry++) {
        unsigned state = now_.state[entry];
        unsigned inv   = now_.inv[entry];
        if (now_.cmp) {
            if (now_.reset)
                state = THR_NEUTRAL;
            else if (inv == INV_MAX && now_.bad)
                state = toward_bad(state);
            else if (inv == INV_MAX && now_.good)
                state = toward_good(state);
            inv = 0;
        }
        if (inv_q_ && inv_entry_ == entry)
            inv = std::min(inv + 1, INV_MAX);
        const bool renewed = new_q_ && new_entry_ == entry;
        moved += now_.cmp && !now_.reset && !renewed && state != now_.state[entry];
        if (renewed) {
            state = THR_NEUTRAL;
            inv   = 0;
        }
        next.state[entry] = state;
        next.inv[entry]   = inv;
    }
    if (now_.cmp)
        count("updates checked");

    // lv_thr_moves leaves in E + 3
    if (thr.moves != moves_)
        mismatch(cycle, "pair update", "lv_thr_moves", moves_, thr.moves);
    moves_ = moved;

    new_q_     = thr.new_valid;
    new_entry_ = thr.new_entry;
    inv_q_     = thr.inv_valid;
    inv_entry_ = thr.inv_entry;
    if (thr.inv_valid)
        count("involvements");
    now_ = next;
}

void ThrModel::compare(uint64_t cycle, const ThrCycle& thr)
{
    const ThrState& seen = thr.seen;
    for (unsigned entry = 0; entry < PRED_N; entry++) {
        const std::string name = "entry " + std::to_string(entry);
        if (seen.state[entry] != now_.state[entry])
            mismatch(cycle, name, "state", now_.state[entry], seen.state[entry]);
        if (seen.inv[entry] != now_.inv[entry])
            mismatch(cycle, name, "involvement", now_.inv[entry], seen.inv[entry]);
        const bool allow = (thr.allow >> entry) & 1;
        if (allow != allowed(now_.state[entry], now_.phase))
            mismatch(cycle, name, "lv_thr_allow", allowed(now_.state[entry], now_.phase), allow);
    }
    const struct {
        const char* name;
        unsigned    want;
        unsigned    seen;
    } fields[] = {
        {"lv_thr_phase_q", now_.phase, seen.phase}, {"lv_thr_code_q", now_.code, seen.code},
        {"lv_thr_inst_q", now_.inst, seen.inst},    {"lv_thr_pre_q", now_.pre, seen.pre},
        {"lv_thr_ret_q", now_.ret, seen.ret},       {"lv_thr_cyc_q", now_.cyc, seen.cyc},
        {"lv_thr_off_q", now_.off, seen.off},       {"lv_thr_on_q", now_.on, seen.on},
        {"lv_thr_margin_q", now_.margin, seen.margin},
        {"lv_thr_go_q", now_.go, seen.go},          {"lv_thr_pairs_q", now_.pairs, seen.pairs},
        {"lv_thr_cmp_q", now_.cmp, seen.cmp},       {"lv_thr_bad_q", now_.bad, seen.bad},
        {"lv_thr_good_q", now_.good, seen.good},    {"lv_thr_reset_q", now_.reset, seen.reset},
    };
    for (const auto& item : fields)
        if (item.want != item.seen)
            mismatch(cycle, "epoch state", item.name, item.want, item.seen);
}

} // namespace tlm
} // namespace lv
