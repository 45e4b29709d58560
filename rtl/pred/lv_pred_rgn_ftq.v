// =============================================================================
// lv_pred_rgn_ftq.v : region state of FTQ entries and predecode replay
// =============================================================================

module lv_pred_rgn_ftq (
    clk,
    rst_n,
    lv_flush_all,
    lv_pc,
    lv_target,
    lv_reconv,
    lv_type,
    lv_back,
    lv_kill_q,
    lv_limit_hw,
    lv_live_p1,
    lv_idx_p1,
    lv_live_p2,
    lv_idx_p2,
    lv_in_rgn,
    lv_opened,
    lv_upd,
    lv_jump,
    lv_cover,
    lv_grvc,
    lv_goff,
    lv_joff,
    lv_coff_p2,
    lv_rgn_entry_p2,
    lv_p2_kept,
    lv_open_kill,
    lv_open_q,
    lv_entry_q,
    lv_other_q,
    lv_glen_q,
    lv_cnt_q,
    lv_type23_q,
    lv_type3_q,
    lv_back_q,
    lv_gpc_q,
    lv_tgt_q,
    lv_reconv_q,
    lv_rs_in,
    lv_rs_off,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_jumper_f2,
    lv_pd_act,
    lv_x_open,
    lv_x_gv,
    lv_x_jv,
    lv_x_cnt,
    lv_b_entry,
    lv_b_other,
    lv_b_glen,
    lv_rgn_kill,
    lv_al_idx_f1,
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
    lv_rgn_grvc_f1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_ctl.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_PRED_N;
  localparam IDX_W = LV_PRED_IDX_W;
  localparam PC_W = LV_PRED_PC_W;
  localparam CNT_W = LV_PRED_CNT_W;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam LIM_W = CNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;

  // Table
  input wire [N*PC_W-1:0] lv_pc;
  input wire [N*PC_W-1:0] lv_target;
  input wire [N*PC_W-1:0] lv_reconv;
  input wire [N*LV_CONV_W-1:0] lv_type;
  input wire [N-1:0] lv_back;
  input wire [N-1:0] lv_kill_q;
  input wire [LIM_W-1:0] lv_limit_hw;

  // p2 block and its region update
  input wire lv_live_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire lv_live_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  input wire lv_in_rgn;
  input wire lv_opened;
  input wire lv_upd;
  input wire lv_jump;
  input wire lv_cover;
  input wire lv_grvc;
  input wire [OFF_W-1:0] lv_goff;
  input wire [OFF_W-1:0] lv_joff;
  input wire [OFF_W-1:0] lv_coff_p2;
  input wire [IDX_W-1:0] lv_rgn_entry_p2;
  input wire lv_p2_kept;
  input wire lv_open_kill;

  // Region register
  input wire lv_open_q;
  input wire [IDX_W-1:0] lv_entry_q;
  input wire lv_other_q;
  input wire lv_glen_q;
  input wire [CNT_W-1:0] lv_cnt_q;
  input wire lv_type23_q;
  input wire lv_type3_q;
  input wire lv_back_q;
  input wire [PC_W-1:0] lv_gpc_q;
  input wire [PC_W-1:0] lv_tgt_q;
  input wire [PC_W-1:0] lv_reconv_q;
  input wire lv_rs_in;
  input wire [OFF_W-1:0] lv_rs_off;

  // Predecode redirect
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [OFF_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire lv_pd_jumper_f2;

  // Replay of the redirected block
  output wire lv_pd_act;
  output wire lv_x_open;
  output wire lv_x_gv;
  output wire lv_x_jv;
  output wire [CNT_W-1:0] lv_x_cnt;
  output wire [IDX_W-1:0] lv_b_entry;
  output wire lv_b_other;
  output wire lv_b_glen;
  output wire lv_rgn_kill;

  // Region fields of the block the aligner takes
  input wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  output wire lv_rgn_valid_f1;
  output wire [IDX_W-1:0] lv_rgn_entry_f1;
  output wire lv_rgn_guard_f1;
  output wire [OFF_W-1:0] lv_rgn_goff_f1;
  output wire lv_rgn_jumper_f1;
  output wire [OFF_W-1:0] lv_rgn_joff_f1;
  output wire lv_rgn_adopt_f1;
  output wire [END_W-1:0] lv_rgn_adopt_lo_f1;
  output wire [END_W-1:0] lv_rgn_adopt_hi_f1;
  output wire [LV_VA_W-1:0] lv_rgn_reconv_f1;
  output wire [LV_VA_W-1:0] lv_rgn_target_f1;
  output wire [LV_VA_W-1:0] lv_rgn_gpc_f1;
  output wire lv_rgn_type3_f1;
  output wire lv_rgn_grvc_f1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function [PC_W-1:0] pick_pc;
    input [N*PC_W-1:0] vec;
    input [IDX_W-1:0] idx;
    begin
      pick_pc = vec[idx*PC_W+:PC_W];
    end
  endfunction

  function [CNT_W-1:0] cnt_add;
    input [CNT_W-1:0] count;
    input [END_W-1:0] hw;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(CNT_W + 1 - END_W) {1'b0}}, hw};
      cnt_add = sum[CNT_W] ? LV_PRED_CNT_MAX[CNT_W-1:0] : sum[CNT_W-1:0];
    end
  endfunction

  function is_type23;
    input [LV_CONV_W-1:0] kind;
    begin
      is_type23 = (kind == LV_CONV_TYPE2) || (kind == LV_CONV_TYPE3);
    end
  endfunction

  // ===========================================================================
  // Region state of the FTQ entries
  // ===========================================================================

  reg [LV_FTQ_N-1:0] lv_a_rgn_q;
  reg [LV_FTQ_N-1:0] lv_a_open_q;
  reg [LV_FTQ_N-1:0] lv_a_other_q;
  reg [LV_FTQ_N-1:0] lv_a_glen_q;
  reg [LV_FTQ_N-1:0] lv_a_gv_q;
  reg [LV_FTQ_N-1:0] lv_a_jv_q;
  reg [LV_FTQ_N-1:0] lv_a_cv_q;
  reg [IDX_W-1:0] lv_a_entry_q[0:LV_FTQ_N-1];
  reg [CNT_W-1:0] lv_a_cnt_q[0:LV_FTQ_N-1];
  reg [OFF_W-1:0] lv_a_goff_q[0:LV_FTQ_N-1];
  reg [OFF_W-1:0] lv_a_joff_q[0:LV_FTQ_N-1];
  reg [OFF_W-1:0] lv_a_coff_q[0:LV_FTQ_N-1];

  // ===========================================================================
  // Predecode replay, one cycle after the redirect
  // ===========================================================================

  // The redirect is registered first, which keeps the replay off the predecode
  // path. The first block after the redirect reaches p2 two cycles later still.
  reg lv_pd_q;
  reg [LV_FTQ_IDX_W-1:0] lv_pd_idx_q;
  reg [OFF_W-1:0] lv_pd_off_q;
  reg lv_pd_rvc_q;
  reg lv_pd_jumper_q;

  assign lv_pd_act = lv_pd_q && !lv_flush_all;

  // Indices past the last FTQ entry read row 0. The FTQ never sends one, and
  // the clamp keeps every read defined for the equivalence checker.
  wire lv_pd_in = lv_pd_idx_q < LV_FTQ_N[LV_FTQ_IDX_W-1:0];
  wire lv_al_in = lv_al_idx_f1 < LV_FTQ_N[LV_FTQ_IDX_W-1:0];
  wire [LV_FTQ_IDX_W-1:0] lv_pd_row = lv_pd_in ? lv_pd_idx_q : {LV_FTQ_IDX_W{1'b0}};
  wire [LV_FTQ_IDX_W-1:0] lv_al_row = lv_al_in ? lv_al_idx_f1 : {LV_FTQ_IDX_W{1'b0}};

  wire lv_b_open = lv_a_open_q[lv_pd_row];
  assign lv_b_other = lv_a_other_q[lv_pd_row];
  assign lv_b_glen  = lv_a_glen_q[lv_pd_row];
  wire lv_b_gv = lv_a_gv_q[lv_pd_row];
  wire lv_b_jv = lv_a_jv_q[lv_pd_row];
  wire lv_b_cv = lv_a_cv_q[lv_pd_row];
  assign lv_b_entry = lv_a_entry_q[lv_pd_row];
  wire [CNT_W-1:0] lv_b_cnt = lv_a_cnt_q[lv_pd_row];
  wire [OFF_W-1:0] lv_b_goff = lv_a_goff_q[lv_pd_row];
  wire [OFF_W-1:0] lv_b_joff = lv_a_joff_q[lv_pd_row];
  wire [OFF_W-1:0] lv_b_coff = lv_a_coff_q[lv_pd_row];

  assign lv_x_gv = lv_b_gv && (lv_b_goff < lv_pd_off_q);
  assign lv_x_jv = (lv_b_jv && (lv_b_joff < lv_pd_off_q)) || lv_pd_jumper_q;
  wire [OFF_W-1:0] lv_x_joff = lv_pd_jumper_q ? lv_pd_off_q : lv_b_joff;
  wire lv_x_cv = lv_b_cv && (lv_b_coff <= lv_pd_off_q);
  wire lv_x_rgn = lv_b_open || lv_x_gv;
  wire [END_W-1:0] lv_x_end = {1'b0, lv_pd_off_q} + (lv_pd_rvc_q ? 5'd1 : 5'd2);
  wire [END_W-1:0] lv_x_start = lv_x_gv ? ({1'b0, lv_b_goff} + (lv_b_glen ? 5'd1 : 5'd2)) : {END_W{1'b0}};
  wire [END_W-1:0] lv_x_span = (lv_x_end > lv_x_start) ? (lv_x_end - lv_x_start) : {END_W{1'b0}};
  assign lv_x_cnt = cnt_add(lv_x_gv ? {CNT_W{1'b0}} : lv_b_cnt, lv_x_span);

  // The limit check is rearranged against the registered end, so that only
  // short compares follow the entry read. A saturated count of 127 passes
  // every limit of 127 or more.
  wire lv_x_sat_ok = lv_limit_hw >= LV_PRED_CNT_MAX[LIM_W-1:0];
  wire lv_x_end_in = {{(LIM_W - END_W) {1'b0}}, lv_x_end} <= lv_limit_hw;
  wire [LIM_W-1:0] lv_x_room = lv_limit_hw - {{(LIM_W - END_W) {1'b0}}, lv_x_end};
  wire [END_W-1:0] lv_x_over = lv_x_end - lv_limit_hw[END_W-1:0];
  wire [END_W-1:0] lv_x_gstart = {1'b0, lv_b_goff} + (lv_b_glen ? 5'd1 : 5'd2);
  wire lv_x_fit_g = lv_x_end_in || (lv_x_over <= lv_x_gstart);
  wire lv_x_fit_b = lv_x_sat_ok || (lv_x_end_in && ({1'b0, lv_b_cnt} <= lv_x_room));
  assign lv_x_open = lv_x_rgn && !lv_x_cv && (lv_x_gv ? lv_x_fit_g : lv_x_fit_b);

  // ===========================================================================
  // Learner write to the entry of the open region
  // ===========================================================================

  wire lv_pd_kill = lv_x_open && lv_kill_q[lv_b_entry];
  assign lv_rgn_kill = lv_pd_act ? lv_pd_kill : lv_open_kill;

  // ===========================================================================
  // Region fields for the aligner
  // ===========================================================================

  // A block the aligner takes in its p2 cycle gets the region register, and one
  // taken in its p1 cycle the same without adoption. Neither can hold a guard or
  // a jumper, because p2 no longer changes the prediction of a block already sent.
  wire lv_f1_p2 = lv_live_p2 && (lv_idx_p2 == lv_al_idx_f1);
  wire lv_f1_p1 = lv_live_p1 && (lv_idx_p1 == lv_al_idx_f1) && !lv_f1_p2;
  wire lv_f1_reg = lv_f1_p2 || lv_f1_p1;

  wire [IDX_W-1:0] lv_c_entry = lv_f1_reg ? lv_entry_q : lv_a_entry_q[lv_al_row];
  wire lv_c_rgn = lv_f1_reg ? lv_open_q : lv_a_rgn_q[lv_al_row];
  wire lv_c_open = lv_f1_reg ? lv_open_q : lv_a_open_q[lv_al_row];
  wire lv_c_other = lv_f1_reg ? lv_other_q : lv_a_other_q[lv_al_row];
  wire lv_c_gv = !lv_f1_reg && lv_a_gv_q[lv_al_row];
  wire lv_c_jv = !lv_f1_reg && lv_a_jv_q[lv_al_row];
  wire lv_c_cv = lv_f1_reg ? lv_rs_in : lv_a_cv_q[lv_al_row];
  wire [OFF_W-1:0] lv_c_goff = lv_a_goff_q[lv_al_row];
  wire [OFF_W-1:0] lv_c_coff = lv_f1_reg ? lv_rs_off : lv_a_coff_q[lv_al_row];

  wire [LV_CONV_W-1:0] lv_c_type = lv_type[lv_c_entry*LV_CONV_W+:LV_CONV_W];
  wire lv_c_t23 = lv_f1_reg ? (lv_type23_q && !lv_back_q) : (is_type23(
      lv_c_type
  ) && !lv_back[lv_c_entry]);

  assign lv_rgn_valid_f1 = lv_c_rgn;
  assign lv_rgn_entry_f1 = lv_c_entry;
  assign lv_rgn_guard_f1 = lv_c_gv;
  assign lv_rgn_goff_f1 = lv_c_goff;
  assign lv_rgn_jumper_f1 = lv_c_jv;
  assign lv_rgn_joff_f1 = lv_a_joff_q[lv_al_row];
  assign lv_rgn_adopt_f1 = !lv_f1_p1 && lv_c_t23 && ((lv_c_open && !lv_c_other) ||
      (!lv_c_open && lv_c_gv && (lv_c_type == LV_CONV_TYPE2)));
  assign lv_rgn_adopt_lo_f1 = lv_c_open ? {END_W{1'b0}} : ({1'b0, lv_c_goff} + 1'b1);
  assign lv_rgn_adopt_hi_f1 = lv_c_cv ? {1'b0, lv_c_coff} : LV_FB_HW[END_W-1:0];
  assign lv_rgn_reconv_f1 = {(lv_f1_reg ? lv_reconv_q : pick_pc(lv_reconv, lv_c_entry)), 1'b0};
  assign lv_rgn_target_f1 = {(lv_f1_reg ? lv_tgt_q : pick_pc(lv_target, lv_c_entry)), 1'b0};
  assign lv_rgn_gpc_f1 = {(lv_f1_reg ? lv_gpc_q : pick_pc(lv_pc, lv_c_entry)), 1'b0};
  assign lv_rgn_type3_f1 = lv_f1_reg ? lv_type3_q : (lv_c_type == LV_CONV_TYPE3);
  assign lv_rgn_grvc_f1 = lv_f1_reg ? lv_glen_q : lv_a_glen_q[lv_al_row];

  // ===========================================================================
  // Registers
  // ===========================================================================

  wire lv_p2_wr = lv_live_p2 && !lv_flush_all;
  wire lv_pd_kept = !lv_pd_kill;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_pd_q        <= 1'b0;
      lv_pd_idx_q    <= {LV_FTQ_IDX_W{1'b0}};
      lv_pd_off_q    <= {OFF_W{1'b0}};
      lv_pd_rvc_q    <= 1'b0;
      lv_pd_jumper_q <= 1'b0;
      lv_a_rgn_q     <= {LV_FTQ_N{1'b0}};
      lv_a_open_q    <= {LV_FTQ_N{1'b0}};
      lv_a_other_q   <= {LV_FTQ_N{1'b0}};
      lv_a_glen_q    <= {LV_FTQ_N{1'b0}};
      lv_a_gv_q      <= {LV_FTQ_N{1'b0}};
      lv_a_jv_q      <= {LV_FTQ_N{1'b0}};
      lv_a_cv_q      <= {LV_FTQ_N{1'b0}};
    end else begin
      lv_pd_q        <= lv_pd_valid_f2 && !lv_flush_all;
      lv_pd_idx_q    <= lv_pd_idx_f2;
      lv_pd_off_q    <= lv_pd_off_f2;
      lv_pd_rvc_q    <= lv_pd_rvc_f2;
      lv_pd_jumper_q <= lv_pd_jumper_f2;
      // Entry fields, written in p2 and rewritten by a replay
      if (lv_flush_all) begin
        lv_a_rgn_q  <= {LV_FTQ_N{1'b0}};
        lv_a_open_q <= {LV_FTQ_N{1'b0}};
        lv_a_gv_q   <= {LV_FTQ_N{1'b0}};
        lv_a_jv_q   <= {LV_FTQ_N{1'b0}};
        lv_a_cv_q   <= {LV_FTQ_N{1'b0}};
      end else begin
        // Clear first, so that a block written at the same edge keeps the
        // fields of its own write. A block with a guard flag keeps them too,
        // because p2 has already forced that guard and left it out of the
        // history, so decode must still find the guard when it is fetched.
        for (i = 0; i < LV_FTQ_N; i = i + 1) begin
          if (lv_rgn_kill && lv_kill_q[lv_a_entry_q[i]] && !lv_a_gv_q[i]) begin
            lv_a_rgn_q[i]  <= 1'b0;
            lv_a_open_q[i] <= 1'b0;
            lv_a_jv_q[i]   <= 1'b0;
            lv_a_cv_q[i]   <= 1'b0;
          end
        end
        if (lv_p2_wr) begin
          lv_a_rgn_q[lv_idx_p2]   <= lv_in_rgn && lv_p2_kept;
          lv_a_open_q[lv_idx_p2]  <= lv_open_q && lv_p2_kept;
          lv_a_other_q[lv_idx_p2] <= lv_other_q;
          lv_a_glen_q[lv_idx_p2]  <= lv_opened ? lv_grvc : lv_glen_q;
          lv_a_gv_q[lv_idx_p2]    <= lv_opened && lv_upd && lv_p2_kept;
          lv_a_jv_q[lv_idx_p2]    <= lv_jump && lv_upd && lv_p2_kept;
          lv_a_cv_q[lv_idx_p2]    <= lv_cover && lv_in_rgn && lv_p2_kept;
        end
        if (lv_pd_act) begin
          lv_a_rgn_q[lv_pd_idx_q]  <= lv_x_rgn && lv_pd_kept;
          lv_a_open_q[lv_pd_idx_q] <= lv_b_open && lv_pd_kept;
          lv_a_gv_q[lv_pd_idx_q]   <= lv_x_gv && lv_pd_kept;
          lv_a_jv_q[lv_pd_idx_q]   <= lv_x_jv && lv_pd_kept;
          lv_a_cv_q[lv_pd_idx_q]   <= lv_x_cv && lv_pd_kept;
        end
      end
    end
  end

  // Data fields, read only behind the flags above
  always @(posedge clk) begin
    if (lv_p2_wr) begin
      lv_a_entry_q[lv_idx_p2] <= lv_rgn_entry_p2;
      lv_a_cnt_q[lv_idx_p2]   <= lv_cnt_q;
      lv_a_goff_q[lv_idx_p2]  <= lv_goff;
      lv_a_joff_q[lv_idx_p2]  <= lv_joff;
      lv_a_coff_q[lv_idx_p2]  <= lv_coff_p2;
    end
    if (lv_pd_act) begin
      lv_a_joff_q[lv_pd_idx_q] <= lv_x_joff;
    end
  end

endmodule
