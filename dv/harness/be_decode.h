// =============================================================================
// be_decode.h : independent RV64GC decoder of the back-end model
// =============================================================================

#ifndef LV_BE_DECODE_H
#define LV_BE_DECODE_H

#include <cstdint>

namespace lv {

// =============================================================================
// Micro-op encodings
// =============================================================================

enum FuClass : uint8_t {
    FU_NONE = 0, FU_ALU = 1, FU_BRU = 2, FU_MUL = 3, FU_DIV = 4, FU_LD = 5, FU_ST = 6,
    FU_AMO = 7, FU_CSR = 8, FU_FPU = 9, FU_FMA = 10, FU_FDIV = 11, FU_SYS = 12, FU_EXC = 13
};

enum AluOp : uint8_t {
    OP_ADD = 0, OP_SUB = 1, OP_SLL = 2, OP_SLT = 3, OP_SLTU = 4, OP_XOR = 5, OP_SRL = 6,
    OP_SRA = 7, OP_OR = 8, OP_AND = 9, OP_LUI = 10, OP_AUIPC = 11, OP_ADDW = 12,
    OP_SUBW = 13, OP_SLLW = 14, OP_SRLW = 15, OP_SRAW = 16
};

enum BruOp : uint8_t {
    OP_BEQ = 0, OP_BNE = 1, OP_BLT = 4, OP_BGE = 5, OP_BLTU = 6, OP_BGEU = 7,
    OP_JAL = 8, OP_JALR = 9
};

enum MulDivOp : uint8_t {
    OP_MUL = 0, OP_MULH = 1, OP_MULHSU = 2, OP_MULHU = 3, OP_MULW = 8,
    OP_DIV = 4, OP_DIVU = 5, OP_REM = 6, OP_REMU = 7,
    OP_DIVW = 12, OP_DIVUW = 13, OP_REMW = 14, OP_REMUW = 15
};

enum MemOp : uint8_t {
    OP_LB = 0, OP_LH = 1, OP_LW = 2, OP_LD = 3, OP_LBU = 4, OP_LHU = 5, OP_LWU = 6,
    OP_FLW = 10, OP_FLD = 11,
    OP_SB = 0, OP_SH = 1, OP_SW = 2, OP_SD = 3, OP_FSW = 10, OP_FSD = 11
};

enum AmoOp : uint8_t {
    OP_AMO_D = 32, OP_LR = 2, OP_SC = 3, OP_AMOSWAP = 1, OP_AMOADD = 0, OP_AMOXOR = 4,
    OP_AMOAND = 12, OP_AMOOR = 8, OP_AMOMIN = 16, OP_AMOMAX = 20, OP_AMOMINU = 24,
    OP_AMOMAXU = 28
};

enum FpOp : uint8_t {
    OP_FADD = 0, OP_FSUB = 1, OP_FMUL = 2, OP_FMIN = 3, OP_FMAX = 4, OP_FSGNJ = 5,
    OP_FSGNJN = 6, OP_FSGNJX = 7, OP_FEQ = 8, OP_FLT = 9, OP_FLE = 10, OP_FCLASS = 11,
    OP_FMV_X_F = 12, OP_FMV_F_X = 13, OP_FCVT_F_F = 14, OP_FCVT_I_F = 15,
    OP_FCVT_F_I = 16, OP_FMADD = 20, OP_FMSUB = 21, OP_FNMSUB = 22, OP_FNMADD = 23,
    OP_FDIV = 24, OP_FSQRT = 25
};

enum SysOp : uint8_t {
    OP_ECALL = 0, OP_EBREAK = 1, OP_MRET = 2, OP_SRET = 3, OP_WFI = 4,
    OP_SFENCE_VMA = 5, OP_FENCE = 6, OP_FENCE_I = 7
};

enum CfiType : uint8_t {
    CFI_NONE = 0, CFI_BR = 1, CFI_JAL = 2, CFI_CALL = 3, CFI_JALR = 4, CFI_ICALL = 5,
    CFI_RET = 6, CFI_SWAP = 7
};

enum FaultCode : uint8_t { FLT_NONE = 0, FLT_IAF = 1, FLT_IPF = 2, FLT_ILL = 3 };

enum RedirectKind : uint8_t {
    BRK_TRAP = 0, BRK_XRET = 1, BRK_FENCEI = 2, BRK_SFENCE = 3, BRK_SATP = 4, BRK_FLUSH = 5
};

enum Role : uint8_t { ROLE_NONE = 0, ROLE_GUARD = 1, ROLE_BODY = 2, ROLE_JUMPER = 3 };

// =============================================================================
// Decoded instruction
// =============================================================================

struct Operand {
    bool    valid = false;
    bool    fp    = false;
    uint8_t lreg  = 0;
};

struct Decoded {
    bool     legal = false;
    uint32_t insn  = 0;

    uint8_t  fu   = FU_EXC;
    uint8_t  op   = 0;
    uint8_t  cfi  = CFI_NONE;
    bool     ckpt = false;

    bool     imm_checked = false;
    uint32_t imm         = 0;
    int      use_imm     = 0;

    Operand  src[3];
    Operand  dst;

    // Execution details
    unsigned mem_size   = 0;
    bool     mem_signed = false;
    bool     fp_double   = false;
    unsigned rm          = 0;
    bool     reserved_rm = false;  // static rounding mode 5 or 6, illegal when executed
};

Decoded  decode(uint32_t insn);

// 16-bit to 32-bit expansion, zero for a reserved or illegal encoding
uint32_t expand_rvc(uint16_t half);

const char* fu_name(unsigned fu);

} // namespace lv

#endif
