// =============================================================================
// lv_params.vh : sizes and widths of the shipped build
// =============================================================================

// Architecture widths
localparam LV_XLEN          = 64;
localparam LV_VA_W          = 64;
localparam LV_PA_W          = 56;
localparam LV_PPN_W         = 44;
localparam LV_VPN_W         = 36;
localparam LV_ASID_W        = 16;
localparam LV_INSN_W        = 32;

// Fetch block
localparam LV_FB_BYTES      = 32;
localparam LV_FB_HW         = 16;
localparam LV_FB_HW_W       = 4;
localparam LV_FB_END_W      = 5;
localparam LV_FB_SLOTS      = 2;
localparam LV_HALF_W        = 16;

// Widths of the machine
localparam LV_DISP_N        = 6;
localparam LV_RES_N         = 2;
localparam LV_RET_N         = 6;

// Fetch target queue, snapshots, training queue
localparam LV_FTQ_N         = 48;
localparam LV_FTQ_IDX_W     = 6;
localparam LV_CKPT_N        = 16;
localparam LV_CKPT_IDX_W    = 4;
localparam LV_TQ_N          = 64;
localparam LV_TQ_IDX_W      = 6;

// Predictor
localparam LV_BIM_SETS      = 4096;
localparam LV_BIM_IDX_W     = 12;
localparam LV_TAGE_MAX      = 8;
localparam LV_TAGE_SETS     = 1024;
localparam LV_TAGE_IDX_W    = 10;
localparam LV_TAGE_TAG_W    = 12;
localparam LV_TAGE_CTR_W    = 3;
localparam LV_TAGE_ENTRY_W  = LV_TAGE_TAG_W + LV_TAGE_CTR_W;
localparam LV_LOOP_N        = 32;
localparam LV_LOOP_CKPT_W   = 28;
localparam LV_GHR_N         = 2048;
localparam LV_GHR_PTR_W     = 11;
localparam LV_GHR_MAX_LEN   = 640;
localparam LV_PATH_W        = 16;
localparam LV_FOLD_W        = LV_TAGE_IDX_W + LV_TAGE_TAG_W + (LV_TAGE_TAG_W - 1);
localparam LV_GHR_STATE_W   = LV_GHR_PTR_W + LV_PATH_W + LV_TAGE_MAX * LV_FOLD_W;
localparam LV_HIST_OLD_W    = LV_TAGE_MAX * (LV_FB_SLOTS + 1);
localparam LV_HIST_W        = LV_GHR_STATE_W + LV_LOOP_CKPT_W + LV_HIST_OLD_W;
localparam LV_HIST_SHIFT_W  = 2;

// Target buffers and return stack
localparam LV_L0_N          = 16;
localparam LV_BTB_SETS      = 1024;
localparam LV_BTB_WAYS      = 4;
localparam LV_BTB_IDX_W     = 10;
localparam LV_IND_N         = 512;
localparam LV_IND_IDX_W     = 9;
localparam LV_RAS_N         = 32;
localparam LV_RAS_PTR_W     = 5;
localparam LV_RAS_CKPT_W    = LV_RAS_PTR_W + LV_VA_W;

// Instruction cache
localparam LV_IC_BYTES      = 65536;
localparam LV_IC_WAYS       = 8;
localparam LV_IC_SETS       = 128;
localparam LV_IC_SET_W      = 7;
localparam LV_IC_LINE_BYTES = 64;
localparam LV_IC_TAG_W      = LV_PA_W - 12;
localparam LV_IC_MSHR_N     = 8;

// ITLB
localparam LV_ITLB_N        = 64;
localparam LV_ITLB_IDX_W    = 6;

// AXI4 read master
localparam LV_AXI_ID_W      = 3;
localparam LV_AXI_ADDR_W    = LV_PA_W;
localparam LV_AXI_DATA_W    = 128;
localparam LV_AXI_LEN_W     = 8;
localparam LV_AXI_SIZE_W    = 3;
localparam LV_AXI_BURST_W   = 2;
localparam LV_AXI_PROT_W    = 3;
localparam LV_AXI_RESP_W    = 2;

// Physical registers
localparam LV_PREG_INT_N    = 224;
localparam LV_PREG_FP_N     = 192;
localparam LV_PREG_W        = 8;
localparam LV_LREG_W        = 5;

// Predication
localparam LV_CRIT_N        = 128;
localparam LV_PRED_N        = 32;
localparam LV_GTAG_N        = 16;
localparam LV_GTAG_W        = 4;
localparam LV_BODY_MAX      = 32;

// Control registers
localparam LV_CSR_ADDR_W    = 12;

// Branch slot descriptor: valid, halfword offset, control-flow type, compressed
localparam LV_SI_W          = 9;
localparam LV_SI_VALID      = 8;
localparam LV_SI_OFF_HI     = 7;
localparam LV_SI_OFF_LO     = 4;
localparam LV_SI_CFI_HI     = 3;
localparam LV_SI_CFI_LO     = 1;
localparam LV_SI_RVC        = 0;

// Opaque prediction meta-data carried from prediction to training
localparam LV_BTB_META_W    = 8;
localparam LV_BPD_META_W    = 256;
