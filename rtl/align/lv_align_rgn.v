// =============================================================================
// lv_align_rgn.v : region fields and jumper adoption in f2
// =============================================================================

module lv_align_rgn (
    clk,
    lv_load_f1,
    lv_rgn_valid_f1,
    lv_rgn_entry_f1,
    lv_rgn_guard_f1,
    lv_rgn_goff_f1,
    lv_rgn_jumper_f1,
    lv_rgn_joff_f1,
    lv_rgn_adopt_f1,
    lv_rgn_adopt_lo_f1,
    lv_rgn_adopt_hi_f1,
    lv_rgn_reconv_f1,
    lv_rgn_target_f1,
    lv_rgn_gpc_f1,
    lv_rgn_type3_f1,
    lv_rgn_grvc_f1,
    lv_join_f2,
    lv_join_guard_f2,
    lv_guard_at_f2,
    lv_rgn_jumper_f2,
    lv_pos_cause_f2,
    lv_pos_jal_f2,
    lv_pos_br_f2,
    lv_pos_target_f2,
    lv_pd_raw_target_f2,
    lv_pd_target_f2,
    lv_pd_jumper_f2,
    lv_wr_raw_target_f2,
    lv_wr_pred_target_f2,
    lv_wr_rgn_f2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HW = LV_FB_HW;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;

  input wire clk;
  input wire lv_load_f1;

  // Region fields of the block taken in f1
  input wire lv_rgn_valid_f1;
  input wire [LV_PRED_IDX_W-1:0] lv_rgn_entry_f1;
  input wire lv_rgn_guard_f1;
  input wire [OFF_W-1:0] lv_rgn_goff_f1;
  input wire lv_rgn_jumper_f1;
  input wire [OFF_W-1:0] lv_rgn_joff_f1;
  input wire lv_rgn_adopt_f1;
  input wire [END_W-1:0] lv_rgn_adopt_lo_f1;
  input wire [END_W-1:0] lv_rgn_adopt_hi_f1;
  input wire [LV_VA_W-1:0] lv_rgn_reconv_f1;
  input wire [LV_VA_W-1:0] lv_rgn_target_f1;
  input wire [LV_VA_W-1:0] lv_rgn_gpc_f1;
  input wire lv_rgn_type3_f1;
  input wire lv_rgn_grvc_f1;

  // f2 block and its predecode report
  input wire lv_join_f2;
  input wire lv_join_guard_f2;
  output wire [HW-1:0] lv_guard_at_f2;
  output wire lv_rgn_jumper_f2;
  input wire [HW-1:0] lv_pos_cause_f2;
  input wire [HW-1:0] lv_pos_jal_f2;
  input wire [HW-1:0] lv_pos_br_f2;
  input wire [HW*LV_VA_W-1:0] lv_pos_target_f2;
  input wire [LV_VA_W-1:0] lv_pd_raw_target_f2;
  output wire [LV_VA_W-1:0] lv_pd_target_f2;
  output wire lv_pd_jumper_f2;
  input wire [HW*LV_VA_W-1:0] lv_wr_raw_target_f2;
  output wire [HW*LV_VA_W-1:0] lv_wr_pred_target_f2;
  output wire [HW*LV_PRED_RGN_W-1:0] lv_wr_rgn_f2;

  // ===========================================================================
  // f2 register
  // ===========================================================================

  reg lv_valid_q;
  reg [LV_PRED_IDX_W-1:0] lv_entry_q;
  reg lv_guard_q;
  reg [OFF_W-1:0] lv_goff_q;
  reg lv_jumper_q;
  reg [OFF_W-1:0] lv_joff_q;
  reg lv_adopt_q;
  reg [END_W-1:0] lv_lo_q;
  reg [END_W-1:0] lv_hi_q;
  reg [LV_VA_W-1:0] lv_reconv_q;
  reg [LV_VA_W-1:0] lv_target_q;
  // Bit 0 of the guard PC is zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LV_VA_W-1:0] lv_gpc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg lv_type3_q;
  reg lv_grvc_q;

  // Loaded with the f2 payload and read only behind the f2 valid
  always @(posedge clk) begin
    if (lv_load_f1) begin
      lv_valid_q  <= lv_rgn_valid_f1;
      lv_entry_q  <= lv_rgn_entry_f1;
      lv_guard_q  <= lv_rgn_guard_f1;
      lv_goff_q   <= lv_rgn_goff_f1;
      lv_jumper_q <= lv_rgn_jumper_f1;
      lv_joff_q   <= lv_rgn_joff_f1;
      lv_adopt_q  <= lv_rgn_adopt_f1;
      lv_lo_q     <= lv_rgn_adopt_lo_f1;
      lv_hi_q     <= lv_rgn_adopt_hi_f1;
      lv_reconv_q <= lv_rgn_reconv_f1;
      lv_target_q <= lv_rgn_target_f1;
      lv_gpc_q    <= lv_rgn_gpc_f1;
      lv_type3_q  <= lv_rgn_type3_f1;
      lv_grvc_q   <= lv_rgn_grvc_f1;
    end
  end

  assign lv_rgn_jumper_f2 = lv_valid_q && lv_jumper_q;

  // Start of the other path, the guard's fall-through for type 3, from flops
  function [LV_VA_W - 1-1:0] inc_hw;
    input [LV_VA_W - 1-1:0] x;
    reg run;
    reg [LV_VA_W - 1-1:0] below;
    integer k;
    begin
      run = 1'b1;
      for (k = 0; k < LV_VA_W - 1; k = k + 1) begin
        if (k % 8 == 0) run = 1'b1;
        below[k] = run;
        run = run & x[k];
      end
      inc_hw = x;
      run = 1'b1;
      for (k = 0; k < LV_VA_W - 1; k = k + 1) begin
        if ((k % 8 == 0) && (k > 0)) run = run & (&x[k-8+:8]);
        inc_hw[k] = x[k] ^ (run & below[k]);
      end
    end
  endfunction

  wire [LV_VA_W-2:0] lv_gsum = inc_hw(
      lv_grvc_q ? lv_gpc_q[LV_VA_W-1:1] : {lv_gpc_q[LV_VA_W-1:2], 1'b1}
  );
  wire [LV_VA_W-1:0] lv_fall = lv_grvc_q ? {lv_gsum, 1'b0} : {lv_gsum[LV_VA_W-2:1], lv_gpc_q[1], 1'b0};
  wire [LV_VA_W-1:0] lv_other = lv_type3_q ? lv_fall : lv_target_q;

  // ===========================================================================
  // Adoption of a direct jump to the reconvergence point
  // ===========================================================================

  // Each position compares its own encoded target with the reconvergence
  // point, so only the redirect cause remains behind the predecode.
  wire [HW-1:0] lv_fit;
  wire [HW-1:0] lv_adopt_at = lv_fit & lv_pos_cause_f2;
  wire lv_adopt = |lv_adopt_at;

  assign lv_pd_jumper_f2 = lv_adopt;
  assign lv_pd_target_f2 = lv_adopt ? lv_other : lv_pd_raw_target_f2;

  // ===========================================================================
  // Fields of each instruction
  // ===========================================================================

  genvar gi;
  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_pos
      wire lv_joined = (gi == 0) && lv_join_f2;
      wire lv_redirect = lv_pos_cause_f2[gi] && !lv_joined;
      wire lv_flag_jumper = lv_jumper_q && (lv_joff_q == gi[OFF_W-1:0]) && !lv_redirect;

      // The guard slot is dropped when predecode finds no conditional branch
      // there (code rewritten under FENCE.I), or redirects at it, because the
      // replay of that redirect opens no region either.
      wire lv_at_guard = lv_guard_q && (lv_goff_q == gi[OFF_W-1:0]);
      wire lv_flag_guard = lv_at_guard && lv_pos_br_f2[gi] && !lv_redirect;
      wire lv_drop_guard = lv_at_guard && !lv_joined && !lv_flag_guard;

      // A guard that straddles is held with its flag and flagged when it is
      // joined, unless predecode then finds it changed
      wire lv_flag_joined = lv_joined && lv_join_guard_f2 && !lv_pos_cause_f2[gi];
      assign lv_guard_at_f2[gi] = lv_valid_q && lv_at_guard;

      assign lv_fit[gi] = lv_valid_q && lv_adopt_q && lv_pos_jal_f2[gi] &&
          ({1'b0, gi[OFF_W-1:0]} >= lv_lo_q) && ({1'b0, gi[OFF_W-1:0]} < lv_hi_q) &&
          (lv_pos_target_f2[gi*LV_VA_W+:LV_VA_W] == lv_reconv_q);

      assign lv_wr_pred_target_f2[gi*LV_VA_W+:LV_VA_W] = lv_adopt_at[gi] ? lv_other :
          lv_wr_raw_target_f2[gi*LV_VA_W+:LV_VA_W];

      // A joined straddler belongs to the older block and carries no flag but
      // its held guard flag
      assign lv_wr_rgn_f2[gi*LV_PRED_RGN_W+LV_PRED_RGN_VALID] = lv_valid_q && !lv_drop_guard;
      assign lv_wr_rgn_f2[gi*LV_PRED_RGN_W+LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W] = lv_entry_q;
      assign lv_wr_rgn_f2[gi*LV_PRED_RGN_W+LV_PRED_RGN_GUARD] = lv_valid_q &&
          ((!lv_joined && lv_flag_guard) || lv_flag_joined);
      assign lv_wr_rgn_f2[gi*LV_PRED_RGN_W+LV_PRED_RGN_JUMPER] = lv_valid_q && !lv_joined &&
          (lv_flag_jumper || lv_adopt_at[gi]);
    end
  endgenerate

endmodule
