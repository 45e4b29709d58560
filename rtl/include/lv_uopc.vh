// =============================================================================
// lv_uopc.vh : micro-op cache sizes, fields and states
// =============================================================================

// Organization
localparam LV_UC_SLOTS          = 2048;
localparam LV_UC_SETS           = 32;
localparam LV_UC_SET_W          = 5;
localparam LV_UC_WAYS           = 8;
localparam LV_UC_WAY_W          = 3;
localparam LV_UC_LINE_UOPS      = 8;
localparam LV_UC_BLK_UOPS       = 16;
localparam LV_UC_ROWS           = LV_UC_SETS * LV_UC_WAYS;
localparam LV_UC_ROW_ADDR_W     = LV_UC_SET_W + LV_UC_WAY_W;
localparam LV_UC_PLRU_W         = LV_UC_WAYS - 1;

// Set index: VA[9:5] ^ {0, VA[4:1]} ^ VA[14:10]
localparam LV_UC_SET_A_LO       = 5;
localparam LV_UC_SET_B_LO       = 1;
localparam LV_UC_SET_B_W        = 4;
localparam LV_UC_SET_C_LO       = 10;

// Tag key: va_hi, va_lo, asid, priv, tail, part
localparam LV_UC_VA_HI_LO       = 10;
localparam LV_UC_VA_HI_W        = 54;
localparam LV_UC_VA_LO_LO       = 1;
localparam LV_UC_VA_LO_W        = 4;
localparam LV_UC_KEY_W          = 78;
localparam LV_UC_KEY_PART       = 0;
localparam LV_UC_KEY_TAIL       = 1;
localparam LV_UC_KEY_PRIV_LO    = 2;
localparam LV_UC_KEY_PRIV_HI    = 3;
localparam LV_UC_KEY_ASID_LO    = 4;
localparam LV_UC_KEY_ASID_HI    = 19;
localparam LV_UC_KEY_VA_LO_LO   = 20;
localparam LV_UC_KEY_VA_LO_HI   = 23;
localparam LV_UC_KEY_VA_HI_LO   = 24;
localparam LV_UC_KEY_VA_HI_HI   = 77;

// Line information kept beside the key
localparam LV_UC_INFO_W         = 7;
localparam LV_UC_INFO_STRAD     = 0;
localparam LV_UC_INFO_END_LO    = 1;
localparam LV_UC_INFO_END_HI    = 5;
localparam LV_UC_INFO_TWO       = 6;

// satp ASID
localparam LV_UC_SATP_ASID_LO   = 44;

// Micro-op record
localparam LV_UC_REC_W          = 112;
localparam LV_UC_REC_OFF_LO     = 0;
localparam LV_UC_REC_OFF_HI     = 3;
localparam LV_UC_REC_RVC        = 4;
localparam LV_UC_REC_INSN_LO    = 5;
localparam LV_UC_REC_INSN_HI    = 36;
localparam LV_UC_REC_FU_LO      = 37;
localparam LV_UC_REC_FU_HI      = 40;
localparam LV_UC_REC_OP_LO      = 41;
localparam LV_UC_REC_OP_HI      = 46;
localparam LV_UC_REC_IMM_LO     = 47;
localparam LV_UC_REC_IMM_HI     = 78;
localparam LV_UC_REC_USE_IMM    = 79;
localparam LV_UC_REC_SRC1_LO    = 80;
localparam LV_UC_REC_SRC2_LO    = 87;
localparam LV_UC_REC_SRC3_LO    = 94;
localparam LV_UC_REC_DST_LO     = 101;
localparam LV_UC_REC_CFI_LO     = 108;
localparam LV_UC_REC_CFI_HI     = 110;
localparam LV_UC_REC_CKPT       = 111;

// Operand group within a record: valid, class, logical register
localparam LV_UC_OPND_W         = 7;
localparam LV_UC_OPND_VALID     = 0;
localparam LV_UC_OPND_CLASS     = 1;
localparam LV_UC_OPND_LREG_LO   = 2;
localparam LV_UC_OPND_LREG_HI   = 6;

// Data row: eight records and the record count
localparam LV_UC_CNT_W          = 4;
localparam LV_UC_ROW_CNT_LO     = LV_UC_LINE_UOPS * LV_UC_REC_W;
localparam LV_UC_ROW_W          = LV_UC_ROW_CNT_LO + LV_UC_CNT_W;

// Micro-op queue
localparam LV_UC_Q_N            = 48;
localparam LV_UC_Q_IDX_W        = 6;
localparam LV_UC_Q_RESERVE      = 16;

// Order FIFO
localparam LV_UC_ORD_N          = 16;
localparam LV_UC_ORD_IDX_W      = 4;
localparam LV_UC_RUN_W          = 3;
localparam LV_UC_RUN_MAX        = 7;
localparam LV_UC_PATH_FETCH     = 1'b0;
localparam LV_UC_PATH_CACHE     = 1'b1;

// Build queue and p2 fix registers
localparam LV_UC_BQ_N           = 2;
localparam LV_UC_FIX_N          = 2;

// u1 read sequence
localparam LV_UC_U1_W           = 2;
localparam LV_UC_U1_IDLE        = 2'd0;
localparam LV_UC_U1_PART0       = 2'd1;
localparam LV_UC_U1_PART1       = 2'd2;

// Build write sequence of the head entry
localparam LV_UC_WR_W           = 2;
localparam LV_UC_WR_IDLE        = 2'd0;
localparam LV_UC_WR_SELECT      = 2'd1;
localparam LV_UC_WR_PART1       = 2'd2;
localparam LV_UC_WR_PART0       = 2'd3;
