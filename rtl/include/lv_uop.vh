// =============================================================================
// lv_uop.vh : micro-op fields and enumerations
// =============================================================================

// Functional unit class
localparam LV_FU_W          = 4;
localparam LV_FU_NONE       = 4'd0;
localparam LV_FU_ALU        = 4'd1;
localparam LV_FU_BRU        = 4'd2;
localparam LV_FU_MUL        = 4'd3;
localparam LV_FU_DIV        = 4'd4;
localparam LV_FU_LD         = 4'd5;
localparam LV_FU_ST         = 4'd6;
localparam LV_FU_AMO        = 4'd7;
localparam LV_FU_CSR        = 4'd8;
localparam LV_FU_FPU        = 4'd9;
localparam LV_FU_FMA        = 4'd10;
localparam LV_FU_FDIV       = 4'd11;
localparam LV_FU_SYS        = 4'd12;
localparam LV_FU_EXC        = 4'd13;

// Operation within the unit
localparam LV_OP_W          = 6;

// ALU
localparam LV_OP_ADD        = 6'd0;
localparam LV_OP_SUB        = 6'd1;
localparam LV_OP_SLL        = 6'd2;
localparam LV_OP_SLT        = 6'd3;
localparam LV_OP_SLTU       = 6'd4;
localparam LV_OP_XOR        = 6'd5;
localparam LV_OP_SRL        = 6'd6;
localparam LV_OP_SRA        = 6'd7;
localparam LV_OP_OR         = 6'd8;
localparam LV_OP_AND        = 6'd9;
localparam LV_OP_LUI        = 6'd10;
localparam LV_OP_AUIPC      = 6'd11;
localparam LV_OP_ADDW       = 6'd12;
localparam LV_OP_SUBW       = 6'd13;
localparam LV_OP_SLLW       = 6'd14;
localparam LV_OP_SRLW       = 6'd15;
localparam LV_OP_SRAW       = 6'd16;

// Branch unit
localparam LV_OP_BEQ        = 6'd0;
localparam LV_OP_BNE        = 6'd1;
localparam LV_OP_BLT        = 6'd4;
localparam LV_OP_BGE        = 6'd5;
localparam LV_OP_BLTU       = 6'd6;
localparam LV_OP_BGEU       = 6'd7;
localparam LV_OP_JAL        = 6'd8;
localparam LV_OP_JALR       = 6'd9;

// Multiply
localparam LV_OP_MUL        = 6'd0;
localparam LV_OP_MULH       = 6'd1;
localparam LV_OP_MULHSU     = 6'd2;
localparam LV_OP_MULHU      = 6'd3;
localparam LV_OP_MULW       = 6'd8;

// Divide
localparam LV_OP_DIV        = 6'd4;
localparam LV_OP_DIVU       = 6'd5;
localparam LV_OP_REM        = 6'd6;
localparam LV_OP_REMU       = 6'd7;
localparam LV_OP_DIVW       = 6'd12;
localparam LV_OP_DIVUW      = 6'd13;
localparam LV_OP_REMW       = 6'd14;
localparam LV_OP_REMUW      = 6'd15;

// Load
localparam LV_OP_LB         = 6'd0;
localparam LV_OP_LH         = 6'd1;
localparam LV_OP_LW         = 6'd2;
localparam LV_OP_LD         = 6'd3;
localparam LV_OP_LBU        = 6'd4;
localparam LV_OP_LHU        = 6'd5;
localparam LV_OP_LWU        = 6'd6;
localparam LV_OP_FLW        = 6'd10;
localparam LV_OP_FLD        = 6'd11;

// Store
localparam LV_OP_SB         = 6'd0;
localparam LV_OP_SH         = 6'd1;
localparam LV_OP_SW         = 6'd2;
localparam LV_OP_SD         = 6'd3;
localparam LV_OP_FSW        = 6'd10;
localparam LV_OP_FSD        = 6'd11;

// AMO: bit 5 selects doubleword, bits 4:0 are the funct5 field
localparam LV_OP_AMO_D      = 6'd32;
localparam LV_OP_LR         = 6'd2;
localparam LV_OP_SC         = 6'd3;
localparam LV_OP_AMOSWAP    = 6'd1;
localparam LV_OP_AMOADD     = 6'd0;
localparam LV_OP_AMOXOR     = 6'd4;
localparam LV_OP_AMOAND     = 6'd12;
localparam LV_OP_AMOOR      = 6'd8;
localparam LV_OP_AMOMIN     = 6'd16;
localparam LV_OP_AMOMAX     = 6'd20;
localparam LV_OP_AMOMINU    = 6'd24;
localparam LV_OP_AMOMAXU    = 6'd28;

// CSR access, equal to funct3
localparam LV_OP_CSRRW      = 6'd1;
localparam LV_OP_CSRRS      = 6'd2;
localparam LV_OP_CSRRC      = 6'd3;
localparam LV_OP_CSRRWI     = 6'd5;
localparam LV_OP_CSRRSI     = 6'd6;
localparam LV_OP_CSRRCI     = 6'd7;

// Floating point, format and rounding mode stay in the instruction word
localparam LV_OP_FADD       = 6'd0;
localparam LV_OP_FSUB       = 6'd1;
localparam LV_OP_FMUL       = 6'd2;
localparam LV_OP_FMIN       = 6'd3;
localparam LV_OP_FMAX       = 6'd4;
localparam LV_OP_FSGNJ      = 6'd5;
localparam LV_OP_FSGNJN     = 6'd6;
localparam LV_OP_FSGNJX     = 6'd7;
localparam LV_OP_FEQ        = 6'd8;
localparam LV_OP_FLT        = 6'd9;
localparam LV_OP_FLE        = 6'd10;
localparam LV_OP_FCLASS     = 6'd11;
localparam LV_OP_FMV_X_F    = 6'd12;
localparam LV_OP_FMV_F_X    = 6'd13;
localparam LV_OP_FCVT_F_F   = 6'd14;
localparam LV_OP_FCVT_I_F   = 6'd15;
localparam LV_OP_FCVT_F_I   = 6'd16;
localparam LV_OP_FMADD      = 6'd20;
localparam LV_OP_FMSUB      = 6'd21;
localparam LV_OP_FNMSUB     = 6'd22;
localparam LV_OP_FNMADD     = 6'd23;
localparam LV_OP_FDIV       = 6'd24;
localparam LV_OP_FSQRT      = 6'd25;

// System
localparam LV_OP_ECALL      = 6'd0;
localparam LV_OP_EBREAK     = 6'd1;
localparam LV_OP_MRET       = 6'd2;
localparam LV_OP_SRET       = 6'd3;
localparam LV_OP_WFI        = 6'd4;
localparam LV_OP_SFENCE_VMA = 6'd5;
localparam LV_OP_FENCE      = 6'd6;
localparam LV_OP_FENCE_I    = 6'd7;

// Register class
localparam LV_RC_INT        = 1'b0;
localparam LV_RC_FP         = 1'b1;

// Control-flow type
localparam LV_CFI_W         = 3;
localparam LV_CFI_NONE      = 3'd0;
localparam LV_CFI_BR        = 3'd1;
localparam LV_CFI_JAL       = 3'd2;
localparam LV_CFI_CALL      = 3'd3;
localparam LV_CFI_JALR      = 3'd4;
localparam LV_CFI_ICALL     = 3'd5;
localparam LV_CFI_RET       = 3'd6;
localparam LV_CFI_SWAP      = 3'd7;

// Immediate and direct branch or jump offset
localparam LV_IMM_W         = 32;
localparam LV_CFI_OFS_W     = 21;

// Branch slot of the fetch block
localparam LV_SLOT_W        = 2;
localparam LV_SLOT_0        = 2'd0;
localparam LV_SLOT_1        = 2'd1;
localparam LV_SLOT_NONE     = 2'd3;

// Fetch and decode fault
localparam LV_FLT_W         = 2;
localparam LV_FLT_NONE      = 2'd0;
localparam LV_FLT_IAF       = 2'd1;
localparam LV_FLT_IPF       = 2'd2;
localparam LV_FLT_ILL       = 2'd3;

// Predication role
localparam LV_ROLE_W        = 2;
localparam LV_ROLE_NONE     = 2'd0;
localparam LV_ROLE_GUARD    = 2'd1;
localparam LV_ROLE_BODY     = 2'd2;
localparam LV_ROLE_JUMPER   = 2'd3;

// Back-end redirect kind
localparam LV_BRK_W         = 3;
localparam LV_BRK_TRAP      = 3'd0;
localparam LV_BRK_XRET      = 3'd1;
localparam LV_BRK_FENCEI    = 3'd2;
localparam LV_BRK_SFENCE    = 3'd3;
localparam LV_BRK_SATP      = 3'd4;
localparam LV_BRK_FLUSH     = 3'd5;

// Privilege
localparam LV_PRIV_W        = 2;
localparam LV_PRIV_U        = 2'd0;
localparam LV_PRIV_S        = 2'd1;
localparam LV_PRIV_M        = 2'd3;

// satp mode
localparam LV_SATP_BARE     = 4'd0;
localparam LV_SATP_SV39     = 4'd8;
localparam LV_SATP_SV48     = 4'd9;

// PTW response page level
localparam LV_PGLVL_W       = 2;
localparam LV_PGLVL_4K      = 2'd0;
localparam LV_PGLVL_2M      = 2'd1;
localparam LV_PGLVL_1G      = 2'd2;
localparam LV_PGLVL_512G    = 2'd3;

// PTE permission bits
localparam LV_PTE_PERM_W    = 8;

// AXI response
localparam LV_AXI_OKAY      = 2'b00;
localparam LV_AXI_SLVERR    = 2'b10;
localparam LV_AXI_DECERR    = 2'b11;
