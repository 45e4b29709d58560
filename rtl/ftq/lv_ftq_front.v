// =============================================================================
// lv_ftq_front.v : FTQ prediction pipeline and redirect arbitration
// =============================================================================

module lv_ftq_front (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_bp_path_p0,
    lv_l0_hit_p0,
    lv_l0_slot_p0,
    lv_l0_taken_p0,
    lv_l0_target_p0,
    lv_btb_hit_p1,
    lv_btb_slot_p1,
    lv_btb_target_p1,
    lv_btb_meta_p1,
    lv_ras_top_p2,
    lv_ind_hit_p2,
    lv_ind_target_p2,
    lv_ras_push_p2,
    lv_ras_pop_p2,
    lv_ras_addr_p2,
    lv_l0_wr_valid,
    lv_l0_wr_pc,
    lv_l0_wr_slot,
    lv_l0_wr_taken,
    lv_l0_wr_target,
    lv_btb_steal_p0,
    lv_bpd_taken_p1,
    lv_bpd_taken_p2,
    lv_pred_noshift_p2,
    lv_bpd_steal_p0,
    lv_hist_shift_p2,
    lv_hist_bits_p2,
    lv_hist_path_valid_p2,
    lv_hist_path_tgt_p2,
    lv_flush_all,
    lv_flush_mask,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_evt_rdr_p2,
    lv_evt_rdr_p1,
    lv_drop_f2,
    lv_fix_valid_p2,
    lv_fix_end_p2,
    lv_fix_taken_p2,
    lv_fix_target_p2,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_target_f2,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_taken,
    lv_res_target,
    lv_res_mispredict,
    lv_res_diverged,
    lv_bred_valid,
    lv_bred_target,
    lv_pred_force_p2,
    lv_pred_guard_dir_p2,
    lv_pred_guard_tgt_p2,
    lv_pred_jcand_p2,
    lv_pred_jtarget_p2,
    lv_pred_gmoved_p2,
    lv_pred_jmoved_p2,
    lv_blk_live_p1,
    lv_blk_idx_p1,
    lv_blk_live_p2,
    lv_blk_upd_p2,
    lv_blk_final_p2,
    lv_blk_idx_p2,
    lv_blk_slot_p1,
    lv_blk_tgts_p1,
    lv_blk_target_p1,
    lv_blk_taken_p2,
    lv_blk_tslot_p2,
    lv_blk_end_p2,
    lv_alloc_idx_p0,
    lv_part_idx,
    lv_head,
    lv_live_p1,
    lv_live_p2,
    lv_idx_p1,
    lv_idx_p2,
    lv_pd_win,
    lv_res_win,
    lv_res_win_taken,
    lv_res_win_target,
    lv_part_valid,
    lv_part_tail,
    lv_part_self,
    lv_train_hold,
    lv_pf_hold,
    lv_room_p0,
    lv_sent_p2,
    lv_rd_info_p2,
    lv_p0_end,
    lv_p0_taken,
    lv_p0_tslot,
    lv_p0_target,
    lv_p0_slot,
    lv_p0_straddle,
    lv_p1_end,
    lv_p1_taken,
    lv_p1_tslot,
    lv_p1_target,
    lv_p1_slot,
    lv_p2_end,
    lv_p2_taken,
    lv_p2_tslot,
    lv_p2_target,
    lv_p2_shift,
    lv_meta_p2
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam TGTS_W = LV_FB_SLOTS * LV_VA_W;
  localparam PRED_W = LV_BTB_META_W + TGTS_W + LV_PATH_W + 1;
  localparam PTR_W = LV_FTQ_IDX_W + 1;

  input wire clk;
  input wire rst_n;

  // Prediction pipeline
  output wire lv_bp_valid_p0;
  output wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_PATH_W-1:0] lv_bp_path_p0;
  input wire lv_l0_hit_p0;
  input wire [SLOTS_W-1:0] lv_l0_slot_p0;
  input wire [LV_FB_SLOTS-1:0] lv_l0_taken_p0;
  input wire [LV_VA_W-1:0] lv_l0_target_p0;
  input wire lv_btb_hit_p1;
  input wire [SLOTS_W-1:0] lv_btb_slot_p1;
  input wire [TGTS_W-1:0] lv_btb_target_p1;
  input wire [LV_BTB_META_W-1:0] lv_btb_meta_p1;
  input wire [LV_VA_W-1:0] lv_ras_top_p2;
  input wire lv_ind_hit_p2;
  input wire [LV_VA_W-1:0] lv_ind_target_p2;
  output wire lv_ras_push_p2;
  output wire lv_ras_pop_p2;
  output wire [LV_VA_W-1:0] lv_ras_addr_p2;

  // L0 fill and target training
  output wire lv_l0_wr_valid;
  output wire [LV_VA_W-1:0] lv_l0_wr_pc;
  output wire [SLOTS_W-1:0] lv_l0_wr_slot;
  output wire [LV_FB_SLOTS-1:0] lv_l0_wr_taken;
  output wire [LV_VA_W-1:0] lv_l0_wr_target;
  input wire lv_btb_steal_p0;

  // Direction predictor
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  input wire lv_bpd_steal_p0;
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  output wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  output wire lv_hist_path_valid_p2;
  output wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;

  // Flush
  output wire lv_flush_all;
  output wire [LV_FTQ_N-1:0] lv_flush_mask;
  output wire lv_flush_be;
  output wire lv_flush_ckpt_valid;
  output wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Counter events
  output wire lv_evt_rdr_p2;
  output wire lv_evt_rdr_p1;

  // Aligner
  output wire lv_drop_f2;
  output wire lv_fix_valid_p2;
  output wire [LV_FB_END_W-1:0] lv_fix_end_p2;
  output wire lv_fix_taken_p2;
  output wire [LV_VA_W-1:0] lv_fix_target_p2;
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;

  // Back end
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  input wire [LV_RES_N-1:0] lv_res_taken;
  input wire [LV_RES_N*LV_VA_W-1:0] lv_res_target;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire lv_bred_valid;
  input wire [LV_VA_W-1:0] lv_bred_target;

  // Predication
  input wire [LV_FB_SLOTS-1:0] lv_pred_force_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  input wire [LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  input wire [LV_VA_W-1:0] lv_pred_jtarget_p2;
  input wire lv_pred_gmoved_p2;
  input wire lv_pred_jmoved_p2;
  output wire lv_blk_live_p1;
  output wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_p1;
  output wire lv_blk_live_p2;
  output wire lv_blk_upd_p2;
  output wire lv_blk_final_p2;
  output wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_p2;
  output wire [SLOTS_W-1:0] lv_blk_slot_p1;
  output wire [TGTS_W-1:0] lv_blk_tgts_p1;
  output wire [LV_VA_W-1:0] lv_blk_target_p1;
  output wire lv_blk_taken_p2;
  output wire lv_blk_tslot_p2;
  output wire [LV_FB_END_W-1:0] lv_blk_end_p2;

  // Entries, pointers and repair
  input wire [LV_FTQ_IDX_W-1:0] lv_alloc_idx_p0;
  input wire [PTR_W-1:0] lv_head;
  output wire lv_live_p1;
  output wire lv_live_p2;
  output wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  output wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  output wire lv_pd_win;
  output wire lv_res_win;
  output wire lv_res_win_taken;
  output wire [LV_VA_W-1:0] lv_res_win_target;
  output wire lv_part_valid;
  output wire [PTR_W-1:0] lv_part_tail;
  output wire lv_part_self;
  output wire lv_pf_hold;
  input wire lv_room_p0;
  input wire lv_sent_p2;
  input wire lv_rd_info_p2;
  output wire [LV_FB_END_W-1:0] lv_p0_end;
  output wire lv_p0_taken;
  output wire lv_p0_tslot;
  output wire [LV_VA_W-1:0] lv_p0_target;
  output wire [SLOTS_W-1:0] lv_p0_slot;
  output wire lv_p0_straddle;
  output wire [LV_FB_END_W-1:0] lv_p1_end;
  output wire lv_p1_taken;
  output wire lv_p1_tslot;
  output wire [LV_VA_W-1:0] lv_p1_target;
  output wire [SLOTS_W-1:0] lv_p1_slot;
  output wire [LV_FB_END_W-1:0] lv_p2_end;
  output wire lv_p2_taken;
  output wire lv_p2_tslot;
  output wire [LV_VA_W-1:0] lv_p2_target;
  output wire [LV_FB_SLOTS-1:0] lv_p2_shift;

  // Training queue
  output wire lv_train_hold;
  output wire [PRED_W-1:0] lv_meta_p2;

  // Read only by the bound proof checker
  output wire [LV_FTQ_IDX_W-1:0] lv_part_idx;

  // ===========================================================================
  // Redirect arbitration and flush
  // ===========================================================================

  wire lv_over_p1;
  wire lv_over_p2;
  wire lv_refetch_p2;
  wire lv_ext_valid;
  wire [LV_VA_W-1:0] lv_ext_target;

  lv_ftq_redir u_redir (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_head            (lv_head),
      .lv_bred_valid      (lv_bred_valid),
      .lv_bred_target     (lv_bred_target),
      .lv_res_valid       (lv_res_valid),
      .lv_res_ckpt        (lv_res_ckpt),
      .lv_res_taken       (lv_res_taken),
      .lv_res_target      (lv_res_target),
      .lv_res_mispredict  (lv_res_mispredict),
      .lv_res_diverged    (lv_res_diverged),
      .lv_pd_valid_f2     (lv_pd_valid_f2),
      .lv_pd_idx_f2       (lv_pd_idx_f2),
      .lv_pd_target_f2    (lv_pd_target_f2),
      .lv_over_p1         (lv_over_p1),
      .lv_idx_p1          (lv_idx_p1),
      .lv_over_p2         (lv_over_p2),
      .lv_idx_p2          (lv_idx_p2),
      .lv_refetch_p2      (lv_refetch_p2),
      .lv_ext_valid       (lv_ext_valid),
      .lv_ext_target      (lv_ext_target),
      .lv_pd_win          (lv_pd_win),
      .lv_res_win         (lv_res_win),
      .lv_res_win_taken   (lv_res_win_taken),
      .lv_res_win_target  (lv_res_win_target),
      .lv_part_valid      (lv_part_valid),
      .lv_part_idx        (lv_part_idx),
      .lv_part_tail       (lv_part_tail),
      .lv_part_self       (lv_part_self),
      .lv_train_hold      (lv_train_hold),
      .lv_pf_hold         (lv_pf_hold),
      .lv_flush_all       (lv_flush_all),
      .lv_flush_mask      (lv_flush_mask),
      .lv_flush_be        (lv_flush_be),
      .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
      .lv_flush_ckpt      (lv_flush_ckpt)
  );

  // The override decision arrives late in p2, so the events leave through a
  // flop here rather than travel to the counters in the same cycle.
  reg lv_evt_rdr_p2_q;
  reg lv_evt_rdr_p1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_evt_rdr_p2_q <= 1'b0;
      lv_evt_rdr_p1_q <= 1'b0;
    end else begin
      lv_evt_rdr_p2_q <= lv_over_p2;
      lv_evt_rdr_p1_q <= lv_over_p1;
    end
  end

  assign lv_evt_rdr_p2 = lv_evt_rdr_p2_q;
  assign lv_evt_rdr_p1 = lv_evt_rdr_p1_q;

  // ===========================================================================
  // Prediction pipeline
  // ===========================================================================

  // A refetched block that the aligner took in the last cycle is in f2 now
  assign lv_drop_f2 = lv_refetch_p2 && lv_rd_info_p2;

  lv_ftq_pred u_pred (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lv_room_p0           (lv_room_p0),
      .lv_btb_steal_p0      (lv_btb_steal_p0),
      .lv_bpd_steal_p0      (lv_bpd_steal_p0),
      .lv_bred_valid        (lv_bred_valid),
      .lv_ext_valid         (lv_ext_valid),
      .lv_ext_target        (lv_ext_target),
      .lv_alloc_idx_p0      (lv_alloc_idx_p0),
      .lv_flush_all         (lv_flush_all),
      .lv_sent_p2           (lv_sent_p2),
      .lv_bp_valid_p0       (lv_bp_valid_p0),
      .lv_bp_pc_p0          (lv_bp_pc_p0),
      .lv_bp_path_p0        (lv_bp_path_p0),
      .lv_l0_hit_p0         (lv_l0_hit_p0),
      .lv_l0_slot_p0        (lv_l0_slot_p0),
      .lv_l0_taken_p0       (lv_l0_taken_p0),
      .lv_l0_target_p0      (lv_l0_target_p0),
      .lv_btb_hit_p1        (lv_btb_hit_p1),
      .lv_btb_slot_p1       (lv_btb_slot_p1),
      .lv_btb_target_p1     (lv_btb_target_p1),
      .lv_btb_meta_p1       (lv_btb_meta_p1),
      .lv_bpd_taken_p1      (lv_bpd_taken_p1),
      .lv_bpd_taken_p2      (lv_bpd_taken_p2),
      .lv_pred_noshift_p2   (lv_pred_noshift_p2),
      .lv_ras_top_p2        (lv_ras_top_p2),
      .lv_ind_hit_p2        (lv_ind_hit_p2),
      .lv_ind_target_p2     (lv_ind_target_p2),
      .lv_p0_end            (lv_p0_end),
      .lv_p0_taken          (lv_p0_taken),
      .lv_p0_tslot          (lv_p0_tslot),
      .lv_p0_target         (lv_p0_target),
      .lv_p0_slot           (lv_p0_slot),
      .lv_p0_straddle       (lv_p0_straddle),
      .lv_live_p1           (lv_live_p1),
      .lv_idx_p1            (lv_idx_p1),
      .lv_p1_end            (lv_p1_end),
      .lv_p1_taken          (lv_p1_taken),
      .lv_p1_tslot          (lv_p1_tslot),
      .lv_p1_target         (lv_p1_target),
      .lv_p1_slot           (lv_p1_slot),
      .lv_over_p1           (lv_over_p1),
      .lv_live_p2           (lv_live_p2),
      .lv_idx_p2            (lv_idx_p2),
      .lv_p2_end            (lv_p2_end),
      .lv_p2_taken          (lv_p2_taken),
      .lv_p2_tslot          (lv_p2_tslot),
      .lv_p2_target         (lv_p2_target),
      .lv_p2_shift          (lv_p2_shift),
      .lv_over_p2           (lv_over_p2),
      .lv_refetch_p2        (lv_refetch_p2),
      .lv_meta_p2           (lv_meta_p2),
      .lv_hist_shift_p2     (lv_hist_shift_p2),
      .lv_hist_bits_p2      (lv_hist_bits_p2),
      .lv_hist_path_valid_p2(lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2  (lv_hist_path_tgt_p2),
      .lv_ras_push_p2       (lv_ras_push_p2),
      .lv_ras_pop_p2        (lv_ras_pop_p2),
      .lv_ras_addr_p2       (lv_ras_addr_p2),
      .lv_l0_wr_valid       (lv_l0_wr_valid),
      .lv_l0_wr_pc          (lv_l0_wr_pc),
      .lv_l0_wr_slot        (lv_l0_wr_slot),
      .lv_l0_wr_taken       (lv_l0_wr_taken),
      .lv_l0_wr_target      (lv_l0_wr_target),
      .lv_pred_force_p2     (lv_pred_force_p2),
      .lv_pred_guard_dir_p2 (lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2 (lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2     (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2   (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2    (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2    (lv_pred_jmoved_p2),
      .lv_blk_upd_p2        (lv_blk_upd_p2),
      .lv_blk_final_p2      (lv_blk_final_p2),
      .lv_blk_slot_p1       (lv_blk_slot_p1),
      .lv_blk_tgts_p1       (lv_blk_tgts_p1),
      .lv_fix_valid_p2      (lv_fix_valid_p2),
      .lv_fix_end_p2        (lv_fix_end_p2),
      .lv_fix_taken_p2      (lv_fix_taken_p2),
      .lv_fix_target_p2     (lv_fix_target_p2)
  );

  assign lv_blk_live_p1 = lv_live_p1;
  assign lv_blk_idx_p1 = lv_idx_p1;
  assign lv_blk_live_p2 = lv_live_p2;
  assign lv_blk_idx_p2 = lv_idx_p2;
  assign lv_blk_target_p1 = lv_p1_target;
  assign lv_blk_taken_p2 = lv_p2_taken;
  assign lv_blk_tslot_p2 = lv_p2_tslot;
  assign lv_blk_end_p2 = lv_p2_end;

endmodule
