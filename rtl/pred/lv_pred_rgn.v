// =============================================================================
// lv_pred_rgn.v : region steering in p2 and region state of FTQ entries
// =============================================================================

module lv_pred_rgn (
    clk,
    rst_n,
    lv_flush_all,
    lv_kill,
    lv_pc,
    lv_target,
    lv_reconv,
    lv_type,
    lv_back,
    lv_ctl_body_max,
    lv_live_p1,
    lv_idx_p1,
    lv_live_p2,
    lv_upd_p2,
    lv_final_p2,
    lv_bp_pc_p0,
    lv_slot_p1,
    lv_tgts_p1,
    lv_target_p1,
    lv_bpd_taken_p2,
    lv_hit_p2,
    lv_sel_p2,
    lv_appl_p2,
    lv_tfirst_p2,
    lv_p2_taken,
    lv_p2_tslot,
    lv_p2_end,
    lv_pred_force_p2,
    lv_pred_guard_dir_p2,
    lv_pred_guard_tgt_p2,
    lv_pred_jcand_p2,
    lv_pred_jtarget_p2,
    lv_pred_gmoved_p2,
    lv_pred_jmoved_p2,
    lv_pred_noshift_p2,
    lv_pred_meta_p2,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_jumper_f2,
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
  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam LIM_W = CNT_W + 1;
  localparam LOW_W = 32;
  localparam HI_W = PC_W - OFF_W;
  localparam PAGE_HW_W = 11;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;

  // Table
  input wire [N-1:0] lv_kill;
  input wire [N*PC_W-1:0] lv_pc;
  input wire [N*PC_W-1:0] lv_target;
  input wire [N*PC_W-1:0] lv_reconv;
  input wire [N*LV_CONV_W-1:0] lv_type;
  input wire [N-1:0] lv_back;
  input wire [LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;

  // Prediction pipeline
  input wire lv_live_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire lv_live_p2;
  input wire lv_upd_p2;
  input wire lv_final_p2;
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [SLOTS_W-1:0] lv_slot_p1;
  input wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_tgts_p1;
  input wire [LV_VA_W-1:0] lv_target_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  input wire [LV_FB_SLOTS-1:0] lv_hit_p2;
  input wire [LV_FB_SLOTS*N-1:0] lv_sel_p2;
  input wire [LV_FB_SLOTS-1:0] lv_appl_p2;
  input wire [LV_FB_SLOTS-1:0] lv_tfirst_p2;
  input wire lv_p2_taken;
  input wire lv_p2_tslot;
  input wire [END_W-1:0] lv_p2_end;

  // Steering of the p2 block
  output wire [LV_FB_SLOTS-1:0] lv_pred_force_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  output wire [LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  output wire [LV_VA_W-1:0] lv_pred_jtarget_p2;
  output wire lv_pred_gmoved_p2;
  output wire lv_pred_jmoved_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  output wire [LV_PRED_META_W-1:0] lv_pred_meta_p2;

  // Predecode redirect
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [OFF_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire lv_pd_jumper_f2;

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

  // One-hot select by an entry vector
  function [PC_W-1:0] sel_pc;
    input [N*PC_W-1:0] vec;
    input [N-1:0] sel;
    integer k;
    begin
      sel_pc = {PC_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        sel_pc = sel_pc | ({PC_W{sel[k]}} & vec[k*PC_W+:PC_W]);
      end
    end
  endfunction

  function [IDX_W-1:0] sel_index;
    input [N-1:0] sel;
    integer k;
    begin
      sel_index = {IDX_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (sel[k]) sel_index = sel_index | k[IDX_W-1:0];
      end
    end
  endfunction

  // PC incrementer
  `include "lv_pc_inc.vh"

  // Guard fall-through, the guard PC plus one or two halfwords. The upper
  // half is incremented beside the lower half and chosen by its carry, because
  // synthesis builds a single increment as one long carry chain.
  function [PC_W-1:0] fall_through;
    input [PC_W-1:0] guard_pc;
    input guard_rvc;
    reg [LOW_W:0] low;
    reg [PC_W-LOW_W-1:0] high;
    begin
      low = {1'b0, guard_pc[LOW_W-1:0]} + {{(LOW_W - 1) {1'b0}}, (guard_rvc ? 2'd1 : 2'd2)};
      high = guard_pc[PC_W-1:LOW_W] + 1'b1;
      fall_through = {(low[LOW_W] ? high : guard_pc[PC_W-1:LOW_W]), low[LOW_W-1:0]};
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

  // Position of a reconvergence PC in the block's 16 halfwords, as the in-block
  // bit above the halfword offset
  function [OFF_W:0] reconv_pos;
    input [PC_W-1:0] pc;
    input [HI_W-1:0] hi;
    input [HI_W-1:0] hi1;
    input [OFF_W-1:0] lo;
    reg ge;
    begin
      ge = pc[OFF_W-1:0] >= lo;
      reconv_pos = {
        ((pc[PC_W-1:OFF_W] == hi) && ge) || ((pc[PC_W-1:OFF_W] == hi1) && !ge), pc[OFF_W-1:0] - lo
      };
    end
  endfunction

  // Region step of one p2 block: cover bit, over-limit bit and the new count.
  // The range stops at the fall-through end, so a reconvergence PC in the
  // second half of a straddling taken slot never closes the region.
  function [CNT_W+1:0] region_step;
    input [OFF_W:0] pos;
    input [END_W-1:0] start;
    input [CNT_W-1:0] base;
    input [END_W-1:0] blk_end;
    input [END_W-1:0] ft_end;
    input [LIM_W-1:0] limit_hw;
    reg [END_W-1:0] span;
    reg [CNT_W-1:0] count;
    reg covered;
    begin
      span = (blk_end > start) ? (blk_end - start) : {END_W{1'b0}};
      count = cnt_add(base, span);
      covered = pos[OFF_W] && ({1'b0, pos[OFF_W-1:0]} >= start) && ({1'b0, pos[OFF_W-1:0]} < blk_end) &&
          ({1'b0, pos[OFF_W-1:0]} < ft_end);
      region_step = {covered, {1'b0, count} > limit_hw, count};
    end
  endfunction

  // ===========================================================================
  // Region register
  // ===========================================================================

  reg lv_open_q;
  reg [IDX_W-1:0] lv_entry_q;

  // A learner write ends the open region of its entry a cycle after the write,
  // to keep the entry search off the 48 FTQ entries' fields.
  reg [N-1:0] lv_kill_q;
  reg lv_other_q;
  reg lv_glen_q;
  reg [CNT_W-1:0] lv_cnt_q;

  // Descriptor of the open region, copied at the open or reloaded after a replay
  reg lv_type23_q;
  reg lv_type3_q;
  reg lv_back_q;
  reg [PC_W-1:0] lv_gpc_q;
  reg [PC_W-1:0] lv_tgt_q;
  reg [PC_W-1:0] lv_reconv_q;
  reg [PC_W-1:0] lv_ostart_q;
  reg lv_reload_q;

  wire [CNT_W-1:0] lv_limit = {{(CNT_W - LV_CTL_BODY_MAX_W) {1'b0}}, lv_ctl_body_max} +
      LV_BODY_SLACK[CNT_W-1:0];
  wire [LIM_W-1:0] lv_limit_hw = {lv_limit, 1'b0};

  // ===========================================================================
  // p1, copy of the block for p2
  // ===========================================================================

  // The block start, index, slots and targets are registered here from p1
  // instead of read from the FTQ's p2 flops, and the page cut, slot lengths and window
  // increments are worked out in p1, so that the steering starts at flops of
  // this unit in p2.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LV_VA_W-1:0] lv_pc_p1;
  reg [LV_VA_W-1:0] lv_pc_p2;
  reg [LV_FB_SLOTS*LV_VA_W-1:0] lv_tgts_p2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLOTS_W-1:0] lv_slot_p2;
  reg [LV_VA_W-1:0] lv_target_p2;
  reg lv_page_tail;
  reg [END_W-1:0] lv_ft_end;
  reg lv_whole0;
  reg lv_whole1;
  reg [HI_W-1:0] lv_hi1_p2;
  reg [HI_W-1:0] lv_hi2_p2;
  reg [LV_FTQ_IDX_W-1:0] lv_idx_p2;

  wire [PAGE_HW_W-1:0] lv_page_hw_p1 = lv_pc_p1[PAGE_HW_W:1];
  wire lv_page_tail_p1 = (&lv_page_hw_p1[PAGE_HW_W-1:OFF_W]) && (lv_page_hw_p1[OFF_W-1:0] != {OFF_W{1'b0}});
  wire [END_W-1:0] lv_ft_end_p1 = lv_page_tail_p1 ?
      (LV_FB_HW[END_W-1:0] - {1'b0, lv_page_hw_p1[OFF_W-1:0]}) : LV_FB_HW[END_W-1:0];
  wire [LV_SI_W-1:0] lv_sd0_p1 = lv_slot_p1[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_sd1_p1 = lv_slot_p1[LV_SI_W+:LV_SI_W];
  wire lv_whole0_p1 = lv_sd0_p1[LV_SI_RVC] ||
      ({1'b0, lv_sd0_p1[LV_SI_OFF_HI:LV_SI_OFF_LO]} + 5'd2 <= lv_ft_end_p1);
  wire lv_whole1_p1 = lv_sd1_p1[LV_SI_RVC] ||
      ({1'b0, lv_sd1_p1[LV_SI_OFF_HI:LV_SI_OFF_LO]} + 5'd2 <= lv_ft_end_p1);

  wire [HI_W-1:0] lv_hi_p1 = lv_pc_p1[LV_VA_W-1:OFF_W+1];
  // The carry out of the top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HI_W-1:0] lv_hi_half_p1 = inc_hi({1'b0, lv_hi_p1[HI_W-1:1]});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    lv_pc_p1     <= lv_bp_pc_p0;
    lv_pc_p2     <= lv_pc_p1;
    lv_slot_p2   <= lv_slot_p1;
    lv_tgts_p2   <= lv_tgts_p1;
    lv_target_p2 <= lv_target_p1;
    lv_page_tail <= lv_page_tail_p1;
    lv_ft_end    <= lv_ft_end_p1;
    lv_whole0    <= lv_whole0_p1;
    lv_whole1    <= lv_whole1_p1;
    lv_hi1_p2    <= inc_hi(lv_hi_p1);
    lv_hi2_p2    <= {lv_hi_half_p1[HI_W-2:0], lv_hi_p1[0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_idx_p2 <= {LV_FTQ_IDX_W{1'b0}};
    end else begin
      lv_idx_p2 <= lv_idx_p1;
    end
  end

  // ===========================================================================
  // p2, guard and steering
  // ===========================================================================

  wire [LV_SI_W-1:0] lv_sd0 = lv_slot_p2[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_sd1 = lv_slot_p2[LV_SI_W+:LV_SI_W];
  wire [LV_CFI_W-1:0] lv_cfi0 = lv_sd0[LV_SI_CFI_HI:LV_SI_CFI_LO];
  wire [LV_CFI_W-1:0] lv_cfi1 = lv_sd1[LV_SI_CFI_HI:LV_SI_CFI_LO];
  wire [N-1:0] lv_sel0 = lv_sel_p2[0+:N];
  wire [N-1:0] lv_sel1 = lv_sel_p2[N+:N];

  wire lv_end0 = lv_sd0[LV_SI_VALID] && ((lv_cfi0 != LV_CFI_BR) || lv_bpd_taken_p2[0]);

  // A 32-bit slot in the last halfword before the fall-through end straddles
  // into the next block. The aligner carries a guard flag over to the joined
  // instruction when the block has 16 halfwords, but a straddling jumper or a
  // guard at the end of a page-cut block is never flagged.
  wire lv_gok0 = lv_whole0 || !lv_page_tail;
  wire lv_gok1 = lv_whole1 || !lv_page_tail;

  // Only a live block that can still override steers
  wire lv_steer = lv_live_p2 && lv_final_p2;

  wire lv_g0 = lv_steer && !lv_open_q && lv_appl_p2[0] && lv_gok0;
  wire lv_g1 = lv_steer && !lv_open_q && lv_appl_p2[1] && lv_gok1 && !lv_appl_p2[0] && !lv_end0;
  wire lv_opened = lv_g0 || lv_g1;
  wire [IDX_W-1:0] lv_idx0 = sel_index(lv_sel0);
  wire [IDX_W-1:0] lv_idx1 = sel_index(lv_sel1);
  wire [LV_CONV_W-1:0] lv_gtype0 = lv_type[lv_idx0*LV_CONV_W+:LV_CONV_W];
  wire [LV_CONV_W-1:0] lv_gtype1 = lv_type[lv_idx1*LV_CONV_W+:LV_CONV_W];
  wire [IDX_W-1:0] lv_gidx = lv_g0 ? lv_idx0 : lv_idx1;
  wire [LV_SI_W-1:0] lv_gsd = lv_g0 ? lv_sd0 : lv_sd1;
  wire [OFF_W-1:0] lv_goff = lv_gsd[LV_SI_OFF_HI:LV_SI_OFF_LO];
  wire lv_grvc = lv_gsd[LV_SI_RVC];
  wire [LV_CONV_W-1:0] lv_gtype = lv_g0 ? lv_gtype0 : lv_gtype1;
  wire lv_gback = lv_g0 ? lv_back[lv_idx0] : lv_back[lv_idx1];

  // The descriptors of both slots' entries are read beside the guard choice,
  // which then picks one of the two. Guard PCs are unique, so each slot's entry
  // vector is one-hot or zero.
  wire [PC_W-1:0] lv_gtarget0 = sel_pc(lv_target, lv_sel0);
  wire [PC_W-1:0] lv_gtarget1 = sel_pc(lv_target, lv_sel1);
  wire [PC_W-1:0] lv_gtarget = lv_g0 ? lv_gtarget0 : lv_gtarget1;
  wire [PC_W-1:0] lv_greconv0 = sel_pc(lv_reconv, lv_sel0);
  wire [PC_W-1:0] lv_greconv1 = sel_pc(lv_reconv, lv_sel1);
  wire [PC_W-1:0] lv_greconv = lv_g0 ? lv_greconv0 : lv_greconv1;

  // The second instance of an open backward guard is fetched not-taken
  wire lv_own0 = lv_live_p2 && lv_open_q && lv_back_q && lv_hit_p2[0] && lv_sel0[lv_entry_q];
  wire lv_own1 = lv_live_p2 && lv_open_q && lv_back_q && lv_hit_p2[1] && lv_sel1[lv_entry_q];

  assign lv_pred_force_p2 = {lv_g1 || lv_own1, lv_g0 || lv_own0};
  assign lv_pred_guard_dir_p2 = {lv_g1 && lv_tfirst_p2[1], lv_g0 && lv_tfirst_p2[0]};
  assign lv_pred_guard_tgt_p2 = {lv_gtarget, 1'b0};
  assign lv_pred_noshift_p2 = {lv_g1, lv_g0};

  // Jumper candidates, in the first path or after a type 2 guard in slot 0
  wire lv_first23 = lv_open_q && lv_type23_q && !lv_back_q && !lv_other_q;
  wire lv_jtype0 = lv_sd0[LV_SI_VALID] && lv_whole0 && ((lv_cfi0 == LV_CFI_JAL) || (lv_cfi0 == LV_CFI_BR));
  wire lv_jtype1 = lv_sd1[LV_SI_VALID] && lv_whole1 && ((lv_cfi1 == LV_CFI_JAL) || (lv_cfi1 == LV_CFI_BR));
  wire [PC_W-1:0] lv_tgt0 = lv_tgts_p2[1+:PC_W];
  wire [PC_W-1:0] lv_tgt1 = lv_tgts_p2[LV_VA_W+1+:PC_W];

  // A new type 2 guard is always in slot 0. Slot 1's target is compared with the
  // reconvergence PC of every entry at once, and slot 0's entry vector picks the
  // result, so that the guard choice is not followed by a 63-bit compare.
  reg [N-1:0] lv_new2_ok;
  reg [N-1:0] lv_reconv1_eq;
  integer t;

  always @(*) begin
    for (t = 0; t < N; t = t + 1) begin
      lv_new2_ok[t] = (lv_type[t*LV_CONV_W+:LV_CONV_W] == LV_CONV_TYPE2) && !lv_back[t];
      lv_reconv1_eq[t] = lv_reconv[t*PC_W+:PC_W] == lv_tgt1;
    end
  end

  wire lv_new2 = lv_g0 && (|(lv_sel0 & lv_new2_ok));
  wire lv_new2_jump = lv_g0 && (|(lv_sel0 & lv_new2_ok & lv_reconv1_eq));

  assign lv_pred_jcand_p2[0] = lv_steer && lv_first23 && lv_jtype0 && (lv_tgt0 == lv_reconv_q);
  assign lv_pred_jcand_p2[1] = lv_steer && lv_jtype1 &&
      ((lv_first23 && (lv_tgt1 == lv_reconv_q)) || lv_new2_jump);
  assign lv_pred_jtarget_p2 = {(lv_new2 ? lv_gtarget0 : lv_ostart_q), 1'b0};

  // The FTQ compares a substituted target with the p1 target of the block.
  // The compares are made here beside the guard choice, so that the choice
  // only selects among them.
  wire lv_gt0_moved = {lv_gtarget0, 1'b0} != lv_target_p2;
  wire lv_gt1_moved = {lv_gtarget1, 1'b0} != lv_target_p2;
  wire lv_os_moved = {lv_ostart_q, 1'b0} != lv_target_p2;

  assign lv_pred_gmoved_p2 = lv_g0 ? lv_gt0_moved : lv_gt1_moved;
  assign lv_pred_jmoved_p2 = lv_new2 ? lv_gt0_moved : lv_os_moved;

  // Training meta-data of each slot, with no guard when the p2 update is cancelled
  assign lv_pred_meta_p2 = {
    lv_g1 && lv_upd_p2,
    lv_bpd_taken_p2[1],
    lv_idx1,
    lv_hit_p2[1],
    lv_g0 && lv_upd_p2,
    lv_bpd_taken_p2[0],
    lv_idx0,
    lv_hit_p2[0]
  };

  // ===========================================================================
  // p2, block window and guard addresses from the block start
  // ===========================================================================

  wire [HI_W-1:0] lv_hi_p2 = lv_pc_p2[LV_VA_W-1:OFF_W+1];
  wire [OFF_W-1:0] lv_lo_p2 = lv_pc_p2[OFF_W:1];

  // Guard PC and fall-through of a guard in each slot, from the block start and
  // the slot offset
  wire [OFF_W-1:0] lv_off0 = lv_sd0[LV_SI_OFF_HI:LV_SI_OFF_LO];
  wire [OFF_W-1:0] lv_off1 = lv_sd1[LV_SI_OFF_HI:LV_SI_OFF_LO];
  wire [OFF_W:0] lv_glo0 = {1'b0, lv_lo_p2} + {1'b0, lv_off0};
  wire [OFF_W:0] lv_glo1 = {1'b0, lv_lo_p2} + {1'b0, lv_off1};
  wire [OFF_W+1:0] lv_flo0 = {2'b00, lv_lo_p2} + {2'b00, lv_off0} + (lv_sd0[LV_SI_RVC] ? 6'd1 : 6'd2);
  wire [OFF_W+1:0] lv_flo1 = {2'b00, lv_lo_p2} + {2'b00, lv_off1} + (lv_sd1[LV_SI_RVC] ? 6'd1 : 6'd2);
  wire [PC_W-1:0] lv_gpc0 = {(lv_glo0[OFF_W] ? lv_hi1_p2 : lv_hi_p2), lv_glo0[OFF_W-1:0]};
  wire [PC_W-1:0] lv_gpc1 = {(lv_glo1[OFF_W] ? lv_hi1_p2 : lv_hi_p2), lv_glo1[OFF_W-1:0]};
  wire [PC_W-1:0] lv_fpc0 = {
    (lv_flo0[OFF_W+1] ? lv_hi2_p2 : (lv_flo0[OFF_W] ? lv_hi1_p2 : lv_hi_p2)), lv_flo0[OFF_W-1:0]
  };
  wire [PC_W-1:0] lv_fpc1 = {
    (lv_flo1[OFF_W+1] ? lv_hi2_p2 : (lv_flo1[OFF_W] ? lv_hi1_p2 : lv_hi_p2)), lv_flo1[OFF_W-1:0]
  };
  wire [PC_W-1:0] lv_gpc_p2 = lv_g0 ? lv_gpc0 : lv_gpc1;

  // Other-path start of a new region, the fall-through for type 3
  wire [PC_W-1:0] lv_ostart0 = (lv_gtype0 == LV_CONV_TYPE3) ? lv_fpc0 : lv_gtarget0;
  wire [PC_W-1:0] lv_ostart1 = (lv_gtype1 == LV_CONV_TYPE3) ? lv_fpc1 : lv_gtarget1;
  wire [PC_W-1:0] lv_ostart_p2 = lv_g0 ? lv_ostart0 : lv_ostart1;

  // Reconvergence PC of the open region and of each slot's entry in the block
  wire [OFF_W:0] lv_rs_pos = reconv_pos(lv_reconv_q, lv_hi_p2, lv_hi1_p2, lv_lo_p2);
  wire [OFF_W:0] lv_rn0_pos = reconv_pos(lv_greconv0, lv_hi_p2, lv_hi1_p2, lv_lo_p2);
  wire [OFF_W:0] lv_rn1_pos = reconv_pos(lv_greconv1, lv_hi_p2, lv_hi1_p2, lv_lo_p2);
  wire lv_rs_in = lv_rs_pos[OFF_W];
  wire [OFF_W-1:0] lv_rs_off = lv_rs_pos[OFF_W-1:0];

  // ===========================================================================
  // p2, region update
  // ===========================================================================

  wire lv_jump = lv_p2_taken && lv_pred_jcand_p2[lv_p2_tslot];
  wire [OFF_W-1:0] lv_joff = lv_p2_tslot ? lv_sd1[LV_SI_OFF_HI:LV_SI_OFF_LO] :
      lv_sd0[LV_SI_OFF_HI:LV_SI_OFF_LO];

  wire lv_upd = lv_live_p2 && lv_upd_p2;
  wire lv_in_rgn = lv_open_q || lv_opened;

  // The step is computed for a guard in either slot and for an open region,
  // and the guard choice selects one at the end
  wire [END_W-1:0] lv_start0 = {1'b0, lv_off0} + (lv_sd0[LV_SI_RVC] ? 5'd1 : 5'd2);
  wire [END_W-1:0] lv_start1 = {1'b0, lv_off1} + (lv_sd1[LV_SI_RVC] ? 5'd1 : 5'd2);
  wire [CNT_W+1:0] lv_step0 = region_step(
      lv_rn0_pos, lv_start0, {CNT_W{1'b0}}, lv_p2_end, lv_ft_end, lv_limit_hw
  );
  wire [CNT_W+1:0] lv_step1 = region_step(
      lv_rn1_pos, lv_start1, {CNT_W{1'b0}}, lv_p2_end, lv_ft_end, lv_limit_hw
  );
  wire [CNT_W+1:0] lv_step_open = region_step(
      lv_rs_pos, {END_W{1'b0}}, lv_cnt_q, lv_p2_end, lv_ft_end, lv_limit_hw
  );
  wire [CNT_W+1:0] lv_step = lv_g0 ? lv_step0 : (lv_g1 ? lv_step1 : lv_step_open);

  wire lv_cover = lv_step[CNT_W+1];
  wire [CNT_W-1:0] lv_cnt_p2 = lv_step[CNT_W-1:0];
  wire [OFF_W-1:0] lv_coff_p2 = lv_g0 ? lv_rn0_pos[OFF_W-1:0] : (lv_g1 ? lv_rn1_pos[OFF_W-1:0] : lv_rs_off);
  wire lv_close_p2 = lv_in_rgn && (lv_cover || lv_step[CNT_W]);

  wire [IDX_W-1:0] lv_rgn_entry_p2 = lv_opened ? lv_gidx : lv_entry_q;

  // ===========================================================================
  // Learner write to the entry of the open region
  // ===========================================================================

  // A write meets the region register as it stands at the start of the cycle,
  // or as the replay restores it. The FTQ entries that name the entry are
  // cleared only when that region is open, because region marking checks a
  // finished region against the current descriptor anyway.
  wire lv_open_kill = lv_open_q && lv_kill_q[lv_entry_q];
  wire lv_p2_kept = !lv_open_kill;

  // ===========================================================================
  // Region state of the FTQ entries and predecode replay
  // ===========================================================================

  wire lv_pd_act;
  wire lv_x_open;
  wire lv_x_gv;
  wire lv_x_jv;
  wire [CNT_W-1:0] lv_x_cnt;
  wire [IDX_W-1:0] lv_b_entry;
  wire lv_b_other;
  wire lv_b_glen;
  wire lv_rgn_kill;

  lv_pred_rgn_ftq u_ftq (
      .clk               (clk),
      .rst_n             (rst_n),
      .lv_flush_all      (lv_flush_all),
      .lv_pc             (lv_pc),
      .lv_target         (lv_target),
      .lv_reconv         (lv_reconv),
      .lv_type           (lv_type),
      .lv_back           (lv_back),
      .lv_kill_q         (lv_kill_q),
      .lv_limit_hw       (lv_limit_hw),
      .lv_live_p1        (lv_live_p1),
      .lv_idx_p1         (lv_idx_p1),
      .lv_live_p2        (lv_live_p2),
      .lv_idx_p2         (lv_idx_p2),
      .lv_in_rgn         (lv_in_rgn),
      .lv_opened         (lv_opened),
      .lv_upd            (lv_upd),
      .lv_jump           (lv_jump),
      .lv_cover          (lv_cover),
      .lv_grvc           (lv_grvc),
      .lv_goff           (lv_goff),
      .lv_joff           (lv_joff),
      .lv_coff_p2        (lv_coff_p2),
      .lv_rgn_entry_p2   (lv_rgn_entry_p2),
      .lv_p2_kept        (lv_p2_kept),
      .lv_open_kill      (lv_open_kill),
      .lv_open_q         (lv_open_q),
      .lv_entry_q        (lv_entry_q),
      .lv_other_q        (lv_other_q),
      .lv_glen_q         (lv_glen_q),
      .lv_cnt_q          (lv_cnt_q),
      .lv_type23_q       (lv_type23_q),
      .lv_type3_q        (lv_type3_q),
      .lv_back_q         (lv_back_q),
      .lv_gpc_q          (lv_gpc_q),
      .lv_tgt_q          (lv_tgt_q),
      .lv_reconv_q       (lv_reconv_q),
      .lv_rs_in          (lv_rs_in),
      .lv_rs_off         (lv_rs_off),
      .lv_pd_valid_f2    (lv_pd_valid_f2),
      .lv_pd_idx_f2      (lv_pd_idx_f2),
      .lv_pd_off_f2      (lv_pd_off_f2),
      .lv_pd_rvc_f2      (lv_pd_rvc_f2),
      .lv_pd_jumper_f2   (lv_pd_jumper_f2),
      .lv_pd_act         (lv_pd_act),
      .lv_x_open         (lv_x_open),
      .lv_x_gv           (lv_x_gv),
      .lv_x_jv           (lv_x_jv),
      .lv_x_cnt          (lv_x_cnt),
      .lv_b_entry        (lv_b_entry),
      .lv_b_other        (lv_b_other),
      .lv_b_glen         (lv_b_glen),
      .lv_rgn_kill       (lv_rgn_kill),
      .lv_al_idx_f1      (lv_al_idx_f1),
      .lv_rgn_valid_f1   (lv_rgn_valid_f1),
      .lv_rgn_entry_f1   (lv_rgn_entry_f1),
      .lv_rgn_guard_f1   (lv_rgn_guard_f1),
      .lv_rgn_goff_f1    (lv_rgn_goff_f1),
      .lv_rgn_jumper_f1  (lv_rgn_jumper_f1),
      .lv_rgn_joff_f1    (lv_rgn_joff_f1),
      .lv_rgn_adopt_f1   (lv_rgn_adopt_f1),
      .lv_rgn_adopt_lo_f1(lv_rgn_adopt_lo_f1),
      .lv_rgn_adopt_hi_f1(lv_rgn_adopt_hi_f1),
      .lv_rgn_reconv_f1  (lv_rgn_reconv_f1),
      .lv_rgn_target_f1  (lv_rgn_target_f1),
      .lv_rgn_gpc_f1     (lv_rgn_gpc_f1),
      .lv_rgn_type3_f1   (lv_rgn_type3_f1),
      .lv_rgn_grvc_f1    (lv_rgn_grvc_f1)
  );

  // ===========================================================================
  // Next region register
  // ===========================================================================

  reg lv_open_n;
  reg [IDX_W-1:0] lv_entry_n;
  reg lv_other_n;
  reg lv_glen_n;
  reg [CNT_W-1:0] lv_cnt_n;

  always @(*) begin
    lv_open_n  = lv_open_q;
    lv_entry_n = lv_entry_q;
    lv_other_n = lv_other_q;
    lv_glen_n  = lv_glen_q;
    lv_cnt_n   = lv_cnt_q;
    if (lv_flush_all) begin
      lv_open_n = 1'b0;
    end else if (lv_pd_act) begin
      lv_open_n  = lv_x_open;
      lv_entry_n = lv_b_entry;
      lv_other_n = lv_x_gv ? lv_x_jv : (lv_b_other || lv_x_jv);
      lv_glen_n  = lv_b_glen;
      lv_cnt_n   = lv_x_cnt;
    end else if (lv_upd && lv_in_rgn) begin
      lv_open_n  = !lv_close_p2;
      lv_entry_n = lv_rgn_entry_p2;
      lv_other_n = lv_opened ? lv_jump : (lv_other_q || lv_jump);
      lv_glen_n  = lv_opened ? lv_grvc : lv_glen_q;
      lv_cnt_n   = lv_cnt_p2;
    end
    if (lv_rgn_kill) begin
      lv_open_n = 1'b0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  wire lv_open_now = !lv_flush_all && !lv_pd_act && lv_upd && lv_opened;
  wire [LV_CONV_W-1:0] lv_b_type = lv_type[lv_b_entry*LV_CONV_W+:LV_CONV_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_open_q   <= 1'b0;
      lv_entry_q  <= {IDX_W{1'b0}};
      lv_other_q  <= 1'b0;
      lv_glen_q   <= 1'b0;
      lv_cnt_q    <= {CNT_W{1'b0}};
      lv_type23_q <= 1'b0;
      lv_type3_q  <= 1'b0;
      lv_back_q   <= 1'b0;
      lv_gpc_q    <= {PC_W{1'b0}};
      lv_tgt_q    <= {PC_W{1'b0}};
      lv_reconv_q <= {PC_W{1'b0}};
      lv_ostart_q <= {PC_W{1'b0}};
      lv_reload_q <= 1'b0;
      lv_kill_q   <= {N{1'b0}};
    end else begin
      lv_open_q   <= lv_open_n;
      lv_entry_q  <= lv_entry_n;
      lv_other_q  <= lv_other_n;
      lv_glen_q   <= lv_glen_n;
      lv_cnt_q    <= lv_cnt_n;
      lv_reload_q <= lv_pd_act;
      lv_kill_q   <= lv_kill;

      // Descriptor copies. After a replay the other-path start follows a cycle later
      if (lv_open_now) begin
        lv_type23_q <= is_type23(lv_gtype);
        lv_type3_q  <= lv_gtype == LV_CONV_TYPE3;
        lv_back_q   <= lv_gback;
        lv_gpc_q    <= lv_gpc_p2;
        lv_tgt_q    <= lv_gtarget;
        lv_reconv_q <= lv_greconv;
        lv_ostart_q <= lv_ostart_p2;
      end else if (lv_pd_act) begin
        lv_type23_q <= is_type23(lv_b_type);
        lv_type3_q  <= lv_b_type == LV_CONV_TYPE3;
        lv_back_q   <= lv_back[lv_b_entry];
        lv_gpc_q    <= pick_pc(lv_pc, lv_b_entry);
        lv_tgt_q    <= pick_pc(lv_target, lv_b_entry);
        lv_reconv_q <= pick_pc(lv_reconv, lv_b_entry);
      end else if (lv_reload_q) begin
        lv_ostart_q <= lv_type3_q ? fall_through(lv_gpc_q, lv_glen_q) : lv_tgt_q;
      end
    end
  end

endmodule
