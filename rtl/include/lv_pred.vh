// =============================================================================
// lv_pred.vh : predication enumerations and widths
// =============================================================================

// Predication table
localparam LV_PRED_IDX_W     = 5;
localparam LV_PRED_PC_W      = 63;
localparam LV_PRED_CONF_W    = 6;
localparam LV_PRED_CONF_MAX  = 63;
localparam LV_PRED_CONF_HALF = 32;

// Confidence draw, decrement when the low LFSR byte is below the size code's threshold
localparam LV_PRED_LFSR_W    = 16;
localparam [LV_PRED_LFSR_W-1:0] LV_PRED_LFSR_SEED = 16'hACE1;
localparam LV_PRED_DRAW_W    = 8;
localparam LV_PRED_DRAW_K0   = 14;
localparam LV_PRED_DRAW_K1   = 30;
localparam LV_PRED_DRAW_K2   = 48;
localparam LV_PRED_DRAW_K3   = 69;

// Region register
localparam LV_PRED_CNT_W     = 7;
localparam LV_PRED_CNT_MAX   = 127;

// Training meta-data of one slot, written in p2
localparam LV_PRED_SM_W        = 8;
localparam LV_PRED_SM_HIT      = 0;
localparam LV_PRED_SM_ENTRY_LO = 1;
localparam LV_PRED_SM_ENTRY_HI = 5;
localparam LV_PRED_SM_DIR      = 6;
localparam LV_PRED_SM_GUARD    = 7;
localparam LV_PRED_META_W      = 16;

// Region fields of one instruction in the instruction buffer
localparam LV_PRED_RGN_W        = 8;
localparam LV_PRED_RGN_VALID    = 0;
localparam LV_PRED_RGN_ENTRY_LO = 1;
localparam LV_PRED_RGN_ENTRY_HI = 5;
localparam LV_PRED_RGN_GUARD    = 6;
localparam LV_PRED_RGN_JUMPER   = 7;
localparam LV_CRIT_IDX_MAX_W = 8;

// Convergence type of a table entry
localparam LV_CONV_W        = 2;
localparam LV_CONV_NONE     = 2'd0;
localparam LV_CONV_TYPE1    = 2'd1;
localparam LV_CONV_TYPE2    = 2'd2;
localparam LV_CONV_TYPE3    = 2'd3;

// Body-size code of a table entry
localparam LV_SIZE_W        = 2;

// Region status on the region-status port
localparam LV_RGN_CLOSED    = 1'b0;
localparam LV_RGN_DIVERGED  = 1'b1;

// Throttle state of a table entry
localparam LV_THR_W         = 3;
localparam LV_THR_NEUTRAL   = 3'd0;
localparam LV_THR_LGOOD     = 3'd1;
localparam LV_THR_GOOD      = 3'd2;
localparam LV_THR_LBAD      = 3'd3;
localparam LV_THR_BAD       = 3'd4;

// Region limits: a body past the programmed maximum plus the slack, or more
// body checkpoints than the maximum, ends the region diverged
localparam LV_BODY_SLACK    = 8;
localparam LV_RGN_UOP_MAX   = 48;
localparam LV_RGN_BR_MAX    = 8;
localparam LV_RGN_SIZE_W    = 6;

// End tags a decode group can carry
localparam LV_RGN_END_N     = 2;
