// =============================================================================
// lv_icache.vh : states of the demand fetch at the head of f1
// =============================================================================

localparam LV_IC_F1_STATE_W = 2;
localparam LV_IC_F1_LOOKUP  = 2'd0;
localparam LV_IC_F1_TLB     = 2'd1;
localparam LV_IC_F1_WAIT    = 2'd2;
localparam LV_IC_F1_REPLAY  = 2'd3;
