// =============================================================================
// be_exec.cpp : instruction semantics, CSRs, traps and translation
// =============================================================================

#include "be_core.h"
#include "be_fp.h"

#include <algorithm>
#include <cstdio>

namespace lv {

namespace {

int64_t sext32(uint64_t value) { return int64_t(int32_t(uint32_t(value))); }

uint64_t imm64(const Decoded& dec) { return uint64_t(int64_t(int32_t(dec.imm))); }

uint64_t extend(uint64_t value, unsigned size, bool is_signed)
{
    if (size >= 8)
        return value;
    unsigned shift = 64 - 8 * size;
    value <<= shift;
    return is_signed ? uint64_t(int64_t(value) >> shift) : value >> shift;
}

uint64_t mask_bytes(unsigned size) { return size >= 8 ? ~0ull : (1ull << (8 * size)) - 1; }

uint64_t mulh_signed(int64_t a, int64_t b)
{
    return uint64_t((__int128(a) * __int128(b)) >> 64);
}

uint64_t mulh_unsigned(uint64_t a, uint64_t b)
{
    return uint64_t((static_cast<unsigned __int128>(a) * b) >> 64);
}

uint64_t mulh_mixed(int64_t a, uint64_t b)
{
    return uint64_t((__int128(a) * __int128(static_cast<unsigned __int128>(b))) >> 64);
}

unsigned length(const Uop& uop) { return uop.in.rvc ? 2 : 4; }

uint64_t record_key(const RegWrite& reg)
{
    unsigned type = reg.kind == 'x' ? 0 : reg.kind == 'f' ? 1 : 4;
    return uint64_t(reg.index) << 4 | type;
}

} // namespace

// =============================================================================
// Operands and integer units
// =============================================================================

uint64_t BackEnd::Impl::operand(const Uop& uop, unsigned index) const
{
    if (!uop.in.src_valid[index])
        return 0;
    return prf[uop.in.src_class[index]][uop.in.src_preg[index]];
}

void BackEnd::Impl::exec_int(Uop& uop)
{
    const Decoded& dec = uop.dec;
    uint64_t a = operand(uop, 0);
    uint64_t b = dec.use_imm == 1 ? imm64(dec) : operand(uop, 1);
    uint64_t r = 0;

    if (dec.fu == FU_ALU) {
        switch (dec.op) {
        case OP_ADD:   r = a + b; break;
        case OP_SUB:   r = a - b; break;
        case OP_SLL:   r = a << (b & 63); break;
        case OP_SLT:   r = int64_t(a) < int64_t(b); break;
        case OP_SLTU:  r = a < b; break;
        case OP_XOR:   r = a ^ b; break;
        case OP_SRL:   r = a >> (b & 63); break;
        case OP_SRA:   r = uint64_t(int64_t(a) >> (b & 63)); break;
        case OP_OR:    r = a | b; break;
        case OP_AND:   r = a & b; break;
        case OP_LUI:   r = imm64(dec); break;
        case OP_AUIPC: r = uop.in.pc + imm64(dec); break;
        case OP_ADDW:  r = uint64_t(sext32(a + b)); break;
        case OP_SUBW:  r = uint64_t(sext32(a - b)); break;
        case OP_SLLW:  r = uint64_t(sext32(uint32_t(a) << (b & 31))); break;
        case OP_SRLW:  r = uint64_t(sext32(uint32_t(a) >> (b & 31))); break;
        case OP_SRAW:  r = uint64_t(int64_t(int32_t(uint32_t(a)) >> (b & 31))); break;
        }
    } else if (dec.fu == FU_MUL) {
        switch (dec.op) {
        case OP_MUL:    r = a * b; break;
        case OP_MULH:   r = mulh_signed(int64_t(a), int64_t(b)); break;
        case OP_MULHSU: r = mulh_mixed(int64_t(a), b); break;
        case OP_MULHU:  r = mulh_unsigned(a, b); break;
        case OP_MULW:   r = uint64_t(sext32(a * b)); break;
        }
    } else if (dec.fu == FU_DIV) {
        int64_t  sa = int64_t(a), sb = int64_t(b);
        int32_t  wa = int32_t(uint32_t(a)), wb = int32_t(uint32_t(b));
        uint32_t ua = uint32_t(a), ub = uint32_t(b);
        switch (dec.op) {
        case OP_DIV:
            r = b == 0 ? ~0ull : (sa == INT64_MIN && sb == -1) ? a : uint64_t(sa / sb);
            break;
        case OP_DIVU: r = b == 0 ? ~0ull : a / b; break;
        case OP_REM:
            r = b == 0 ? a : (sa == INT64_MIN && sb == -1) ? 0 : uint64_t(sa % sb);
            break;
        case OP_REMU: r = b == 0 ? a : a % b; break;
        case OP_DIVW:
            r = wb == 0 ? ~0ull
                        : (wa == INT32_MIN && wb == -1) ? uint64_t(int64_t(wa))
                                                        : uint64_t(int64_t(wa / wb));
            break;
        case OP_DIVUW: r = ub == 0 ? ~0ull : uint64_t(sext32(ua / ub)); break;
        case OP_REMW:
            r = wb == 0 ? uint64_t(int64_t(wa))
                        : (wa == INT32_MIN && wb == -1) ? 0 : uint64_t(int64_t(wa % wb));
            break;
        case OP_REMUW: r = ub == 0 ? uint64_t(sext32(ua)) : uint64_t(sext32(ua % ub)); break;
        }
    }
    uop.value = r;
}

void BackEnd::Impl::exec_branch(Uop& uop)
{
    const Decoded& dec = uop.dec;
    uint64_t a    = operand(uop, 0);
    uint64_t b    = operand(uop, 1);
    uint64_t fall = uop.in.pc + length(uop);

    switch (dec.op) {
    case OP_JAL:  uop.taken = true; uop.target = uop.in.pc + imm64(dec);    break;
    case OP_JALR: uop.taken = true; uop.target = (a + imm64(dec)) & ~1ull; break;
    case OP_BEQ:  uop.taken = a == b; break;
    case OP_BNE:  uop.taken = a != b; break;
    case OP_BLT:  uop.taken = int64_t(a) < int64_t(b); break;
    case OP_BGE:  uop.taken = int64_t(a) >= int64_t(b); break;
    case OP_BLTU: uop.taken = a < b; break;
    case OP_BGEU: uop.taken = a >= b; break;
    }
    if (dec.op != OP_JAL && dec.op != OP_JALR)
        uop.target = uop.in.pc + imm64(dec);
    uop.value = fall;

    // A jumper was fetched towards the other path, so only its direction counts
    uop.mispredict = uop.taken != uop.in.pred_taken ||
                     (uop.taken && uop.target != uop.in.pred_target && uop.in.role != ROLE_JUMPER);
    if (uop.mispredict && !uop.in.ckpt_valid)
        error_at(uop, "predicted next pc of a jump without checkpoint",
                 uop.taken ? uop.target : fall,
                 uop.in.pred_taken ? uop.in.pred_target : fall);
}

// =============================================================================
// Loads and stores
// =============================================================================

uint64_t BackEnd::Impl::load_forwarded(uint64_t paddr, unsigned size, size_t index) const
{
    uint8_t bytes[8] = {};
    mem.read_bytes(paddr, bytes, size);

    // Older stores in program order, the youngest last
    for (size_t i = 0; i < index; i++) {
        const Uop& older = rob[i];
        if (!older.is_store || older.state == Uop::WAITING || older.exc || older.mmio ||
            older.false_path)
            continue;
        for (unsigned byte = 0; byte < older.size; byte++) {
            uint64_t addr = older.paddr + byte;
            if (addr >= paddr && addr < paddr + size)
                bytes[addr - paddr] = uint8_t(older.store_data >> (8 * byte));
        }
    }

    uint64_t value = 0;
    for (unsigned i = 0; i < size; i++)
        value |= uint64_t(bytes[i]) << (8 * i);
    return value;
}

void BackEnd::Impl::exec_load(Uop& uop, size_t index)
{
    const Decoded& dec = uop.dec;
    bool fp_load = dec.op == OP_FLW || dec.op == OP_FLD;

    uop.vaddr = operand(uop, 0) + imm64(dec);
    uop.size  = dec.mem_size;

    if (fp_load && !fp_enabled()) {
        uop.exc = true;
        uop.exc_cause = CAUSE_ILLEGAL;
        return;
    }
    if (uop.vaddr & (uop.size - 1)) {
        uop.exc = true;
        uop.exc_cause = CAUSE_MISALIGNED_LOAD;
        uop.exc_tval  = uop.vaddr;
        return;
    }
    Translation t = translate(uop.vaddr, Access::LOAD, uop.size);
    if (!t.ok) {
        uop.exc = true;
        uop.exc_cause = t.cause;
        uop.exc_tval  = uop.vaddr;
        return;
    }
    uop.paddr = t.paddr;

    if (mem.is_ram(uop.paddr, uop.size)) {
        uint64_t raw = load_forwarded(uop.paddr, uop.size, index);
        if (dec.op == OP_FLW)
            uop.value = fp_box32(uint32_t(raw));
        else if (dec.op == OP_FLD)
            uop.value = raw;
        else
            uop.value = extend(raw, uop.size, dec.mem_signed);
    } else if (uop.paddr - CLINT_BASE < CLINT_SIZE) {
        uop.mmio      = true;
        uop.head_only = true;
    } else {
        uop.exc = true;
        uop.exc_cause = CAUSE_LOAD_ACCESS;
        uop.exc_tval  = uop.vaddr;
    }
}

void BackEnd::Impl::exec_store(Uop& uop)
{
    const Decoded& dec = uop.dec;
    bool fp_store = dec.op == OP_FSW || dec.op == OP_FSD;

    uop.vaddr      = operand(uop, 0) + imm64(dec);
    uop.size       = dec.mem_size;
    uop.store_data = operand(uop, 1) & mask_bytes(uop.size);

    if (fp_store && !fp_enabled()) {
        uop.exc = true;
        uop.exc_cause = CAUSE_ILLEGAL;
        return;
    }
    if (uop.vaddr & (uop.size - 1)) {
        uop.exc = true;
        uop.exc_cause = CAUSE_MISALIGNED_STORE;
        uop.exc_tval  = uop.vaddr;
        return;
    }
    Translation t = translate(uop.vaddr, Access::STORE, uop.size);
    if (!t.ok) {
        uop.exc = true;
        uop.exc_cause = t.cause;
        uop.exc_tval  = uop.vaddr;
        return;
    }
    uop.paddr = t.paddr;

    if (mem.is_ram(uop.paddr, uop.size))
        return;
    if (uop.paddr - CLINT_BASE < CLINT_SIZE) {
        uop.mmio = true;
        return;
    }
    uop.exc = true;
    uop.exc_cause = CAUSE_STORE_ACCESS;
    uop.exc_tval  = uop.vaddr;
}

// =============================================================================
// Floating point
// =============================================================================

bool BackEnd::Impl::fp_enabled() const { return (csr.mstatus & MSTATUS_FS) != 0; }

void BackEnd::Impl::exec_fp(Uop& uop)
{
    const Decoded& dec = uop.dec;
    if (!fp_enabled()) {
        uop.exc = true;
        uop.exc_cause = CAUSE_ILLEGAL;
        return;
    }

    // The reference simulator keeps 128-bit FP registers whose reset value is
    // not NaN-boxed, so every unwritten register reads as NaN except by a raw
    // move or store.
    uint64_t source[3];
    for (unsigned i = 0; i < 3; i++) {
        source[i] = operand(uop, i);
        if (uop.in.src_valid[i] && uop.in.src_class[i] && fp_reset_value[uop.in.src_preg[i]] &&
            dec.op != OP_FMV_X_F)
            source[i] = dec.fp_double ? 0x7ff8000000000000ull : 0;
    }

    unsigned rm  = dec.rm == 7 ? unsigned(csr.frm) : dec.rm;
    unsigned rs2 = (dec.insn >> 20) & 31;
    FpResult r   = fp_execute(dec.op, dec.fp_double, rm, rs2, source[0], source[1], source[2]);
    if (r.illegal) {
        uop.exc = true;
        uop.exc_cause = CAUSE_ILLEGAL;
        return;
    }
    uop.value  = r.value;
    uop.fflags = r.flags;
}

void BackEnd::Impl::set_fs_dirty(CommitRecord& record)
{
    if ((csr.mstatus & MSTATUS_FS) == MSTATUS_FS)
        return;
    csr.mstatus |= MSTATUS_FS;
    log_csr(record, 0x300, read_mstatus());
}

// =============================================================================
// Translation
// =============================================================================

unsigned BackEnd::Impl::effective_priv(Access access) const
{
    if (access != Access::FETCH && (csr.mstatus & MSTATUS_MPRV))
        return unsigned((csr.mstatus & MSTATUS_MPP) >> 11);
    return priv;
}

Translation BackEnd::Impl::translate(uint64_t vaddr, Access access, unsigned)
{
    return translate_at(vaddr, access, effective_priv(access));
}

Translation BackEnd::Impl::translate_at(uint64_t vaddr, Access access, unsigned level_priv)
{
    Translation t;
    uint64_t page_fault   = access == Access::FETCH ? CAUSE_FETCH_PAGE_FAULT
                          : access == Access::LOAD  ? CAUSE_LOAD_PAGE_FAULT
                                                    : CAUSE_STORE_PAGE_FAULT;
    uint64_t access_fault = access == Access::FETCH ? CAUSE_FETCH_ACCESS
                          : access == Access::LOAD  ? CAUSE_LOAD_ACCESS
                                                    : CAUSE_STORE_ACCESS;
    unsigned mode = unsigned(csr.satp >> 60);

    if (level_priv == PRIV_M || mode == 0) {
        t.ok    = true;
        t.paddr = vaddr;
        return t;
    }

    unsigned levels  = mode - 5;
    unsigned va_bits = 12 + 9 * levels;
    if (uint64_t(int64_t(vaddr << (64 - va_bits)) >> (64 - va_bits)) != vaddr) {
        t.cause = page_fault;
        return t;
    }

    uint64_t base = (csr.satp & ((1ull << 44) - 1)) << 12;
    for (int level = int(levels) - 1; level >= 0; level--) {
        uint64_t vpn      = (vaddr >> (12 + 9 * level)) & 0x1ff;
        uint64_t pte_addr = base + vpn * 8;
        if (!mem.is_ram(pte_addr, 8)) {
            t.cause = access_fault;
            return t;
        }
        uint64_t pte = mem.read(pte_addr, 8);
        uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
        bool v = pte & 1, r = pte & 2, w = pte & 4, x = pte & 8, u = pte & 16;
        bool a = pte & 64, d = pte & 128;

        if ((pte >> 54) != 0 || !v || (!r && w)) {
            t.cause = page_fault;
            return t;
        }
        if (!r && !x) {
            if (level == 0 || (pte & (16 | 64 | 128))) {
                t.cause = page_fault;
                return t;
            }
            base = ppn << 12;
            continue;
        }

        // Leaf permissions
        bool allowed;
        if (level_priv == PRIV_U)
            allowed = u;
        else
            allowed = !u || (access != Access::FETCH && (csr.mstatus & MSTATUS_SUM));
        if (access == Access::FETCH)
            allowed = allowed && x;
        else if (access == Access::LOAD)
            allowed = allowed && (r || ((csr.mstatus & MSTATUS_MXR) && x));
        else
            allowed = allowed && w;

        uint64_t low_mask = (1ull << (9 * level)) - 1;
        if (!allowed || (ppn & low_mask) || !a || (access == Access::STORE && !d)) {
            t.cause = page_fault;
            return t;
        }

        uint64_t page = (ppn & ~low_mask) | ((vaddr >> 12) & low_mask);
        t.ok    = true;
        t.paddr = page << 12 | (vaddr & 0xfff);
        return t;
    }
    t.cause = page_fault;
    return t;
}

bool BackEnd::Impl::fetch_raw(uint64_t pc, uint32_t& raw, uint64_t& cause, uint64_t& tval)
{
    uint16_t halves[2] = {0, 0};
    for (unsigned half = 0; half < 2; half++) {
        uint64_t addr = pc + 2 * half;
        Translation t = translate_at(addr, Access::FETCH, priv);
        if (t.ok && !mem.is_ram(t.paddr, 2)) {
            t.ok    = false;
            t.cause = CAUSE_FETCH_ACCESS;
        }
        if (!t.ok) {
            cause = t.cause;
            tval  = addr;
            return false;
        }
        halves[half] = uint16_t(mem.read(t.paddr, 2));
        if (half == 0 && (halves[0] & 3) != 3) {
            raw = halves[0];
            return true;
        }
    }
    raw = uint32_t(halves[0]) | uint32_t(halves[1]) << 16;
    return true;
}

// =============================================================================
// CLINT
// =============================================================================

void BackEnd::Impl::update_mip()
{
    csr.mip &= ~(MIP_MSIP | MIP_MTIP);
    if (clint.msip)
        csr.mip |= MIP_MSIP;
    if (clint.mtime >= clint.mtimecmp)
        csr.mip |= MIP_MTIP;
}

// Byte image of the CLINT as Spike decodes it: one hart, other words zero
bool BackEnd::Impl::device_read(uint64_t paddr, unsigned size, uint64_t& value)
{
    if (paddr - CLINT_BASE >= CLINT_SIZE || paddr - CLINT_BASE + size > CLINT_SIZE)
        return false;
    value = 0;
    for (unsigned byte = 0; byte < size; byte++) {
        uint64_t offset = paddr - CLINT_BASE + byte;
        uint64_t data   = 0;
        if (offset < 4)
            data = offset == 0 ? uint64_t(clint.msip) : 0;
        else if (offset >= CLINT_MTIMECMP - CLINT_BASE && offset < CLINT_MTIMECMP - CLINT_BASE + 8)
            data = clint.mtimecmp >> (8 * (offset - (CLINT_MTIMECMP - CLINT_BASE))) & 0xff;
        else if (offset >= CLINT_MTIME - CLINT_BASE && offset < CLINT_MTIME - CLINT_BASE + 8)
            data = clint.mtime >> (8 * (offset - (CLINT_MTIME - CLINT_BASE))) & 0xff;
        value |= data << (8 * byte);
    }
    return true;
}

bool BackEnd::Impl::device_write(uint64_t paddr, unsigned size, uint64_t value)
{
    if (paddr - CLINT_BASE >= CLINT_SIZE || paddr - CLINT_BASE + size > CLINT_SIZE)
        return false;
    uint64_t offset = paddr - CLINT_BASE;

    // msip takes whole-word writes at its own address only
    if (offset == 0)
        clint.msip = value & 1;

    for (unsigned byte = 0; byte < size; byte++) {
        uint64_t at   = offset + byte;
        uint64_t data = value >> (8 * byte) & 0xff;
        if (at >= CLINT_MTIMECMP - CLINT_BASE && at < CLINT_MTIMECMP - CLINT_BASE + 8) {
            unsigned shift = unsigned(8 * (at - (CLINT_MTIMECMP - CLINT_BASE)));
            clint.mtimecmp = (clint.mtimecmp & ~(0xffull << shift)) | data << shift;
        } else if (at >= CLINT_MTIME - CLINT_BASE && at < CLINT_MTIME - CLINT_BASE + 8) {
            unsigned shift = unsigned(8 * (at - (CLINT_MTIME - CLINT_BASE)));
            clint.mtime = (clint.mtime & ~(0xffull << shift)) | data << shift;
        }
    }
    update_mip();
    return true;
}

// =============================================================================
// Traps
// =============================================================================

void BackEnd::Impl::take_trap(uint64_t cause, uint64_t tval, uint64_t pc, uint64_t& target)
{
    bool     interrupt = cause >> 63;
    unsigned code      = unsigned(cause & 63);
    uint64_t delegated = interrupt ? csr.mideleg : csr.medeleg;

    if (priv <= PRIV_S && (delegated >> code & 1)) {
        csr.sepc   = pc;
        csr.scause = cause;
        csr.stval  = tval;
        uint64_t s = csr.mstatus;
        s = (s & ~MSTATUS_SPP) | (priv == PRIV_S ? MSTATUS_SPP : 0);
        s = (s & ~MSTATUS_SPIE) | ((s & MSTATUS_SIE) ? MSTATUS_SPIE : 0);
        s &= ~MSTATUS_SIE;
        csr.mstatus = s;
        priv   = PRIV_S;
        target = (csr.stvec & ~3ull) + ((csr.stvec & 1) && interrupt ? 4ull * code : 0);
    } else {
        csr.mepc   = pc;
        csr.mcause = cause;
        csr.mtval  = tval;
        uint64_t s = csr.mstatus;
        s = (s & ~MSTATUS_MPP) | (uint64_t(priv) << 11);
        s = (s & ~MSTATUS_MPIE) | ((s & MSTATUS_MIE) ? MSTATUS_MPIE : 0);
        s &= ~MSTATUS_MIE;
        csr.mstatus = s;
        priv   = PRIV_M;
        target = (csr.mtvec & ~3ull) + ((csr.mtvec & 1) && interrupt ? 4ull * code : 0);
    }
}

// =============================================================================
// Completion at the head of the window
// =============================================================================

// Checks the fetch, runs head-only work and applies every architectural
// effect. Returns false when the micro-op traps, with the handler in target.
bool BackEnd::Impl::complete(Uop& uop, CommitRecord& record, uint8_t& kind, uint64_t& target)
{
    const Decoded& dec = uop.dec;
    record.priv = uint8_t(priv);
    record.pc   = uop.in.pc;
    record.rvc  = uop.in.rvc;

    // Fetch as the model sees it
    uint32_t raw = 0;
    uint64_t fetch_cause = 0, fetch_tval = 0;
    bool fetched = fetch_raw(uop.in.pc, raw, fetch_cause, fetch_tval);

    if (uop.in.flt == FLT_IAF || uop.in.flt == FLT_IPF) {
        uint64_t cause = uop.in.flt == FLT_IAF ? CAUSE_FETCH_ACCESS : CAUSE_FETCH_PAGE_FAULT;
        if (fetched)
            error_at(uop, "flt (the model fetches this instruction)", FLT_NONE, uop.in.flt);
        else if (fetch_cause != cause)
            error_at(uop, "flt cause", fetch_cause, cause);
        else if (fetch_tval != uop.in.tval)
            error_at(uop, "tval of the fetch fault", fetch_tval, uop.in.tval);
        take_trap(cause, uop.in.tval, uop.in.pc, target);
        return false;
    }
    if (!fetched) {
        error_at(uop, "fetch fault cause (none delivered)", fetch_cause, 0);
        take_trap(fetch_cause, fetch_tval, uop.in.pc, target);
        return false;
    }

    bool     rvc      = (raw & 3) != 3;
    uint32_t expanded = rvc ? expand_rvc(uint16_t(raw)) : raw;
    record.insn = raw;
    if (rvc != uop.in.rvc)
        error_at(uop, "rvc", rvc, uop.in.rvc);

    if (uop.in.flt == FLT_ILL) {
        bool legal = expanded != 0 && decode(expanded).legal && !decode(expanded).reserved_rm;
        if (legal)
            error_at(uop, "flt of a legal instruction", FLT_NONE, FLT_ILL);
        if (uop.in.tval != raw)
            error_at(uop, "tval of an illegal instruction", raw, uop.in.tval);
        take_trap(CAUSE_ILLEGAL, raw, uop.in.pc, target);
        return false;
    }
    if (expanded != uop.in.insn)
        error_at(uop, rvc ? "insn (expansion of the compressed word)" : "insn (memory)",
                 expanded, uop.in.insn);

    // Exceptions found at execution
    uint64_t cause = 0, tval = 0;
    bool     trap  = false;
    if (uop.exc) {
        trap  = true;
        cause = uop.exc_cause;
        tval  = cause == CAUSE_ILLEGAL ? raw : uop.exc_tval;
    } else if (dec.fu == FU_CSR) {
        if (!exec_csr(uop, record, kind, target)) {
            trap  = true;
            cause = CAUSE_ILLEGAL;
            tval  = raw;
        }
    } else if (dec.fu == FU_SYS) {
        trap = !exec_system(uop, record, kind, target, cause, tval);
        if (trap && cause == CAUSE_ILLEGAL)
            tval = raw;
    } else if (dec.fu == FU_AMO) {
        trap = !exec_amo(uop, record, cause, tval);
    } else if (uop.is_load && uop.mmio) {
        uint64_t value = 0;
        if (!device_read(uop.paddr, uop.size, value)) {
            trap  = true;
            cause = CAUSE_LOAD_ACCESS;
            tval  = uop.vaddr;
        } else {
            uop.value = extend(value, uop.size, dec.mem_signed);
            record.mems.push_back({uop.vaddr, 0, uop.size, false});
        }
    } else if (uop.is_load) {
        record.mems.push_back({uop.vaddr, 0, uop.size, false});
    } else if (uop.is_store) {
        if (uop.mmio) {
            if (!device_write(uop.paddr, uop.size, uop.store_data)) {
                trap  = true;
                cause = CAUSE_STORE_ACCESS;
                tval  = uop.vaddr;
            }
        } else {
            mem.write(uop.paddr, uop.store_data, uop.size);
            if (cfg.htif_immediate && cfg.tohost && uop.paddr == cfg.tohost)
                htif_poll();
        }
        if (!trap)
            record.mems.push_back({uop.vaddr, uop.store_data, uop.size, true});
    }

    if (trap) {
        take_trap(cause, tval, uop.in.pc, target);
        kind = 0xff;
        return false;
    }

    // Head-only results reach their consumers now
    if (uop.head_only) {
        uop.state      = Uop::DONE;
        uop.done_cycle = now;
        if (uop.in.dst_valid)
            write_preg(uop.in.dst_class, uop.in.dst_preg, uop.value, now + 1);
    }

    // Floating-point state
    if (uop.fflags) {
        csr.fflags |= uop.fflags;
        log_csr(record, 0x001, csr.fflags);
    }
    if (uop.fflags || (uop.in.dst_valid && uop.in.dst_class))
        set_fs_dirty(record);

    if (uop.in.dst_valid) {
        RegWrite reg;
        reg.kind  = uop.in.dst_class ? 'f' : 'x';
        reg.index = uop.in.dst_lreg;
        reg.value = prf[uop.in.dst_class][uop.in.dst_preg];
        record.regs.push_back(reg);
    }
    std::stable_sort(record.regs.begin(), record.regs.end(),
                     [](const RegWrite& a, const RegWrite& b) {
                         return record_key(a) < record_key(b);
                     });
    return true;
}

// =============================================================================
// System instructions
// =============================================================================

bool BackEnd::Impl::exec_system(Uop& uop, CommitRecord& record, uint8_t& kind, uint64_t& target,
                                uint64_t& cause, uint64_t& tval)
{
    uint64_t next = uop.in.pc + length(uop);
    uint64_t s    = csr.mstatus;
    cause = CAUSE_ILLEGAL;
    tval  = 0;

    switch (uop.dec.op) {
    case OP_ECALL:
        cause = priv == PRIV_U ? CAUSE_ECALL_U : priv == PRIV_S ? CAUSE_ECALL_S : CAUSE_ECALL_M;
        return false;

    case OP_EBREAK:
        cause = CAUSE_BREAKPOINT;
        tval  = uop.in.pc;
        return false;

    case OP_MRET: {
        if (priv != PRIV_M)
            return false;
        unsigned previous = unsigned((s & MSTATUS_MPP) >> 11);
        s = (s & ~MSTATUS_MIE) | ((s & MSTATUS_MPIE) ? MSTATUS_MIE : 0);
        s |= MSTATUS_MPIE;
        s &= ~MSTATUS_MPP;
        if (previous != PRIV_M)
            s &= ~MSTATUS_MPRV;
        csr.mstatus = s;
        priv   = previous;
        kind   = BRK_XRET;
        target = csr.mepc;
        log_csr(record, 0x300, read_mstatus());
        return true;
    }

    case OP_SRET: {
        if (priv < PRIV_S || (priv == PRIV_S && (s & MSTATUS_TSR)))
            return false;
        unsigned previous = (s & MSTATUS_SPP) ? PRIV_S : PRIV_U;
        s = (s & ~MSTATUS_SIE) | ((s & MSTATUS_SPIE) ? MSTATUS_SIE : 0);
        s |= MSTATUS_SPIE;
        s &= ~MSTATUS_SPP;
        s &= ~MSTATUS_MPRV;
        csr.mstatus = s;
        priv   = previous;
        kind   = BRK_XRET;
        target = csr.sepc;
        log_csr(record, 0x300, read_mstatus());
        return true;
    }

    case OP_WFI:
        if (priv == PRIV_U || (priv == PRIV_S && (s & MSTATUS_TW)))
            return false;
        return true;

    case OP_SFENCE_VMA:
        if (priv == PRIV_U || (priv == PRIV_S && (s & MSTATUS_TVM)))
            return false;
        fence_fields                = RedirectOut();
        fence_fields.sf_vaddr_valid = uop.dec.src[0].lreg != 0;
        fence_fields.sf_vaddr       = operand(uop, 0);
        fence_fields.sf_asid_valid  = uop.dec.src[1].lreg != 0;
        fence_fields.sf_asid        = uint16_t(operand(uop, 1));
        kind   = BRK_SFENCE;
        target = next;
        return true;

    case OP_FENCE_I:
        kind   = BRK_FENCEI;
        target = next;
        return true;

    default:
        return true;
    }
}

// =============================================================================
// Atomics
// =============================================================================

bool BackEnd::Impl::exec_amo(Uop& uop, CommitRecord& record, uint64_t& cause, uint64_t& tval)
{
    unsigned funct = uop.dec.op & 31;
    unsigned size  = uop.dec.mem_size;
    uint64_t vaddr = operand(uop, 0);
    uint64_t src   = operand(uop, 1);
    bool     lr    = funct == OP_LR;
    tval = vaddr;

    if (vaddr & (size - 1)) {
        cause = lr ? CAUSE_MISALIGNED_LOAD : CAUSE_MISALIGNED_STORE;
        return false;
    }
    Translation t = translate(vaddr, lr ? Access::LOAD : Access::STORE, size);
    if (!t.ok) {
        cause = t.cause;
        return false;
    }
    if (!mem.is_ram(t.paddr, size)) {
        cause = lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
        return false;
    }

    uint64_t old = extend(mem.read(t.paddr, size), size, true);
    if (lr) {
        reservation_valid = true;
        reservation_addr  = t.paddr;
        uop.value = old;
        record.mems.push_back({vaddr, 0, size, false});
        return true;
    }
    if (funct == OP_SC) {
        bool success = reservation_valid && reservation_addr == t.paddr;
        reservation_valid = false;
        uop.value = success ? 0 : 1;
        if (success) {
            mem.write(t.paddr, src, size);
            record.mems.push_back({vaddr, src & mask_bytes(size), size, true});
        }
        return true;
    }

    uint64_t a = old, b = extend(src, size, true), r = 0;
    switch (funct) {
    case OP_AMOSWAP: r = b; break;
    case OP_AMOADD:  r = a + b; break;
    case OP_AMOXOR:  r = a ^ b; break;
    case OP_AMOAND:  r = a & b; break;
    case OP_AMOOR:   r = a | b; break;
    case OP_AMOMIN:  r = int64_t(a) < int64_t(b) ? a : b; break;
    case OP_AMOMAX:  r = int64_t(a) > int64_t(b) ? a : b; break;
    case OP_AMOMINU: r = (a & mask_bytes(size)) < (b & mask_bytes(size)) ? a : b; break;
    case OP_AMOMAXU: r = (a & mask_bytes(size)) > (b & mask_bytes(size)) ? a : b; break;
    }
    mem.write(t.paddr, r, size);
    uop.value = old;
    record.mems.push_back({vaddr, 0, size, false});
    record.mems.push_back({vaddr, r & mask_bytes(size), size, true});
    return true;
}

// =============================================================================
// Control and status registers
// =============================================================================

uint64_t BackEnd::Impl::read_mstatus() const
{
    uint64_t s = csr.mstatus & ~MSTATUS_SD;
    if ((s & MSTATUS_FS) == MSTATUS_FS)
        s |= MSTATUS_SD;
    return s;
}

bool BackEnd::Impl::csr_exists(unsigned address) const
{
    switch (address) {
    case 0x001: case 0x002: case 0x003:
    case 0x100: case 0x104: case 0x105: case 0x106: case 0x10a:
    case 0x140: case 0x141: case 0x142: case 0x143: case 0x144: case 0x180:
    case 0x300: case 0x301: case 0x302: case 0x303: case 0x304: case 0x305: case 0x306:
    case 0x309: case 0x30a: case 0x320:
    case 0x340: case 0x341: case 0x342: case 0x343: case 0x344:
    case 0x7a0:
    case 0xb00: case 0xb02:
    case 0xf11: case 0xf12: case 0xf13: case 0xf14: case 0xf15:
        return true;
    case 0x3a0: case 0x3a2:
        return cfg.pmp_regions > 0;
    case 0xc00: case 0xc01: case 0xc02:
        return cfg.counters;
    default:
        break;
    }
    if (address >= 0x3b0 && address <= 0x3bf)
        return cfg.pmp_regions > 0;
    if ((address >= 0x323 && address <= 0x33f) || (address >= 0xb03 && address <= 0xb1f))
        return true;
    if (address >= 0xc03 && address <= 0xc1f)
        return cfg.counters;
    return false;
}

bool BackEnd::Impl::csr_read(unsigned address, uint64_t& value, bool) const
{
    if (!csr_exists(address))
        return false;
    const uint64_t sstatus_mask = 0x80000003000de762ull;

    switch (address) {
    case 0x001: value = csr.fflags; break;
    case 0x002: value = csr.frm; break;
    case 0x003: value = csr.frm << 5 | csr.fflags; break;
    case 0x100: value = read_mstatus() & sstatus_mask; break;
    case 0x104: value = csr.mie & csr.mideleg; break;
    case 0x105: value = csr.stvec; break;
    case 0x106: value = csr.scounteren; break;
    case 0x10a: value = csr.senvcfg; break;
    case 0x140: value = csr.sscratch; break;
    case 0x141: value = csr.sepc; break;
    case 0x142: value = csr.scause; break;
    case 0x143: value = csr.stval; break;
    case 0x144: value = csr.mip & csr.mideleg; break;
    case 0x180: value = csr.satp; break;
    case 0x300: value = read_mstatus(); break;
    case 0x301: value = csr.misa; break;
    case 0x302: value = csr.medeleg; break;
    case 0x303: value = csr.mideleg; break;
    case 0x304: value = csr.mie; break;
    case 0x305: value = csr.mtvec; break;
    case 0x306: value = csr.mcounteren; break;
    case 0x309: value = csr.mip & (MIP_SEIP | MIP_SSIP | MIP_STIP); break;
    case 0x30a: value = csr.menvcfg; break;
    case 0x320: value = csr.mcountinhibit; break;
    case 0x340: value = csr.mscratch; break;
    case 0x341: value = csr.mepc; break;
    case 0x342: value = csr.mcause; break;
    case 0x343: value = csr.mtval; break;
    case 0x344: value = csr.mip; break;
    case 0x3a0: value = csr.pmpcfg[0]; break;
    case 0x3a2: value = csr.pmpcfg[1]; break;
    case 0x7a0: value = csr.tselect; break;
    case 0xb00: case 0xc00: value = csr.mcycle; break;
    case 0xb02: case 0xc02: value = csr.minstret; break;
    case 0xc01: value = clint.mtime; break;
    case 0xf12: value = 5; break;
    default:
        value = address >= 0x3b0 && address <= 0x3bf ? csr.pmpaddr[address - 0x3b0] : 0;
        break;
    }
    return true;
}

void BackEnd::Impl::log_csr(CommitRecord& record, unsigned address, uint64_t value) const
{
    RegWrite reg;
    reg.kind  = 'c';
    reg.index = uint16_t(address);
    reg.value = value;
    record.regs.push_back(reg);
}

void BackEnd::Impl::csr_write(unsigned address, uint64_t value, CommitRecord& record)
{
    uint64_t fs_before = csr.mstatus & MSTATUS_FS;
    uint64_t logged    = 0;
    bool     log_self  = true;

    switch (address) {
    case 0x001: csr.fflags = value & 0x1f; csr.mstatus |= MSTATUS_FS; break;
    case 0x002: csr.frm = value & 7; csr.mstatus |= MSTATUS_FS; break;
    case 0x003:
        csr.fflags = value & 0x1f;
        csr.frm    = (value >> 5) & 7;
        csr.mstatus |= MSTATUS_FS;
        log_csr(record, 0x001, csr.fflags);
        log_csr(record, 0x002, csr.frm);
        log_self = false;
        break;
    case 0x100: {
        const uint64_t mask = 0xc6122;
        csr.mstatus = (csr.mstatus & ~mask) | (value & mask);
        log_csr(record, 0x300, read_mstatus());
        log_self = false;
        break;
    }
    case 0x104:
        csr.mie = (csr.mie & ~csr.mideleg) | (value & csr.mideleg & 0x222);
        log_csr(record, 0x304, csr.mie);
        break;
    case 0x105: csr.stvec = value & ~2ull; break;
    case 0x106: csr.scounteren = cfg.counters ? value & 0xffffffffull : 0; break;
    case 0x10a: break;
    case 0x140: csr.sscratch = value; break;
    case 0x141: csr.sepc = value & ~1ull; break;
    case 0x142: csr.scause = value; break;
    case 0x143: csr.stval = value; break;
    case 0x144: {
        uint64_t mask = MIP_SSIP & csr.mideleg;
        log_csr(record, 0x309, (csr.mip & (MIP_SEIP | MIP_SSIP | MIP_STIP)));
        csr.mip = (csr.mip & ~mask) | (value & mask);
        log_csr(record, 0x344, csr.mip);
        log_self = false;
        break;
    }
    case 0x180: {
        unsigned mode = unsigned(value >> 60);
        if (mode == 0 || mode == 8 || mode == 9 || mode == 10)
            csr.satp = value & (0xfull << 60 | 0xffffull << 44 | ((1ull << 44) - 1));
        break;
    }
    case 0x300: {
        const uint64_t mask = 0x7e79aa;
        uint64_t next = (csr.mstatus & ~mask) | (value & mask);
        if (((next & MSTATUS_MPP) >> 11) == 2)
            next = (next & ~MSTATUS_MPP) | (csr.mstatus & MSTATUS_MPP);
        csr.mstatus = next;
        break;
    }
    case 0x301: break;
    case 0x302: csr.medeleg = value & 0xcb3fe; break;
    case 0x303: csr.mideleg = value & 0x222; break;
    case 0x304: csr.mie = value & 0xaaa; break;
    case 0x305: csr.mtvec = value & ~2ull; break;
    case 0x306: csr.mcounteren = cfg.counters ? value & 0xffffffffull : 0; break;
    case 0x30a: break;
    case 0x320: csr.mcountinhibit = cfg.counters ? value & 0xfffffffdull : 0; break;
    case 0x340: csr.mscratch = value; break;
    case 0x341: csr.mepc = value & ~1ull; break;
    case 0x342: csr.mcause = value; break;
    case 0x343: csr.mtval = value; break;
    case 0x344: {
        uint64_t before = csr.mip;
        csr.mip = (csr.mip & ~0x222ull) | (value & 0x222);
        log_csr(record, 0x309, (csr.mip & MIP_SEIP) | (before & (MIP_SSIP | MIP_STIP)));
        break;
    }
    case 0x309: {
        uint64_t before = csr.mip;
        csr.mip = (csr.mip & ~0x222ull) | (value & 0x222);
        log_csr(record, 0x309, (csr.mip & MIP_SEIP) | (before & (MIP_SSIP | MIP_STIP)));
        log_self = false;
        break;
    }
    case 0x3a0: case 0x3a2: {
        uint64_t& cfg = csr.pmpcfg[address == 0x3a2];
        uint64_t  next = 0;
        for (unsigned byte = 0; byte < 8; byte++) {
            uint64_t old_field = cfg >> (8 * byte) & 0xff;
            uint64_t field     = value >> (8 * byte) & 0x9f;
            if ((field & 3) == 2)
                field &= ~2ull;
            next |= (old_field & 0x80 ? old_field : field) << (8 * byte);
        }
        cfg = next;
        break;
    }
    case 0x7a0: if (value < 4) csr.tselect = value; break;
    case 0xb00: csr.mcycle = value - ((csr.mcountinhibit & 1) ? 0 : 1); break;
    case 0xb02: csr.minstret = value - ((csr.mcountinhibit & 4) ? 0 : 1); break;
    default:
        if (address >= 0xb03 && address <= 0xb1f)
            log_self = false;
        if (address >= 0x3b0 && address <= 0x3bf) {
            unsigned index     = address - 0x3b0;
            uint64_t own       = csr.pmpcfg[index / 8] >> (8 * (index % 8)) & 0xff;
            unsigned after     = index + 1;
            uint64_t next      = after < 16 ? csr.pmpcfg[after / 8] >> (8 * (after % 8)) & 0xff : 0;
            bool     locked    = (own & 0x80) || ((next & 0x80) && (next & 0x18) == 0x08);
            if (locked)
                log_self = false;
            else
                csr.pmpaddr[index] = value & 0x003fffffffffffffull;
        }
        break;
    }

    if (log_self) {
        uint64_t current = 0;
        csr_read(address, current, false);
        if (address == 0xb00 || address == 0xb02)
            current = value;
        logged = current;
        log_csr(record, address, logged);
    }
    if (address <= 0x003 && fs_before != MSTATUS_FS)
        log_csr(record, 0x300, read_mstatus());
}

bool BackEnd::Impl::exec_csr(Uop& uop, CommitRecord& record, uint8_t& kind, uint64_t& target)
{
    unsigned address = uop.dec.imm & 0xfff;
    unsigned funct   = uop.dec.op;
    unsigned zimm    = (uop.dec.imm >> 12) & 31;
    uint64_t source  = funct >= 5 ? zimm : operand(uop, 0);
    bool     write   = funct == 1 || funct == 5 || (uop.dec.insn >> 15 & 31) != 0;

    // Access rules
    if (!csr_exists(address) || priv < ((address >> 8) & 3))
        return false;
    if (write && (address >> 10) == 3)
        return false;
    if (address == 0x180 && priv == PRIV_S && (csr.mstatus & MSTATUS_TVM))
        return false;
    if (address <= 0x003 && !fp_enabled())
        return false;
    if (address >= 0xc00 && address <= 0xc1f && priv < PRIV_M) {
        unsigned bit = address & 31;
        if (!(csr.mcounteren >> bit & 1) || (priv == PRIV_U && !(csr.scounteren >> bit & 1)))
            return false;
    }

    uint64_t old = 0;
    csr_read(address, old, write);
    uop.value = old;

    if (write) {
        uint64_t next = funct == 1 || funct == 5 ? source
                      : funct == 2 || funct == 6 ? old | source
                                                 : old & ~source;
        csr_write(address, next, record);
        if (address == 0x180) {
            kind   = BRK_SATP;
            target = uop.in.pc + length(uop);
        }
    }
    return true;
}

// =============================================================================
// CSR names as the reference simulator prints them
// =============================================================================

const char* csr_name(unsigned address)
{
    switch (address) {
    case 0x001: return "fflags";
    case 0x002: return "frm";
    case 0x003: return "fcsr";
    case 0x100: return "sstatus";
    case 0x104: return "sie";
    case 0x105: return "stvec";
    case 0x106: return "scounteren";
    case 0x10a: return "senvcfg";
    case 0x140: return "sscratch";
    case 0x141: return "sepc";
    case 0x142: return "scause";
    case 0x143: return "stval";
    case 0x144: return "sip";
    case 0x180: return "satp";
    case 0x300: return "mstatus";
    case 0x301: return "misa";
    case 0x302: return "medeleg";
    case 0x303: return "mideleg";
    case 0x304: return "mie";
    case 0x305: return "mtvec";
    case 0x306: return "mcounteren";
    case 0x309: return "mvip";
    case 0x30a: return "menvcfg";
    case 0x320: return "mcountinhibit";
    case 0x340: return "mscratch";
    case 0x341: return "mepc";
    case 0x342: return "mcause";
    case 0x343: return "mtval";
    case 0x344: return "mip";
    case 0x3a0: return "pmpcfg0";
    case 0x3a2: return "pmpcfg2";
    case 0x7a0: return "tselect";
    case 0xb00: return "mcycle";
    case 0xb02: return "minstret";
    default:    break;
    }

    static char names[4096][16];
    char* name = names[address & 0xfff];
    if (address >= 0x3b0 && address <= 0x3bf)
        std::snprintf(name, 16, "pmpaddr%u", address - 0x3b0);
    else if (address >= 0x323 && address <= 0x33f)
        std::snprintf(name, 16, "mhpmevent%u", address - 0x320);
    else if (address >= 0xb03 && address <= 0xb1f)
        std::snprintf(name, 16, "mhpmcounter%u", address - 0xb00);
    else
        std::snprintf(name, 16, "csr%03x", address);
    return name;
}

} // namespace lv
