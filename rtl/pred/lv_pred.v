// =============================================================================
// lv_pred.v : predication table and fetch-side region steering
// =============================================================================

module lv_pred (
    clk,
    rst_n,
    lv_ctl_pred_en,
    lv_ctl_body_max,
    lv_thr_allow,
    lv_conv_wr_valid,
    lv_conv_wr_pc,
    lv_conv_wr_type,
    lv_conv_wr_backward,
    lv_conv_wr_target,
    lv_conv_wr_reconv,
    lv_conv_wr_size,
    lv_pred_new_valid,
    lv_pred_new_entry,
    lv_pred_inv_valid,
    lv_pred_inv_entry,
    lv_pred_flush_avoid,
    lv_pred_trn_valid,
    lv_pred_trn_pc,
    lv_pred_trn_slot,
    lv_pred_trn_cond,
    lv_pred_trn_taken,
    lv_pred_trn_meta,
    lv_tq_head,
    lv_r2_tq_new,
    lv_r2_tq_idx,
    lv_bp_pc_p0,
    lv_blk_live_p1,
    lv_blk_idx_p1,
    lv_blk_slot_p1,
    lv_blk_tgts_p1,
    lv_blk_target_p1,
    lv_blk_live_p2,
    lv_blk_upd_p2,
    lv_blk_final_p2,
    lv_bpd_taken_p2,
    lv_blk_taken_p2,
    lv_blk_tslot_p2,
    lv_blk_end_p2,
    lv_pred_force_p2,
    lv_pred_guard_dir_p2,
    lv_pred_guard_tgt_p2,
    lv_pred_jcand_p2,
    lv_pred_jtarget_p2,
    lv_pred_gmoved_p2,
    lv_pred_jmoved_p2,
    lv_pred_noshift_p2,
    lv_pred_meta_p2,
    lv_flush_all,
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
    lv_rgn_grvc_f1,
    lv_pred_rd_entry_ib,
    lv_pred_rd_type_ib,
    lv_pred_rd_back_ib,
    lv_pred_rd_target_ib,
    lv_pred_rd_reconv_ib,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_pc,
    lv_dis_cfi,
    lv_dis_ckpt_valid,
    lv_dis_ckpt,
    lv_dis_role,
    lv_dis_tq_valid,
    lv_bred_valid,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_tq_idx,
    lv_res_mispredict,
    lv_res_diverged,
    lv_res_pc,
    lv_res_cond,
    lv_res_guard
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
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

  input wire clk;
  input wire rst_n;

  // Control and throttle
  input wire lv_ctl_pred_en;
  input wire [LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;
  input wire [N-1:0] lv_thr_allow;

  // Learner write and throttle events
  input wire lv_conv_wr_valid;
  input wire [LV_VA_W-1:0] lv_conv_wr_pc;
  input wire [LV_CONV_W-1:0] lv_conv_wr_type;
  input wire lv_conv_wr_backward;
  input wire [LV_VA_W-1:0] lv_conv_wr_target;
  input wire [LV_VA_W-1:0] lv_conv_wr_reconv;
  input wire [LV_SIZE_W-1:0] lv_conv_wr_size;
  output wire lv_pred_new_valid;
  output wire [IDX_W-1:0] lv_pred_new_entry;
  output wire lv_pred_inv_valid;
  output wire [IDX_W-1:0] lv_pred_inv_entry;
  output wire lv_pred_flush_avoid;

  // Training from the FTQ
  input wire lv_pred_trn_valid;
  input wire [LV_VA_W-1:0] lv_pred_trn_pc;
  input wire [SLOTS_W-1:0] lv_pred_trn_slot;
  input wire [LV_FB_SLOTS-1:0] lv_pred_trn_cond;
  input wire [LV_FB_SLOTS-1:0] lv_pred_trn_taken;
  input wire [LV_PRED_META_W-1:0] lv_pred_trn_meta;
  // The wrap bit of the head is not needed to find the entry below it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_TQ_IDX_W:0] lv_tq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_DISP_N-1:0] lv_r2_tq_new;
  input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;

  // Prediction pipeline
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire lv_blk_live_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_p1;
  input wire [SLOTS_W-1:0] lv_blk_slot_p1;
  input wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_blk_tgts_p1;
  input wire [LV_VA_W-1:0] lv_blk_target_p1;
  input wire lv_blk_live_p2;
  input wire lv_blk_upd_p2;
  input wire lv_blk_final_p2;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  input wire lv_blk_taken_p2;
  input wire lv_blk_tslot_p2;
  input wire [END_W-1:0] lv_blk_end_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_force_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  output wire [LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  output wire [LV_VA_W-1:0] lv_pred_jtarget_p2;
  output wire lv_pred_gmoved_p2;
  output wire lv_pred_jmoved_p2;
  output wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  output wire [LV_PRED_META_W-1:0] lv_pred_meta_p2;

  // Redirects
  input wire lv_flush_all;
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [OFF_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire lv_pd_jumper_f2;

  // Aligner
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

  // Region marking
  input wire [IDX_W-1:0] lv_pred_rd_entry_ib;
  output wire [LV_CONV_W-1:0] lv_pred_rd_type_ib;
  output wire lv_pred_rd_back_ib;
  output wire [LV_VA_W-1:0] lv_pred_rd_target_ib;
  output wire [LV_VA_W-1:0] lv_pred_rd_reconv_ib;

  // Dispatch and resolution
  input wire lv_dis_valid;
  input wire lv_dis_ready;
  input wire [LV_DISP_N-1:0] lv_dis_slot_valid;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_dis_pc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_dis_cfi;
  input wire [LV_DISP_N-1:0] lv_dis_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_dis_ckpt;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_dis_role;
  input wire [LV_DISP_N-1:0] lv_dis_tq_valid;
  input wire lv_bred_valid;
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  input wire [LV_RES_N*LV_TQ_IDX_W-1:0] lv_res_tq_idx;
  // Only slot 0 can flush ahead of a divergence in slot 1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_RES_N-1:0] lv_res_diverged;
  output wire [LV_RES_N*LV_VA_W-1:0] lv_res_pc;
  output wire [LV_RES_N-1:0] lv_res_cond;
  output wire [LV_RES_N-1:0] lv_res_guard;

  // ===========================================================================
  // Diverged guard resolution
  // ===========================================================================

  // Slot 1 takes effect only when slot 0 does not flush, and neither does in
  // the cycle of a back-end redirect
  wire lv_flush0 = lv_res_valid[0] && (lv_res_mispredict[0] || lv_res_diverged[0]);
  wire lv_div0 = !lv_bred_valid && lv_res_valid[0] && lv_res_diverged[0];
  wire lv_div1 = !lv_bred_valid && !lv_flush0 && lv_res_valid[1] && lv_res_diverged[1];
  wire lv_div_valid = lv_div0 || lv_div1;
  wire [PC_W-1:0] lv_div_pc = lv_div0 ? lv_res_pc[1+:PC_W] : lv_res_pc[LV_VA_W+1+:PC_W];

  // ===========================================================================
  // Diverged blocks by training-queue entry
  // ===========================================================================

  wire [LV_RES_N-1:0] lv_res_tq_valid;
  wire [LV_TQ_IDX_W-1:0] lv_div_tq = lv_div0 ? lv_res_tq_idx[0+:LV_TQ_IDX_W] :
      lv_res_tq_idx[LV_TQ_IDX_W+:LV_TQ_IDX_W];
  wire lv_div_tq_set = lv_div0 ? lv_res_tq_valid[0] : lv_div1 && lv_res_tq_valid[1];

  reg [LV_TQ_N-1:0] lv_div_tq_q;
  integer a;

  // An entry is cleared when rename allocates it, and a diverged guard sets
  // its block's entry later, so the set never meets a clear of the same entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_div_tq_q <= {LV_TQ_N{1'b0}};
    end else begin
      for (a = 0; a < LV_DISP_N; a = a + 1) begin
        if (lv_r2_tq_new[a]) begin
          lv_div_tq_q[lv_r2_tq_idx[a*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= 1'b0;
        end
      end
      if (lv_div_tq_set) begin
        lv_div_tq_q[lv_div_tq] <= 1'b1;
      end
    end
  end

  // The training-queue head advances as the trained block is sent, so the
  // block's own entry is the one below the head
  wire [LV_TQ_IDX_W-1:0] lv_trn_tq = lv_tq_head[LV_TQ_IDX_W-1:0] - 1'b1;
  wire lv_trn_div = lv_div_tq_q[lv_trn_tq];

  // ===========================================================================
  // Table
  // ===========================================================================

  wire [N-1:0] lv_kill;
  wire [N-1:0] lv_valid;
  wire [N-1:0] lv_conf_ok;
  wire [N-1:0] lv_tfirst;
  wire [N*PC_W-1:0] lv_pc;
  wire [N*PC_W-1:0] lv_target;
  wire [N*PC_W-1:0] lv_reconv;
  wire [N*LV_CONV_W-1:0] lv_type;
  wire [N-1:0] lv_back;

  lv_pred_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_conv_wr_valid   (lv_conv_wr_valid),
      .lv_conv_wr_pc      (lv_conv_wr_pc),
      .lv_conv_wr_type    (lv_conv_wr_type),
      .lv_conv_wr_backward(lv_conv_wr_backward),
      .lv_conv_wr_target  (lv_conv_wr_target),
      .lv_conv_wr_reconv  (lv_conv_wr_reconv),
      .lv_conv_wr_size    (lv_conv_wr_size),
      .lv_pred_new_valid  (lv_pred_new_valid),
      .lv_pred_new_entry  (lv_pred_new_entry),
      .lv_pred_trn_valid  (lv_pred_trn_valid),
      .lv_pred_trn_pc     (lv_pred_trn_pc),
      .lv_pred_trn_slot   (lv_pred_trn_slot),
      .lv_pred_trn_cond   (lv_pred_trn_cond),
      .lv_pred_trn_taken  (lv_pred_trn_taken),
      .lv_pred_trn_meta   (lv_pred_trn_meta),
      .lv_pred_trn_div    (lv_trn_div),
      .lv_pred_inv_valid  (lv_pred_inv_valid),
      .lv_pred_inv_entry  (lv_pred_inv_entry),
      .lv_pred_flush_avoid(lv_pred_flush_avoid),
      .lv_div_valid       (lv_div_valid),
      .lv_div_pc          (lv_div_pc),
      .lv_kill            (lv_kill),
      .lv_valid           (lv_valid),
      .lv_conf_ok         (lv_conf_ok),
      .lv_tfirst          (lv_tfirst),
      .lv_pc              (lv_pc),
      .lv_target          (lv_target),
      .lv_reconv          (lv_reconv),
      .lv_type            (lv_type),
      .lv_back            (lv_back)
  );

  // de read port
  assign lv_pred_rd_type_ib   = lv_type[lv_pred_rd_entry_ib*LV_CONV_W+:LV_CONV_W];
  assign lv_pred_rd_back_ib   = lv_back[lv_pred_rd_entry_ib];
  assign lv_pred_rd_target_ib = {lv_target[lv_pred_rd_entry_ib*PC_W+:PC_W], 1'b0};
  assign lv_pred_rd_reconv_ib = {lv_reconv[lv_pred_rd_entry_ib*PC_W+:PC_W], 1'b0};

  // ===========================================================================
  // Match
  // ===========================================================================

  wire [  LV_FB_SLOTS-1:0] lv_hit_p2;
  wire [LV_FB_SLOTS*N-1:0] lv_sel_p2;
  wire [  LV_FB_SLOTS-1:0] lv_appl_p2;
  wire [  LV_FB_SLOTS-1:0] lv_tfirst_p2;

  lv_pred_match u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .lv_bp_pc_p0   (lv_bp_pc_p0),
      .lv_valid      (lv_valid),
      .lv_conf_ok    (lv_conf_ok),
      .lv_tfirst     (lv_tfirst),
      .lv_pc         (lv_pc),
      .lv_kill       (lv_kill),
      .lv_thr_allow  (lv_thr_allow),
      .lv_ctl_pred_en(lv_ctl_pred_en),
      .lv_slot_p1    (lv_blk_slot_p1),
      .lv_hit_p2     (lv_hit_p2),
      .lv_sel_p2     (lv_sel_p2),
      .lv_appl_p2    (lv_appl_p2),
      .lv_tfirst_p2  (lv_tfirst_p2)
  );

  // ===========================================================================
  // Region steering
  // ===========================================================================

  lv_pred_rgn u_rgn (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_flush_all        (lv_flush_all),
      .lv_kill             (lv_kill),
      .lv_pc               (lv_pc),
      .lv_target           (lv_target),
      .lv_reconv           (lv_reconv),
      .lv_type             (lv_type),
      .lv_back             (lv_back),
      .lv_ctl_body_max     (lv_ctl_body_max),
      .lv_live_p1          (lv_blk_live_p1),
      .lv_idx_p1           (lv_blk_idx_p1),
      .lv_live_p2          (lv_blk_live_p2),
      .lv_upd_p2           (lv_blk_upd_p2),
      .lv_final_p2         (lv_blk_final_p2),
      .lv_bp_pc_p0         (lv_bp_pc_p0),
      .lv_slot_p1          (lv_blk_slot_p1),
      .lv_tgts_p1          (lv_blk_tgts_p1),
      .lv_target_p1        (lv_blk_target_p1),
      .lv_bpd_taken_p2     (lv_bpd_taken_p2),
      .lv_hit_p2           (lv_hit_p2),
      .lv_sel_p2           (lv_sel_p2),
      .lv_appl_p2          (lv_appl_p2),
      .lv_tfirst_p2        (lv_tfirst_p2),
      .lv_p2_taken         (lv_blk_taken_p2),
      .lv_p2_tslot         (lv_blk_tslot_p2),
      .lv_p2_end           (lv_blk_end_p2),
      .lv_pred_force_p2    (lv_pred_force_p2),
      .lv_pred_guard_dir_p2(lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2(lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2    (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2  (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2   (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2   (lv_pred_jmoved_p2),
      .lv_pred_noshift_p2  (lv_pred_noshift_p2),
      .lv_pred_meta_p2     (lv_pred_meta_p2),
      .lv_pd_valid_f2      (lv_pd_valid_f2),
      .lv_pd_idx_f2        (lv_pd_idx_f2),
      .lv_pd_off_f2        (lv_pd_off_f2),
      .lv_pd_rvc_f2        (lv_pd_rvc_f2),
      .lv_pd_jumper_f2     (lv_pd_jumper_f2),
      .lv_al_idx_f1        (lv_al_idx_f1),
      .lv_rgn_valid_f1     (lv_rgn_valid_f1),
      .lv_rgn_entry_f1     (lv_rgn_entry_f1),
      .lv_rgn_guard_f1     (lv_rgn_guard_f1),
      .lv_rgn_goff_f1      (lv_rgn_goff_f1),
      .lv_rgn_jumper_f1    (lv_rgn_jumper_f1),
      .lv_rgn_joff_f1      (lv_rgn_joff_f1),
      .lv_rgn_adopt_f1     (lv_rgn_adopt_f1),
      .lv_rgn_adopt_lo_f1  (lv_rgn_adopt_lo_f1),
      .lv_rgn_adopt_hi_f1  (lv_rgn_adopt_hi_f1),
      .lv_rgn_reconv_f1    (lv_rgn_reconv_f1),
      .lv_rgn_target_f1    (lv_rgn_target_f1),
      .lv_rgn_gpc_f1       (lv_rgn_gpc_f1),
      .lv_rgn_type3_f1     (lv_rgn_type3_f1),
      .lv_rgn_grvc_f1      (lv_rgn_grvc_f1)
  );

  // ===========================================================================
  // Checkpointed micro-ops for the critical table
  // ===========================================================================

  lv_pred_snap u_snap (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_flush_all     (lv_flush_all),
      .lv_dis_valid     (lv_dis_valid),
      .lv_dis_ready     (lv_dis_ready),
      .lv_dis_slot_valid(lv_dis_slot_valid),
      .lv_dis_pc        (lv_dis_pc),
      .lv_dis_cfi       (lv_dis_cfi),
      .lv_dis_ckpt_valid(lv_dis_ckpt_valid),
      .lv_dis_ckpt      (lv_dis_ckpt),
      .lv_dis_role      (lv_dis_role),
      .lv_dis_tq_valid  (lv_dis_tq_valid),
      .lv_res_ckpt      (lv_res_ckpt),
      .lv_res_tq_valid  (lv_res_tq_valid),
      .lv_res_pc        (lv_res_pc),
      .lv_res_cond      (lv_res_cond),
      .lv_res_guard     (lv_res_guard)
  );

endmodule
