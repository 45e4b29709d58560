// =============================================================================
// lv_ctl.vh : control-register fields seen by the units
// =============================================================================

// Predication enable and region size
localparam LV_CTL_PRED_EN_RST  = 1'b1;
localparam LV_CTL_BODY_MAX_W   = 6;
localparam LV_CTL_BODY_MAX_MIN = 8;
localparam LV_CTL_BODY_MAX_MAX = 32;
localparam LV_CTL_BODY_MAX_RST = 32;

// Learner window in decoded instructions
localparam LV_CTL_LEARN_WIN_W   = 6;
localparam LV_CTL_LEARN_WIN_MIN = 8;
localparam LV_CTL_LEARN_WIN_MAX = 32;
localparam LV_CTL_LEARN_WIN_RST = 32;

// Critical-table clearing window, log2 of retired instructions
localparam LV_CTL_CRIT_WIN_W   = 5;
localparam LV_CTL_CRIT_WIN_MIN = 10;
localparam LV_CTL_CRIT_WIN_MAX = 20;
localparam LV_CTL_CRIT_WIN_RST = 14;

// Epoch length code, epoch = 4096 << code retired true-path instructions
localparam LV_CTL_EPOCH_W      = 3;
localparam LV_CTL_EPOCH_MIN    = 0;
localparam LV_CTL_EPOCH_MAX    = 4;
localparam LV_CTL_EPOCH_RST    = 2;

// Throttle threshold shift and reset period
localparam LV_CTL_THR_SHIFT_W   = 3;
localparam LV_CTL_THR_SHIFT_MIN = 1;
localparam LV_CTL_THR_SHIFT_MAX = 7;
localparam LV_CTL_THR_SHIFT_RST = 5;
localparam LV_CTL_THR_PERIOD_W   = 4;
localparam LV_CTL_THR_PERIOD_MIN = 1;
localparam LV_CTL_THR_PERIOD_MAX = 15;
localparam LV_CTL_THR_PERIOD_RST = 8;

// Micro-op cache enable
localparam LV_CTL_UOPC_EN_RST = 1'b1;
