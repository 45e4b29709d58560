// =============================================================================
// be_decode.cpp : independent RV64GC decoder of the back-end model
// =============================================================================

#include "be_decode.h"

namespace lv {

namespace {

uint32_t bits(uint32_t value, unsigned high, unsigned low)
{
    return (value >> low) & ((1u << (high - low + 1)) - 1);
}

uint32_t sext(uint32_t value, unsigned width)
{
    uint32_t sign = 1u << (width - 1);
    return (value ^ sign) - sign;
}

// =============================================================================
// Immediate forms
// =============================================================================

uint32_t imm_i(uint32_t insn) { return sext(bits(insn, 31, 20), 12); }
uint32_t imm_s(uint32_t insn) { return sext(bits(insn, 31, 25) << 5 | bits(insn, 11, 7), 12); }
uint32_t imm_u(uint32_t insn) { return insn & 0xfffff000u; }

uint32_t imm_b(uint32_t insn)
{
    return sext(bits(insn, 31, 31) << 12 | bits(insn, 7, 7) << 11 | bits(insn, 30, 25) << 5 |
                bits(insn, 11, 8) << 1, 13);
}

uint32_t imm_j(uint32_t insn)
{
    return sext(bits(insn, 31, 31) << 20 | bits(insn, 19, 12) << 12 | bits(insn, 20, 20) << 11 |
                bits(insn, 30, 21) << 1, 21);
}

bool is_link(unsigned reg) { return reg == 1 || reg == 5; }

// =============================================================================
// Operand helpers
// =============================================================================

void int_src(Decoded& d, unsigned index, unsigned reg)
{
    d.src[index].valid = reg != 0;
    d.src[index].fp    = false;
    d.src[index].lreg  = uint8_t(reg);
}

void fp_src(Decoded& d, unsigned index, unsigned reg)
{
    d.src[index].valid = true;
    d.src[index].fp    = true;
    d.src[index].lreg  = uint8_t(reg);
}

void int_dst(Decoded& d, unsigned reg)
{
    d.dst.valid = reg != 0;
    d.dst.fp    = false;
    d.dst.lreg  = uint8_t(reg);
}

void fp_dst(Decoded& d, unsigned reg)
{
    d.dst.valid = true;
    d.dst.fp    = true;
    d.dst.lreg  = uint8_t(reg);
}

void set_imm(Decoded& d, uint32_t imm)
{
    d.imm_checked = true;
    d.imm         = imm;
}

void set_unit(Decoded& d, uint8_t fu, uint8_t op)
{
    d.legal = true;
    d.fu    = fu;
    d.op    = op;
}

// =============================================================================
// Major opcodes
// =============================================================================

void decode_op_imm(Decoded& d, uint32_t insn, bool word)
{
    unsigned funct3 = bits(insn, 14, 12);
    unsigned rd     = bits(insn, 11, 7);
    unsigned rs1    = bits(insn, 19, 15);
    uint32_t high6  = bits(insn, 31, 26);
    uint32_t high7  = bits(insn, 31, 25);

    if (!word) {
        switch (funct3) {
        case 0: set_unit(d, FU_ALU, OP_ADD);  set_imm(d, imm_i(insn)); break;
        case 2: set_unit(d, FU_ALU, OP_SLT);  set_imm(d, imm_i(insn)); break;
        case 3: set_unit(d, FU_ALU, OP_SLTU); set_imm(d, imm_i(insn)); break;
        case 4: set_unit(d, FU_ALU, OP_XOR);  set_imm(d, imm_i(insn)); break;
        case 6: set_unit(d, FU_ALU, OP_OR);   set_imm(d, imm_i(insn)); break;
        case 7: set_unit(d, FU_ALU, OP_AND);  set_imm(d, imm_i(insn)); break;
        case 1:
            if (high6 != 0)
                return;
            set_unit(d, FU_ALU, OP_SLL);
            set_imm(d, bits(insn, 25, 20));
            break;
        case 5:
            if (high6 == 0)
                set_unit(d, FU_ALU, OP_SRL);
            else if (high6 == 0x10)
                set_unit(d, FU_ALU, OP_SRA);
            else
                return;
            set_imm(d, bits(insn, 25, 20));
            break;
        }
    } else {
        switch (funct3) {
        case 0: set_unit(d, FU_ALU, OP_ADDW); set_imm(d, imm_i(insn)); break;
        case 1:
            if (high7 != 0)
                return;
            set_unit(d, FU_ALU, OP_SLLW);
            set_imm(d, bits(insn, 24, 20));
            break;
        case 5:
            if (high7 == 0)
                set_unit(d, FU_ALU, OP_SRLW);
            else if (high7 == 0x20)
                set_unit(d, FU_ALU, OP_SRAW);
            else
                return;
            set_imm(d, bits(insn, 24, 20));
            break;
        default:
            return;
        }
    }

    d.use_imm = 1;
    int_src(d, 0, rs1);
    int_dst(d, rd);
}

void decode_op(Decoded& d, uint32_t insn, bool word)
{
    unsigned funct3 = bits(insn, 14, 12);
    unsigned funct7 = bits(insn, 31, 25);
    unsigned rd     = bits(insn, 11, 7);

    static const uint8_t base_ops[8]  = {OP_ADD, OP_SLL, OP_SLT, OP_SLTU,
                                         OP_XOR, OP_SRL, OP_OR,  OP_AND};
    static const uint8_t mul_ops[8]   = {OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU,
                                         OP_DIV, OP_DIVU, OP_REM,    OP_REMU};

    if (funct7 == 1) {
        uint8_t op = mul_ops[funct3];
        if (word) {
            if (funct3 == 1 || funct3 == 2 || funct3 == 3)
                return;
            op = uint8_t(op + 8);
        }
        set_unit(d, funct3 < 4 ? FU_MUL : FU_DIV, op);
    } else if (!word) {
        if (funct7 == 0)
            set_unit(d, FU_ALU, base_ops[funct3]);
        else if (funct7 == 0x20 && funct3 == 0)
            set_unit(d, FU_ALU, OP_SUB);
        else if (funct7 == 0x20 && funct3 == 5)
            set_unit(d, FU_ALU, OP_SRA);
        else
            return;
    } else {
        if (funct7 == 0 && funct3 == 0)
            set_unit(d, FU_ALU, OP_ADDW);
        else if (funct7 == 0x20 && funct3 == 0)
            set_unit(d, FU_ALU, OP_SUBW);
        else if (funct7 == 0 && funct3 == 1)
            set_unit(d, FU_ALU, OP_SLLW);
        else if (funct7 == 0 && funct3 == 5)
            set_unit(d, FU_ALU, OP_SRLW);
        else if (funct7 == 0x20 && funct3 == 5)
            set_unit(d, FU_ALU, OP_SRAW);
        else
            return;
    }

    set_imm(d, 0);
    d.use_imm = 0;
    int_src(d, 0, bits(insn, 19, 15));
    int_src(d, 1, bits(insn, 24, 20));
    int_dst(d, rd);
}

void decode_system(Decoded& d, uint32_t insn)
{
    unsigned funct3 = bits(insn, 14, 12);
    unsigned rd     = bits(insn, 11, 7);
    unsigned rs1    = bits(insn, 19, 15);

    if (funct3 == 0) {
        if (insn == 0x00000073)
            set_unit(d, FU_SYS, OP_ECALL);
        else if (insn == 0x00100073)
            set_unit(d, FU_SYS, OP_EBREAK);
        else if (insn == 0x30200073)
            set_unit(d, FU_SYS, OP_MRET);
        else if (insn == 0x10200073)
            set_unit(d, FU_SYS, OP_SRET);
        else if (insn == 0x10500073)
            set_unit(d, FU_SYS, OP_WFI);
        else if (bits(insn, 31, 25) == 0x09 && rd == 0) {
            set_unit(d, FU_SYS, OP_SFENCE_VMA);
            int_src(d, 0, rs1);
            int_src(d, 1, bits(insn, 24, 20));
        }
        return;
    }
    if (funct3 == 4)
        return;

    set_unit(d, FU_CSR, uint8_t(funct3));
    set_imm(d, bits(insn, 31, 20) | rs1 << 12);
    d.use_imm = funct3 >= 4;
    if (funct3 < 4)
        int_src(d, 0, rs1);
    int_dst(d, rd);
}

void decode_amo(Decoded& d, uint32_t insn)
{
    unsigned funct3 = bits(insn, 14, 12);
    unsigned funct5 = bits(insn, 31, 27);
    unsigned rs2    = bits(insn, 24, 20);

    if (funct3 != 2 && funct3 != 3)
        return;
    switch (funct5) {
    case OP_LR:
        if (rs2 != 0)
            return;
        break;
    case OP_SC: case OP_AMOSWAP: case OP_AMOADD: case OP_AMOXOR: case OP_AMOAND:
    case OP_AMOOR: case OP_AMOMIN: case OP_AMOMAX: case OP_AMOMINU: case OP_AMOMAXU:
        break;
    default:
        return;
    }

    set_unit(d, FU_AMO, uint8_t(funct5 | (funct3 == 3 ? OP_AMO_D : 0)));
    d.mem_size = funct3 == 3 ? 8 : 4;
    int_src(d, 0, bits(insn, 19, 15));
    if (funct5 != OP_LR)
        int_src(d, 1, rs2);
    int_dst(d, bits(insn, 11, 7));
}

void decode_fp(Decoded& d, uint32_t insn)
{
    unsigned funct7 = bits(insn, 31, 25);
    unsigned rm     = bits(insn, 14, 12);
    unsigned rs1    = bits(insn, 19, 15);
    unsigned rs2    = bits(insn, 24, 20);
    unsigned rd     = bits(insn, 11, 7);
    unsigned fmt    = funct7 & 3;

    if (fmt > 1)
        return;
    d.fp_double = fmt == 1;
    d.rm        = rm;

    switch (funct7 >> 2) {
    case 0x00: case 0x01: case 0x02:
        set_unit(d, FU_FPU, uint8_t(OP_FADD + (funct7 >> 2)));
        fp_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        fp_dst(d, rd);
        break;
    case 0x03:
        set_unit(d, FU_FDIV, OP_FDIV);
        fp_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        fp_dst(d, rd);
        break;
    case 0x0b:
        if (rs2 != 0)
            return;
        set_unit(d, FU_FDIV, OP_FSQRT);
        fp_src(d, 0, rs1);
        fp_dst(d, rd);
        break;
    case 0x04:
        if (rm > 2)
            return;
        set_unit(d, FU_FPU, uint8_t(OP_FSGNJ + rm));
        fp_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        fp_dst(d, rd);
        break;
    case 0x05:
        if (rm > 1)
            return;
        set_unit(d, FU_FPU, uint8_t(OP_FMIN + rm));
        fp_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        fp_dst(d, rd);
        break;
    case 0x08:
        if (rs2 != (fmt ^ 1))
            return;
        set_unit(d, FU_FPU, OP_FCVT_F_F);
        fp_src(d, 0, rs1);
        fp_dst(d, rd);
        break;
    case 0x14:
        if (rm > 2)
            return;
        set_unit(d, FU_FPU, uint8_t(rm == 2 ? OP_FEQ : rm == 1 ? OP_FLT : OP_FLE));
        fp_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        int_dst(d, rd);
        break;
    case 0x18:
        if (rs2 > 3)
            return;
        set_unit(d, FU_FPU, OP_FCVT_I_F);
        fp_src(d, 0, rs1);
        int_dst(d, rd);
        break;
    case 0x1a:
        if (rs2 > 3)
            return;
        set_unit(d, FU_FPU, OP_FCVT_F_I);
        int_src(d, 0, rs1);
        fp_dst(d, rd);
        break;
    case 0x1c:
        if (rs2 != 0 || rm > 1)
            return;
        set_unit(d, FU_FPU, rm == 0 ? OP_FMV_X_F : OP_FCLASS);
        fp_src(d, 0, rs1);
        int_dst(d, rd);
        break;
    case 0x1e:
        if (rs2 != 0 || rm != 0)
            return;
        set_unit(d, FU_FPU, OP_FMV_F_X);
        int_src(d, 0, rs1);
        fp_dst(d, rd);
        break;
    default:
        return;
    }
}

void decode_fma(Decoded& d, uint32_t insn, uint8_t op)
{
    unsigned fmt = bits(insn, 26, 25);
    if (fmt > 1)
        return;
    set_unit(d, FU_FMA, op);
    d.fp_double = fmt == 1;
    d.rm        = bits(insn, 14, 12);
    fp_src(d, 0, bits(insn, 19, 15));
    fp_src(d, 1, bits(insn, 24, 20));
    fp_src(d, 2, bits(insn, 31, 27));
    fp_dst(d, bits(insn, 11, 7));
}

} // namespace

// =============================================================================
// Decoder
// =============================================================================

Decoded decode(uint32_t insn)
{
    Decoded d;
    d.insn = insn;

    if ((insn & 3) != 3)
        return d;

    unsigned opcode = bits(insn, 6, 0);
    unsigned funct3 = bits(insn, 14, 12);
    unsigned rd     = bits(insn, 11, 7);
    unsigned rs1    = bits(insn, 19, 15);
    unsigned rs2    = bits(insn, 24, 20);

    switch (opcode) {
    case 0x37:
        set_unit(d, FU_ALU, OP_LUI);
        set_imm(d, imm_u(insn));
        d.use_imm = 1;
        int_dst(d, rd);
        break;

    case 0x17:
        set_unit(d, FU_ALU, OP_AUIPC);
        set_imm(d, imm_u(insn));
        d.use_imm = 1;
        int_dst(d, rd);
        break;

    case 0x6f:
        set_unit(d, FU_BRU, OP_JAL);
        set_imm(d, imm_j(insn));
        d.use_imm = 1;
        int_dst(d, rd);
        d.cfi = is_link(rd) ? CFI_CALL : CFI_JAL;
        break;

    case 0x67:
        if (funct3 != 0)
            break;
        set_unit(d, FU_BRU, OP_JALR);
        set_imm(d, imm_i(insn));
        d.use_imm = 1;
        int_src(d, 0, rs1);
        int_dst(d, rd);
        d.ckpt = true;
        // Return-stack hints of the register operands (unprivileged ISA, JALR)
        if (is_link(rd) && is_link(rs1) && rd != rs1)
            d.cfi = CFI_SWAP;
        else if (is_link(rd))
            d.cfi = CFI_ICALL;
        else if (is_link(rs1))
            d.cfi = CFI_RET;
        else
            d.cfi = CFI_JALR;
        break;

    case 0x63:
        if (funct3 == 2 || funct3 == 3)
            break;
        set_unit(d, FU_BRU, uint8_t(funct3));
        set_imm(d, imm_b(insn));
        d.use_imm = 0;
        int_src(d, 0, rs1);
        int_src(d, 1, rs2);
        d.cfi  = CFI_BR;
        d.ckpt = true;
        break;

    case 0x03:
        if (funct3 == 7)
            break;
        set_unit(d, FU_LD, uint8_t(funct3));
        set_imm(d, imm_i(insn));
        d.use_imm = 1;
        int_src(d, 0, rs1);
        int_dst(d, rd);
        d.mem_size   = 1u << (funct3 & 3);
        d.mem_signed = funct3 < 4;
        break;

    case 0x23:
        if (funct3 > 3)
            break;
        set_unit(d, FU_ST, uint8_t(funct3));
        set_imm(d, imm_s(insn));
        d.use_imm = 0;
        int_src(d, 0, rs1);
        int_src(d, 1, rs2);
        d.mem_size = 1u << funct3;
        break;

    case 0x07:
        if (funct3 != 2 && funct3 != 3)
            break;
        set_unit(d, FU_LD, funct3 == 2 ? OP_FLW : OP_FLD);
        set_imm(d, imm_i(insn));
        d.use_imm = 1;
        int_src(d, 0, rs1);
        fp_dst(d, rd);
        d.mem_size = 1u << funct3;
        break;

    case 0x27:
        if (funct3 != 2 && funct3 != 3)
            break;
        set_unit(d, FU_ST, funct3 == 2 ? OP_FSW : OP_FSD);
        set_imm(d, imm_s(insn));
        d.use_imm = 0;
        int_src(d, 0, rs1);
        fp_src(d, 1, rs2);
        d.mem_size = 1u << funct3;
        break;

    case 0x13: decode_op_imm(d, insn, false); break;
    case 0x1b: decode_op_imm(d, insn, true);  break;
    case 0x33: decode_op(d, insn, false);     break;
    case 0x3b: decode_op(d, insn, true);      break;

    case 0x0f:
        if (funct3 == 0)
            set_unit(d, FU_SYS, OP_FENCE);
        else if (funct3 == 1)
            set_unit(d, FU_SYS, OP_FENCE_I);
        break;

    case 0x73: decode_system(d, insn); break;
    case 0x2f: decode_amo(d, insn);    break;
    case 0x53: decode_fp(d, insn);     break;
    case 0x43: decode_fma(d, insn, OP_FMADD);  break;
    case 0x47: decode_fma(d, insn, OP_FMSUB);  break;
    case 0x4b: decode_fma(d, insn, OP_FNMSUB); break;
    case 0x4f: decode_fma(d, insn, OP_FNMADD); break;

    default:
        break;
    }

    if (d.legal && !d.imm_checked) {
        set_imm(d, 0);
        d.use_imm = 0;
    }

    bool rounding = opcode == 0x43 || opcode == 0x47 || opcode == 0x4b || opcode == 0x4f ||
                    (opcode == 0x53 && (d.op <= OP_FMUL || d.op == OP_FDIV || d.op == OP_FSQRT ||
                                        d.op == OP_FCVT_F_F || d.op == OP_FCVT_I_F ||
                                        d.op == OP_FCVT_F_I));
    if (d.legal && rounding && (funct3 == 5 || funct3 == 6))
        d.reserved_rm = true;

    if (!d.legal) {
        Decoded illegal;
        illegal.insn = insn;
        return illegal;
    }
    return d;
}

// =============================================================================
// Compressed expansion
// =============================================================================

namespace {

uint32_t enc_r(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
               unsigned funct7)
{
    return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t enc_i(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, uint32_t imm)
{
    return (imm & 0xfff) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t enc_s(unsigned opcode, unsigned funct3, unsigned rs1, unsigned rs2, uint32_t imm)
{
    return bits(imm, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 |
           bits(imm, 4, 0) << 7 | opcode;
}

uint32_t enc_b(unsigned funct3, unsigned rs1, unsigned rs2, uint32_t imm)
{
    return bits(imm, 12, 12) << 31 | bits(imm, 10, 5) << 25 | rs2 << 20 | rs1 << 15 |
           funct3 << 12 | bits(imm, 4, 1) << 8 | bits(imm, 11, 11) << 7 | 0x63;
}

uint32_t enc_j(unsigned rd, uint32_t imm)
{
    return bits(imm, 20, 20) << 31 | bits(imm, 10, 1) << 21 | bits(imm, 11, 11) << 20 |
           bits(imm, 19, 12) << 12 | rd << 7 | 0x6f;
}

} // namespace

uint32_t expand_rvc(uint16_t half)
{
    uint32_t c      = half;
    unsigned quad   = bits(c, 1, 0);
    unsigned funct3 = bits(c, 15, 13);
    unsigned rd     = bits(c, 11, 7);
    unsigned rs2    = bits(c, 6, 2);
    unsigned rdp    = 8 + bits(c, 4, 2);
    unsigned rs1p   = 8 + bits(c, 9, 7);

    uint32_t uimm_d = bits(c, 12, 10) << 3 | bits(c, 6, 5) << 6;
    uint32_t uimm_w = bits(c, 12, 10) << 3 | bits(c, 6, 6) << 2 | bits(c, 5, 5) << 6;
    uint32_t imm6   = sext(bits(c, 12, 12) << 5 | bits(c, 6, 2), 6);
    unsigned shamt  = bits(c, 12, 12) << 5 | bits(c, 6, 2);

    // Quadrant 0
    if (quad == 0) {
        switch (funct3) {
        case 0: {
            uint32_t imm = bits(c, 12, 11) << 4 | bits(c, 10, 7) << 6 | bits(c, 6, 6) << 2 |
                           bits(c, 5, 5) << 3;
            return imm == 0 ? 0 : enc_i(0x13, rdp, 0, 2, imm);
        }
        case 1: return enc_i(0x07, rdp, 3, rs1p, uimm_d);
        case 2: return enc_i(0x03, rdp, 2, rs1p, uimm_w);
        case 3: return enc_i(0x03, rdp, 3, rs1p, uimm_d);
        case 5: return enc_s(0x27, 3, rs1p, rdp, uimm_d);
        case 6: return enc_s(0x23, 2, rs1p, rdp, uimm_w);
        case 7: return enc_s(0x23, 3, rs1p, rdp, uimm_d);
        default: return 0;
        }
    }

    // Quadrant 1
    if (quad == 1) {
        switch (funct3) {
        case 0: return enc_i(0x13, rd, 0, rd, imm6);
        case 1: return rd == 0 ? 0 : enc_i(0x1b, rd, 0, rd, imm6);
        case 2: return enc_i(0x13, rd, 0, 0, imm6);
        case 3:
            if (rd == 2) {
                uint32_t imm = sext(bits(c, 12, 12) << 9 | bits(c, 6, 6) << 4 |
                                    bits(c, 5, 5) << 6 | bits(c, 4, 3) << 7 |
                                    bits(c, 2, 2) << 5, 10);
                return imm == 0 ? 0 : enc_i(0x13, 2, 0, 2, imm);
            } else {
                uint32_t imm = sext(bits(c, 12, 12) << 17 | bits(c, 6, 2) << 12, 18);
                return imm == 0 ? 0 : ((imm & 0xfffff000u) | rd << 7 | 0x37);
            }
        case 4: {
            unsigned kind = bits(c, 11, 10);
            unsigned rsp  = 8 + bits(c, 4, 2);
            if (kind == 0)
                return enc_i(0x13, rs1p, 5, rs1p, shamt);
            if (kind == 1)
                return enc_i(0x13, rs1p, 5, rs1p, shamt | 0x400);
            if (kind == 2)
                return enc_i(0x13, rs1p, 7, rs1p, imm6);
            unsigned sub = bits(c, 6, 5);
            if (bits(c, 12, 12) == 0) {
                static const unsigned funct3s[4] = {0, 4, 6, 7};
                return enc_r(0x33, rs1p, funct3s[sub], rs1p, rsp, sub == 0 ? 0x20 : 0);
            }
            if (sub == 0)
                return enc_r(0x3b, rs1p, 0, rs1p, rsp, 0x20);
            if (sub == 1)
                return enc_r(0x3b, rs1p, 0, rs1p, rsp, 0);
            return 0;
        }
        case 5: {
            uint32_t imm = sext(bits(c, 12, 12) << 11 | bits(c, 11, 11) << 4 |
                                bits(c, 10, 9) << 8 | bits(c, 8, 8) << 10 |
                                bits(c, 7, 7) << 6 | bits(c, 6, 6) << 7 |
                                bits(c, 5, 3) << 1 | bits(c, 2, 2) << 5, 12);
            return enc_j(0, imm);
        }
        default: {
            uint32_t imm = sext(bits(c, 12, 12) << 8 | bits(c, 11, 10) << 3 |
                                bits(c, 6, 5) << 6 | bits(c, 4, 3) << 1 |
                                bits(c, 2, 2) << 5, 9);
            return enc_b(funct3 == 6 ? 0 : 1, rs1p, 0, imm);
        }
        }
    }

    // Quadrant 2
    if (quad == 2) {
        switch (funct3) {
        case 0: return enc_i(0x13, rd, 1, rd, shamt);
        case 1: {
            uint32_t imm = bits(c, 12, 12) << 5 | bits(c, 6, 5) << 3 | bits(c, 4, 2) << 6;
            return enc_i(0x07, rd, 3, 2, imm);
        }
        case 2: {
            uint32_t imm = bits(c, 12, 12) << 5 | bits(c, 6, 4) << 2 | bits(c, 3, 2) << 6;
            return rd == 0 ? 0 : enc_i(0x03, rd, 2, 2, imm);
        }
        case 3: {
            uint32_t imm = bits(c, 12, 12) << 5 | bits(c, 6, 5) << 3 | bits(c, 4, 2) << 6;
            return rd == 0 ? 0 : enc_i(0x03, rd, 3, 2, imm);
        }
        case 4:
            if (bits(c, 12, 12) == 0) {
                if (rs2 == 0)
                    return rd == 0 ? 0 : enc_i(0x67, 0, 0, rd, 0);
                return enc_r(0x33, rd, 0, 0, rs2, 0);
            }
            if (rs2 == 0)
                return rd == 0 ? 0x00100073 : enc_i(0x67, 1, 0, rd, 0);
            return enc_r(0x33, rd, 0, rd, rs2, 0);
        case 5: {
            uint32_t imm = bits(c, 12, 10) << 3 | bits(c, 9, 7) << 6;
            return enc_s(0x27, 3, 2, rs2, imm);
        }
        case 6: {
            uint32_t imm = bits(c, 12, 9) << 2 | bits(c, 8, 7) << 6;
            return enc_s(0x23, 2, 2, rs2, imm);
        }
        default: {
            uint32_t imm = bits(c, 12, 10) << 3 | bits(c, 9, 7) << 6;
            return enc_s(0x23, 3, 2, rs2, imm);
        }
        }
    }

    return 0;
}

const char* fu_name(unsigned fu)
{
    static const char* names[16] = {"NONE", "ALU", "BRU", "MUL", "DIV", "LD",  "ST",  "AMO",
                                    "CSR",  "FPU", "FMA", "FDIV", "SYS", "EXC", "14",  "15"};
    return names[fu & 15];
}

} // namespace lv
