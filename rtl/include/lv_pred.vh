// =============================================================================
// lv_pred.vh : predication enumerations and widths
// =============================================================================

// Predication table
localparam LV_PRED_IDX_W    = 5;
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
