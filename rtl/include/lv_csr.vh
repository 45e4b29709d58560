// =============================================================================
// lv_csr.vh : control-register and performance-counter map
// =============================================================================

// Port, address width in lv_params.vh
localparam LV_CSR_DATA_W = 64;

// Control registers
localparam LV_CSR_CTL_N          = 8;
localparam LV_CSR_CTL_PRED_EN    = 12'h000;
localparam LV_CSR_CTL_BODY_MAX   = 12'h001;
localparam LV_CSR_CTL_LEARN_WIN  = 12'h002;
localparam LV_CSR_CTL_CRIT_WIN   = 12'h003;
localparam LV_CSR_CTL_EPOCH_LEN  = 12'h004;
localparam LV_CSR_CTL_THR_SHIFT  = 12'h005;
localparam LV_CSR_CTL_THR_PERIOD = 12'h006;
localparam LV_CSR_CTL_UOPC_EN    = 12'h007;

// Performance counters, address = base + index
localparam LV_CSR_CNT_BASE         = 12'h100;
localparam LV_CSR_CNT_N            = 33;
localparam LV_CSR_CNT_IDX_W        = 6;
localparam LV_CSR_CNT_INC_W        = 6;
localparam LV_CSR_EVT_UOP_W        = 3;
localparam LV_CSR_CNT_CYCLES       = 0;
localparam LV_CSR_CNT_DISPATCHED   = 1;
localparam LV_CSR_CNT_RETIRED      = 2;
localparam LV_CSR_CNT_FETCH        = 3;
localparam LV_CSR_CNT_MIS_COND     = 4;
localparam LV_CSR_CNT_MIS_IND      = 5;
localparam LV_CSR_CNT_MIS_RET      = 6;
localparam LV_CSR_CNT_RDR_BE       = 7;
localparam LV_CSR_CNT_RDR_RES      = 8;
localparam LV_CSR_CNT_RDR_PD       = 9;
localparam LV_CSR_CNT_RDR_P2       = 10;
localparam LV_CSR_CNT_RDR_P1       = 11;
localparam LV_CSR_CNT_FLUSH        = 12;
localparam LV_CSR_CNT_IC_MISS      = 13;
localparam LV_CSR_CNT_IC_PREFETCH  = 14;
localparam LV_CSR_CNT_ITLB_MISS    = 15;
localparam LV_CSR_CNT_STALL_BE     = 16;
localparam LV_CSR_CNT_STALL_PREG   = 17;
localparam LV_CSR_CNT_STALL_CKPT   = 18;
localparam LV_CSR_CNT_STALL_GTAG   = 19;
localparam LV_CSR_CNT_RGN_OPEN     = 20;
localparam LV_CSR_CNT_RGN_CLOSE    = 21;
localparam LV_CSR_CNT_RGN_DIV      = 22;
localparam LV_CSR_CNT_FALSE_PATH   = 23;
localparam LV_CSR_CNT_FLUSH_AVOID  = 24;
localparam LV_CSR_CNT_THR_MOVE     = 25;
localparam LV_CSR_CNT_UC_HIT       = 26;
localparam LV_CSR_CNT_UC_MISS      = 27;
localparam LV_CSR_CNT_UC_BLK_CACHE = 28;
localparam LV_CSR_CNT_UC_BLK_FETCH = 29;
localparam LV_CSR_CNT_UC_BUILD     = 30;
localparam LV_CSR_CNT_UC_DROP      = 31;
localparam LV_CSR_CNT_UC_INVAL     = 32;
