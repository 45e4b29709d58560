// =============================================================================
// lv_ctl.vh : control-register fields seen by the units
// =============================================================================

// Predication enable and region size
localparam LV_CTL_BODY_MAX_W   = 6;
localparam LV_CTL_BODY_MAX_MIN = 8;
localparam LV_CTL_BODY_MAX_MAX = 32;

// Learner window in decoded instructions
localparam LV_CTL_LEARN_WIN_W   = 6;
localparam LV_CTL_LEARN_WIN_MIN = 8;
localparam LV_CTL_LEARN_WIN_MAX = 32;

// Critical-table clearing window, log2 of retired instructions
localparam LV_CTL_CRIT_WIN_W   = 5;
localparam LV_CTL_CRIT_WIN_MIN = 10;
localparam LV_CTL_CRIT_WIN_MAX = 20;

// Epoch length code, epoch = 4096 << code retired true-path instructions
localparam LV_CTL_EPOCH_W      = 3;
localparam LV_CTL_EPOCH_MAX    = 4;

// Throttle threshold shift and reset period
localparam LV_CTL_THR_SHIFT_W  = 3;
localparam LV_CTL_THR_PERIOD_W = 4;
