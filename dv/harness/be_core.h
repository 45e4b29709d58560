// =============================================================================
// be_core.h : internal state of the back-end model
// =============================================================================

#ifndef LV_BE_CORE_H
#define LV_BE_CORE_H

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "be_decode.h"
#include "be_model.h"
#include "mem.h"

namespace lv {

// =============================================================================
// Architectural constants
// =============================================================================

constexpr unsigned PREG_INT_N = 224;
constexpr unsigned PREG_FP_N  = 192;
constexpr unsigned CKPT_N     = 16;
constexpr unsigned GTAG_N     = 16;

// Region limits of the region-marking chapter
constexpr unsigned RGN_UOP_MAX = 48;
constexpr unsigned RGN_BR_MAX  = 8;

constexpr uint64_t CLINT_BASE     = 0x2000000;
constexpr uint64_t CLINT_SIZE     = 0xc0000;
constexpr uint64_t CLINT_MSIP     = 0x2000000;
constexpr uint64_t CLINT_MTIMECMP = 0x2004000;
constexpr uint64_t CLINT_MTIME    = 0x200bff8;

// Spike runs its hart in slices of this many instructions
constexpr unsigned SLICE_INSNS   = 5000;
constexpr unsigned SLICE_RTC     = 50;
constexpr unsigned BOOT_ROM_INSNS = 5;

enum Priv : unsigned { PRIV_U = 0, PRIV_S = 1, PRIV_M = 3 };

enum Cause : uint64_t {
    CAUSE_MISALIGNED_FETCH = 0,
    CAUSE_FETCH_ACCESS     = 1,
    CAUSE_ILLEGAL          = 2,
    CAUSE_BREAKPOINT       = 3,
    CAUSE_MISALIGNED_LOAD  = 4,
    CAUSE_LOAD_ACCESS      = 5,
    CAUSE_MISALIGNED_STORE = 6,
    CAUSE_STORE_ACCESS     = 7,
    CAUSE_ECALL_U          = 8,
    CAUSE_ECALL_S          = 9,
    CAUSE_ECALL_M          = 11,
    CAUSE_FETCH_PAGE_FAULT = 12,
    CAUSE_LOAD_PAGE_FAULT  = 13,
    CAUSE_STORE_PAGE_FAULT = 15
};

constexpr uint64_t INTERRUPT_BIT = 1ull << 63;

// mstatus fields
constexpr uint64_t MSTATUS_SIE  = 1ull << 1;
constexpr uint64_t MSTATUS_MIE  = 1ull << 3;
constexpr uint64_t MSTATUS_SPIE = 1ull << 5;
constexpr uint64_t MSTATUS_MPIE = 1ull << 7;
constexpr uint64_t MSTATUS_SPP  = 1ull << 8;
constexpr uint64_t MSTATUS_MPP  = 3ull << 11;
constexpr uint64_t MSTATUS_FS   = 3ull << 13;
constexpr uint64_t MSTATUS_MPRV = 1ull << 17;
constexpr uint64_t MSTATUS_SUM  = 1ull << 18;
constexpr uint64_t MSTATUS_MXR  = 1ull << 19;
constexpr uint64_t MSTATUS_TVM  = 1ull << 20;
constexpr uint64_t MSTATUS_TW   = 1ull << 21;
constexpr uint64_t MSTATUS_TSR  = 1ull << 22;
constexpr uint64_t MSTATUS_UXL  = 3ull << 32;
constexpr uint64_t MSTATUS_SXL  = 3ull << 34;
constexpr uint64_t MSTATUS_SD   = 1ull << 63;

// Interrupt numbers
constexpr uint64_t MIP_SSIP = 1ull << 1;
constexpr uint64_t MIP_MSIP = 1ull << 3;
constexpr uint64_t MIP_STIP = 1ull << 5;
constexpr uint64_t MIP_MTIP = 1ull << 7;
constexpr uint64_t MIP_SEIP = 1ull << 9;
constexpr uint64_t MIP_MEIP = 1ull << 11;

// =============================================================================
// Architectural state
// =============================================================================

struct Csrs {
    uint64_t mstatus    = 0;
    uint64_t misa       = 0;
    uint64_t medeleg    = 0;
    uint64_t mideleg    = 0;
    uint64_t mie        = 0;
    uint64_t mip        = 0;
    uint64_t mtvec      = 0;
    uint64_t mscratch   = 0;
    uint64_t mepc       = 0;
    uint64_t mcause     = 0;
    uint64_t mtval      = 0;
    uint64_t mcounteren = 0;
    uint64_t menvcfg    = 0;
    uint64_t stvec      = 0;
    uint64_t sscratch   = 0;
    uint64_t sepc       = 0;
    uint64_t scause     = 0;
    uint64_t stval      = 0;
    uint64_t scounteren = 0;
    uint64_t senvcfg    = 0;
    uint64_t satp       = 0;
    uint64_t fflags     = 0;
    uint64_t frm        = 0;
    uint64_t mcycle     = 0;
    uint64_t minstret   = 0;
    uint64_t mcountinhibit = 0;
    uint64_t pmpcfg[2]  = {0, 0};
    uint64_t pmpaddr[16] = {};
    uint64_t tselect    = 0;
};

struct Clint {
    uint64_t mtime    = 0;
    uint64_t mtimecmp = 0;
    bool     msip     = false;
};

// Result of a translation
struct Translation {
    bool     ok    = false;
    uint64_t paddr = 0;
    uint64_t cause = 0;
};

enum class Access { FETCH, LOAD, STORE };

// =============================================================================
// ROB entry
// =============================================================================

struct Uop {
    uint64_t     seq = 0;
    DispatchSlot in;
    Decoded      dec;
    uint64_t     dispatch_cycle = 0;

    enum State { WAITING, DONE } state = WAITING;
    uint64_t earliest_issue = 0;
    uint64_t done_cycle     = 0;
    bool     head_only      = false;

    // Result
    uint64_t value = 0;

    // Exception found at execution
    bool     exc       = false;
    uint64_t exc_cause = 0;
    uint64_t exc_tval  = 0;

    // Control flow
    bool     is_cf           = false;
    bool     taken           = false;
    uint64_t target          = 0;
    bool     resolved        = false;
    uint64_t resolved_cycle  = 0;
    bool     mispredict      = false;
    bool     flushed_younger = false;

    // Memory
    bool     is_load    = false;
    bool     is_store   = false;
    bool     mmio       = false;
    uint64_t vaddr      = 0;
    uint64_t paddr      = 0;
    unsigned size       = 0;
    uint64_t store_data = 0;

    // Floating point
    unsigned fflags = 0;

    // Predicated region: executed as a move or as nothing
    bool false_path = false;
};

// Circular free list of the rename chapter, pointers counted without wrap
struct FreeList {
    std::vector<uint8_t> entry;
    uint64_t             head = 0;
    uint64_t             tail = 0;
};

// One guard tag, from its guard's dispatch until the tag is given again
struct Region {
    bool     guard          = false;
    bool     guard_flushed  = false;
    uint64_t guard_seq      = 0;
    bool     status         = false;
    bool     diverged       = false;
    bool     resolved       = false;
    uint64_t resolved_cycle = 0;
    bool     direction      = false;
    unsigned live           = 0;

    // Marking seen at dispatch
    unsigned    size           = 0;
    unsigned    branches       = 0;
    bool        any_body       = false;
    bool        first_path     = false;
    bool        jumper_seen    = false;
    uint64_t    jumper_target  = 0;
    uint64_t    guard_taken    = 0;
    uint64_t    guard_fall     = 0;
    bool        guard_pred     = false;
    uint64_t    guard_pred_pc  = 0;
    bool        end_seen       = false;
    uint64_t    end_pc         = 0;
    bool        rules_checked  = false;
    bool        end_checked    = false;
    std::string broken;
};

// =============================================================================
// Model implementation
// =============================================================================

struct BackEnd::Impl {
    Impl(Memory& memory, const BackEndConfig& config);

    Memory&       mem;
    BackEndConfig cfg;
    std::mt19937_64 rng;

    // Clock and outputs
    uint64_t      now = 0;
    bool          ready_out = false;
    ResolutionOut resolution_out;
    RetireOut     retire_out;
    RedirectOut   redirect_out;
    DispatchGroup held_group;
    bool          held_valid = false;
    unsigned      burst_left = 0;
    bool          burst_stall = false;

    // Resolution picks and retirement limits, drawn apart from dispatch
    std::mt19937_64 pace_rng;

    // Region-status port
    std::mt19937_64 rgn_rng;
    bool            rgn_ready_out = false;
    unsigned        rgn_burst_left = 0;
    bool            rgn_burst_stall = false;
    bool            rgn_taken = false;
    unsigned        rgn_tag = 0;
    bool            rgn_diverged = false;
    Region          regions[GTAG_N];
    int             marking_tag = -1;

    // Physical registers
    uint64_t prf[2][256]       = {};
    uint64_t ready_at[2][256]  = {};
    bool     in_use[2][256]    = {};
    uint8_t  spec_rat[2][32]   = {};
    uint8_t  commit_rat[2][32] = {};
    bool     fp_reset_value[256] = {};

    // Checkpoints held by unresolved micro-ops
    bool     ckpt_busy[CKPT_N] = {};

    // Free lists as rename must keep them, and their heads at each checkpoint
    FreeList free_list[2];
    uint64_t ckpt_head[CKPT_N][2] = {};

    // Window
    std::deque<Uop> rob;
    uint64_t        next_seq = 0;
    bool            expect_valid = false;
    uint64_t        expect_pc    = 0;
    uint64_t        last_retire_cycle = 0;
    uint64_t        next_commit_pc    = 0;

    // Architectural state
    unsigned priv = PRIV_M;
    Csrs     csr;
    Clint    clint;
    bool     reservation_valid = false;
    uint64_t reservation_addr  = 0;
    RedirectOut fence_fields;

    // Interrupt timing of the reference simulator
    unsigned slice_count      = 0;
    bool     interrupt_window = true;

    // HTIF
    bool        htif_exit   = false;
    bool        finished    = false;
    int         exit_value  = 0;
    std::string console;

    // Records and errors
    std::deque<CommitRecord> commits;
    std::vector<std::string> error_list;
    bool                     any_error = false;
    BackEndStats             stat;

    // be_model.cpp
    void reset(uint64_t entry);
    bool sample_dispatch(const DispatchGroup& group);
    void tick();
    void error(const std::string& text);
    void error_at(const Uop& uop, const char* field, uint64_t expected, uint64_t seen);
    void check_slot(const DispatchSlot& slot, Uop& uop, bool& group_ckpt);
    void issue();
    bool sources_ready(const Uop& uop) const;
    bool older_blocks(size_t index) const;
    void execute(Uop& uop, size_t index);
    unsigned long_load_latency(size_t index) const;
    void retire_and_redirect(bool& redirected);
    void resolve();
    bool resolve_one(size_t index, ResolutionSlot& res);
    unsigned retire_limit();
    void flush_after(size_t index);
    void flush_all();
    void rebuild_rat();
    void send_redirect(uint8_t kind, uint64_t target);
    void retire_one(Uop& uop, unsigned slot);
    bool end_slice();
    bool htif_poll();
    bool interrupt_pending(uint64_t& cause) const;
    void update_ready();
    void free_list_reset();
    void free_list_pop(const Uop& uop, unsigned cls, unsigned preg);
    void free_list_push(const Uop& uop, unsigned cls, unsigned preg);
    bool draw_ready(Backpressure mode, unsigned percent, unsigned length, unsigned hold,
                    std::mt19937_64& source, unsigned& left, bool& stall);
    void take_region_status();
    void region_dispatch(const DispatchSlot& slot, Uop& uop);
    void region_drop(const Uop& uop);
    void region_end(uint64_t pc, bool seen);
    void region_verdict(unsigned tag);
    bool region_hold(const Uop& uop) const;
    bool false_path_of(const Uop& uop) const;
    void execute_false_path(Uop& uop);
    void check_issue(const Uop& uop);
    void region_error(const Uop& uop, const char* text);
    void count_step();
    bool wait_for_interrupt();
    void write_preg(unsigned cls, unsigned preg, uint64_t value, uint64_t ready);

    // be_exec.cpp
    uint64_t operand(const Uop& uop, unsigned index) const;
    void     exec_int(Uop& uop);
    void     exec_branch(Uop& uop);
    void     exec_load(Uop& uop, size_t index);
    void     exec_store(Uop& uop);
    void     exec_fp(Uop& uop);
    bool     complete(Uop& uop, CommitRecord& record, uint8_t& redirect_kind,
                      uint64_t& redirect_target);
    bool     exec_system(Uop& uop, CommitRecord& record, uint8_t& redirect_kind,
                         uint64_t& redirect_target, uint64_t& cause, uint64_t& tval);
    bool     exec_csr(Uop& uop, CommitRecord& record, uint8_t& redirect_kind,
                      uint64_t& redirect_target);
    bool     exec_amo(Uop& uop, CommitRecord& record, uint64_t& cause, uint64_t& tval);
    uint64_t load_forwarded(uint64_t paddr, unsigned size, size_t index) const;
    bool     fp_enabled() const;
    unsigned effective_priv(Access access) const;
    Translation translate(uint64_t vaddr, Access access, unsigned size);
    Translation translate_at(uint64_t vaddr, Access access, unsigned priv_level);
    bool     fetch_raw(uint64_t pc, uint32_t& raw, uint64_t& cause, uint64_t& tval);
    bool     device_read(uint64_t paddr, unsigned size, uint64_t& value);
    bool     device_write(uint64_t paddr, unsigned size, uint64_t value);
    bool     csr_read(unsigned address, uint64_t& value, bool write_intended) const;
    bool     csr_exists(unsigned address) const;
    void     csr_write(unsigned address, uint64_t value, CommitRecord& record);
    void     log_csr(CommitRecord& record, unsigned address, uint64_t value) const;
    void     take_trap(uint64_t cause, uint64_t tval, uint64_t pc, uint64_t& target);
    uint64_t read_mstatus() const;
    void     set_fs_dirty(CommitRecord& record);
    void     update_mip();
};

// be_exec.cpp helpers
const char* csr_name(unsigned address);

} // namespace lv

#endif
