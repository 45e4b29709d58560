// =============================================================================
// lv_ftq.v : fetch target queue and redirect arbitration
// =============================================================================

module lv_ftq (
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
    lv_ras_ckpt_p2,
    lv_ras_fix_valid,
    lv_ras_fix_ckpt,
    lv_ras_fix_push,
    lv_ras_fix_pop,
    lv_ras_fix_addr,
    lv_ras_cmt_restore,
    lv_ras_cmt_valid,
    lv_ras_cmt_push,
    lv_ras_cmt_pop,
    lv_ras_cmt_addr,
    lv_l0_wr_valid,
    lv_l0_wr_pc,
    lv_l0_wr_slot,
    lv_l0_wr_taken,
    lv_l0_wr_target,
    lv_btb_upd_valid,
    lv_btb_upd_ready,
    lv_btb_upd_pc,
    lv_btb_upd_slot,
    lv_btb_upd_target,
    lv_btb_upd_meta,
    lv_ind_upd_valid,
    lv_ind_upd_pc,
    lv_ind_upd_path,
    lv_ind_upd_target,
    lv_btb_steal_p0,
    lv_bpd_taken_p1,
    lv_bpd_taken_p2,
    lv_pred_noshift_p2,
    lv_bpd_meta_p2,
    lv_bpd_hist_p2,
    lv_bpd_steal_p0,
    lv_hist_shift_p2,
    lv_hist_bits_p2,
    lv_hist_path_valid_p2,
    lv_hist_path_tgt_p2,
    lv_hist_fix_valid,
    lv_hist_fix_state,
    lv_hist_fix_shift,
    lv_hist_fix_bits,
    lv_hist_fix_path_valid,
    lv_hist_fix_path_tgt,
    lv_hist_cmt_restore,
    lv_hist_cmt_br,
    lv_hist_cmt_taken,
    lv_hist_cmt_tgt,
    lv_bpd_upd_valid,
    lv_bpd_upd_ready,
    lv_bpd_upd_pc,
    lv_bpd_upd_meta,
    lv_bpd_upd_cond,
    lv_bpd_upd_taken,
    lv_bpd_upd_lost,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_pf_valid,
    lv_pf_ready,
    lv_pf_vaddr,
    lv_flush_all,
    lv_flush_mask,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_evt_rdr_p2,
    lv_evt_rdr_p1,
    lv_al_take_f1,
    lv_al_idx_f1,
    lv_fbi_end_f1,
    lv_fbi_taken_f1,
    lv_fbi_tslot_f1,
    lv_fbi_target_f1,
    lv_fbi_slot_f1,
    lv_drop_f2,
    lv_fix_valid_p2,
    lv_fix_end_p2,
    lv_fix_taken_p2,
    lv_fix_target_p2,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_cfi_f2,
    lv_pd_target_f2,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_blk_end,
    lv_r2_tq_new,
    lv_r2_tq_idx,
    lv_r2_ckpt_valid,
    lv_r2_ckpt,
    lv_r2_pc,
    lv_r2_rvc,
    lv_r2_cfi,
    lv_r2_br_slot,
    lv_r2_pred_taken,
    lv_r2_role,
    lv_tq_head,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_tq_idx,
    lv_res_taken,
    lv_res_target,
    lv_res_mispredict,
    lv_res_diverged,
    lv_ret_valid,
    lv_ret_tq_valid,
    lv_ret_tq_idx,
    lv_ret_blk_end,
    lv_ret_pc,
    lv_ret_rvc,
    lv_ret_cfi,
    lv_ret_br_slot,
    lv_ret_taken,
    lv_ret_target,
    lv_ret_false_path,
    lv_ret_role,
    lv_bred_valid,
    lv_bred_kind,
    lv_bred_target,
    lv_pred_force_p2,
    lv_pred_guard_dir_p2,
    lv_pred_guard_tgt_p2,
    lv_pred_jcand_p2,
    lv_pred_jtarget_p2,
    lv_pred_gmoved_p2,
    lv_pred_jmoved_p2,
    lv_pred_meta_p2,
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
    lv_pred_trn_valid,
    lv_pred_trn_pc,
    lv_pred_trn_slot,
    lv_pred_trn_cond,
    lv_pred_trn_taken,
    lv_pred_trn_meta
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
  input wire [LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  // Return stack repair and committed copy
  output wire lv_ras_fix_valid;
  output wire [LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  output wire lv_ras_fix_push;
  output wire lv_ras_fix_pop;
  output wire [LV_VA_W-1:0] lv_ras_fix_addr;
  output wire lv_ras_cmt_restore;
  output wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  output wire [LV_RET_N-1:0] lv_ras_cmt_push;
  output wire [LV_RET_N-1:0] lv_ras_cmt_pop;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  // L0 fill and target training
  output wire lv_l0_wr_valid;
  output wire [LV_VA_W-1:0] lv_l0_wr_pc;
  output wire [SLOTS_W-1:0] lv_l0_wr_slot;
  output wire [LV_FB_SLOTS-1:0] lv_l0_wr_taken;
  output wire [LV_VA_W-1:0] lv_l0_wr_target;
  output wire lv_btb_upd_valid;
  input wire lv_btb_upd_ready;
  output wire [LV_VA_W-1:0] lv_btb_upd_pc;
  output wire [SLOTS_W-1:0] lv_btb_upd_slot;
  output wire [TGTS_W-1:0] lv_btb_upd_target;
  output wire [LV_BTB_META_W-1:0] lv_btb_upd_meta;
  output wire lv_ind_upd_valid;
  output wire [LV_VA_W-1:0] lv_ind_upd_pc;
  output wire [LV_PATH_W-1:0] lv_ind_upd_path;
  output wire [LV_VA_W-1:0] lv_ind_upd_target;
  input wire lv_btb_steal_p0;

  // Direction predictor
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  input wire [LV_BPD_META_W-1:0] lv_bpd_meta_p2;
  input wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  input wire lv_bpd_steal_p0;
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  output wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  output wire lv_hist_path_valid_p2;
  output wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  output wire lv_hist_fix_valid;
  output wire [LV_HIST_W-1:0] lv_hist_fix_state;
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_fix_shift;
  output wire [LV_FB_SLOTS:0] lv_hist_fix_bits;
  output wire lv_hist_fix_path_valid;
  output wire [LV_VA_W-1:0] lv_hist_fix_path_tgt;
  output wire lv_hist_cmt_restore;
  output wire [LV_RET_N-1:0] lv_hist_cmt_br;
  output wire [LV_RET_N-1:0] lv_hist_cmt_taken;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;
  output wire lv_bpd_upd_valid;
  input wire lv_bpd_upd_ready;
  output wire [LV_VA_W-1:0] lv_bpd_upd_pc;
  output wire [LV_BPD_META_W-1:0] lv_bpd_upd_meta;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_upd_cond;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_upd_taken;
  output wire lv_bpd_upd_lost;

  // Fetch and prefetch
  output wire lv_fetch_valid_f0;
  input wire lv_fetch_ready_f0;
  output wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  output wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  output wire lv_pf_valid;
  input wire lv_pf_ready;
  output wire [LV_VA_W-1:0] lv_pf_vaddr;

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
  input wire lv_al_take_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  output wire [LV_FB_END_W-1:0] lv_fbi_end_f1;
  output wire lv_fbi_taken_f1;
  output wire lv_fbi_tslot_f1;
  output wire [LV_VA_W-1:0] lv_fbi_target_f1;
  output wire [SLOTS_W-1:0] lv_fbi_slot_f1;
  output wire lv_drop_f2;
  output wire lv_fix_valid_p2;
  output wire [LV_FB_END_W-1:0] lv_fix_end_p2;
  output wire lv_fix_taken_p2;
  output wire [LV_VA_W-1:0] lv_fix_target_p2;
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_FB_HW_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire [LV_CFI_W-1:0] lv_pd_cfi_f2;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;

  // Rename
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_blk_end;
  input wire [LV_DISP_N-1:0] lv_r2_tq_new;
  input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_r2_pc;
  input wire [LV_DISP_N-1:0] lv_r2_rvc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_r2_cfi;
  // The snapshot finds older slots by offset, so the slot and direction
  // reported by rename are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_DISP_N*LV_SLOT_W-1:0] lv_r2_br_slot;
  input wire [LV_DISP_N-1:0] lv_r2_pred_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_r2_role;
  output wire [LV_TQ_IDX_W:0] lv_tq_head;

  // Back end
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  // Outcomes are trained from retirement, not from resolution
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_RES_N*LV_TQ_IDX_W-1:0] lv_res_tq_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_RES_N-1:0] lv_res_taken;
  input wire [LV_RES_N*LV_VA_W-1:0] lv_res_target;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire [LV_RET_N-1:0] lv_ret_valid;
  input wire [LV_RET_N-1:0] lv_ret_tq_valid;
  input wire [LV_RET_N*LV_TQ_IDX_W-1:0] lv_ret_tq_idx;
  input wire [LV_RET_N-1:0] lv_ret_blk_end;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ret_pc;
  input wire [LV_RET_N-1:0] lv_ret_rvc;
  input wire [LV_RET_N*LV_CFI_W-1:0] lv_ret_cfi;
  input wire [LV_RET_N*LV_SLOT_W-1:0] lv_ret_br_slot;
  input wire [LV_RET_N-1:0] lv_ret_taken;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ret_target;
  input wire [LV_RET_N-1:0] lv_ret_false_path;
  input wire [LV_RET_N*LV_ROLE_W-1:0] lv_ret_role;
  input wire lv_bred_valid;
  // Every redirect kind restarts fetch the same way
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_BRK_W-1:0] lv_bred_kind;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bred_target;

  // Predication
  input wire [LV_FB_SLOTS-1:0] lv_pred_force_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  input wire [LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  input wire [LV_VA_W-1:0] lv_pred_jtarget_p2;
  input wire lv_pred_gmoved_p2;
  input wire lv_pred_jmoved_p2;
  input wire [LV_PRED_META_W-1:0] lv_pred_meta_p2;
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
  output wire lv_pred_trn_valid;
  output wire [LV_VA_W-1:0] lv_pred_trn_pc;
  output wire [SLOTS_W-1:0] lv_pred_trn_slot;
  output wire [LV_FB_SLOTS-1:0] lv_pred_trn_cond;
  output wire [LV_FB_SLOTS-1:0] lv_pred_trn_taken;
  output wire [LV_PRED_META_W-1:0] lv_pred_trn_meta;

  // ===========================================================================
  // Prediction, entries and repair
  // ===========================================================================

  wire [PTR_W-1:0] lv_head;
  wire lv_live_p2;
  wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  wire lv_train_hold;
  wire [PRED_W-1:0] lv_meta_p2;
  wire lv_copy_busy;
  wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  wire [PTR_W-1:0] lv_copy_ptr;
  wire [LV_VA_W-1:0] lv_rd_copy_start;
  wire [SLOTS_W-1:0] lv_rd_copy_slot;
  wire lv_rd_copy_fixed;
  wire [LV_FB_SLOTS-1:0] lv_rd_copy_tslot;
  wire [LV_VA_W-1:0] lv_rd_copy_target;

  lv_ftq_core u_core (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_bp_valid_p0        (lv_bp_valid_p0),
      .lv_bp_pc_p0           (lv_bp_pc_p0),
      .lv_bp_path_p0         (lv_bp_path_p0),
      .lv_l0_hit_p0          (lv_l0_hit_p0),
      .lv_l0_slot_p0         (lv_l0_slot_p0),
      .lv_l0_taken_p0        (lv_l0_taken_p0),
      .lv_l0_target_p0       (lv_l0_target_p0),
      .lv_btb_hit_p1         (lv_btb_hit_p1),
      .lv_btb_slot_p1        (lv_btb_slot_p1),
      .lv_btb_target_p1      (lv_btb_target_p1),
      .lv_btb_meta_p1        (lv_btb_meta_p1),
      .lv_ras_top_p2         (lv_ras_top_p2),
      .lv_ind_hit_p2         (lv_ind_hit_p2),
      .lv_ind_target_p2      (lv_ind_target_p2),
      .lv_ras_push_p2        (lv_ras_push_p2),
      .lv_ras_pop_p2         (lv_ras_pop_p2),
      .lv_ras_addr_p2        (lv_ras_addr_p2),
      .lv_ras_ckpt_p2        (lv_ras_ckpt_p2),
      .lv_ras_fix_valid      (lv_ras_fix_valid),
      .lv_ras_fix_ckpt       (lv_ras_fix_ckpt),
      .lv_ras_fix_push       (lv_ras_fix_push),
      .lv_ras_fix_pop        (lv_ras_fix_pop),
      .lv_ras_fix_addr       (lv_ras_fix_addr),
      .lv_l0_wr_valid        (lv_l0_wr_valid),
      .lv_l0_wr_pc           (lv_l0_wr_pc),
      .lv_l0_wr_slot         (lv_l0_wr_slot),
      .lv_l0_wr_taken        (lv_l0_wr_taken),
      .lv_l0_wr_target       (lv_l0_wr_target),
      .lv_btb_steal_p0       (lv_btb_steal_p0),
      .lv_bpd_taken_p1       (lv_bpd_taken_p1),
      .lv_bpd_taken_p2       (lv_bpd_taken_p2),
      .lv_pred_noshift_p2    (lv_pred_noshift_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
      .lv_bpd_steal_p0       (lv_bpd_steal_p0),
      .lv_hist_shift_p2      (lv_hist_shift_p2),
      .lv_hist_bits_p2       (lv_hist_bits_p2),
      .lv_hist_path_valid_p2 (lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2   (lv_hist_path_tgt_p2),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_fetch_valid_f0     (lv_fetch_valid_f0),
      .lv_fetch_ready_f0     (lv_fetch_ready_f0),
      .lv_fetch_pc_f0        (lv_fetch_pc_f0),
      .lv_fetch_idx_f0       (lv_fetch_idx_f0),
      .lv_pf_valid           (lv_pf_valid),
      .lv_pf_ready           (lv_pf_ready),
      .lv_pf_vaddr           (lv_pf_vaddr),
      .lv_flush_all          (lv_flush_all),
      .lv_flush_mask         (lv_flush_mask),
      .lv_flush_be           (lv_flush_be),
      .lv_flush_ckpt_valid   (lv_flush_ckpt_valid),
      .lv_flush_ckpt         (lv_flush_ckpt),
      .lv_evt_rdr_p2         (lv_evt_rdr_p2),
      .lv_evt_rdr_p1         (lv_evt_rdr_p1),
      .lv_al_take_f1         (lv_al_take_f1),
      .lv_al_idx_f1          (lv_al_idx_f1),
      .lv_fbi_end_f1         (lv_fbi_end_f1),
      .lv_fbi_taken_f1       (lv_fbi_taken_f1),
      .lv_fbi_tslot_f1       (lv_fbi_tslot_f1),
      .lv_fbi_target_f1      (lv_fbi_target_f1),
      .lv_fbi_slot_f1        (lv_fbi_slot_f1),
      .lv_drop_f2            (lv_drop_f2),
      .lv_pd_valid_f2        (lv_pd_valid_f2),
      .lv_pd_idx_f2          (lv_pd_idx_f2),
      .lv_pd_off_f2          (lv_pd_off_f2),
      .lv_pd_rvc_f2          (lv_pd_rvc_f2),
      .lv_pd_cfi_f2          (lv_pd_cfi_f2),
      .lv_pd_target_f2       (lv_pd_target_f2),
      .lv_r2_valid           (lv_r2_valid),
      .lv_r2_ftq_idx         (lv_r2_ftq_idx),
      .lv_r2_blk_end         (lv_r2_blk_end),
      .lv_r2_ckpt_valid      (lv_r2_ckpt_valid),
      .lv_r2_ckpt            (lv_r2_ckpt),
      .lv_r2_pc              (lv_r2_pc),
      .lv_r2_rvc             (lv_r2_rvc),
      .lv_r2_cfi             (lv_r2_cfi),
      .lv_r2_role            (lv_r2_role),
      .lv_res_valid          (lv_res_valid),
      .lv_res_ckpt           (lv_res_ckpt),
      .lv_res_taken          (lv_res_taken),
      .lv_res_target         (lv_res_target),
      .lv_res_mispredict     (lv_res_mispredict),
      .lv_res_diverged       (lv_res_diverged),
      .lv_bred_valid         (lv_bred_valid),
      .lv_bred_target        (lv_bred_target),
      .lv_pred_force_p2      (lv_pred_force_p2),
      .lv_pred_guard_dir_p2  (lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2  (lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2      (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2    (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2     (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2     (lv_pred_jmoved_p2),
      .lv_blk_live_p1        (lv_blk_live_p1),
      .lv_blk_idx_p1         (lv_blk_idx_p1),
      .lv_blk_live_p2        (lv_blk_live_p2),
      .lv_blk_upd_p2         (lv_blk_upd_p2),
      .lv_blk_final_p2       (lv_blk_final_p2),
      .lv_blk_idx_p2         (lv_blk_idx_p2),
      .lv_blk_slot_p1        (lv_blk_slot_p1),
      .lv_blk_tgts_p1        (lv_blk_tgts_p1),
      .lv_blk_target_p1      (lv_blk_target_p1),
      .lv_blk_taken_p2       (lv_blk_taken_p2),
      .lv_blk_tslot_p2       (lv_blk_tslot_p2),
      .lv_blk_end_p2         (lv_blk_end_p2),
      .lv_head               (lv_head),
      .lv_live_p2            (lv_live_p2),
      .lv_idx_p2             (lv_idx_p2),
      .lv_train_hold         (lv_train_hold),
      .lv_meta_p2            (lv_meta_p2),
      .lv_copy_busy          (lv_copy_busy),
      .lv_copy_idx           (lv_copy_idx),
      .lv_copy_ptr           (lv_copy_ptr),
      .lv_rd_copy_start      (lv_rd_copy_start),
      .lv_rd_copy_slot       (lv_rd_copy_slot),
      .lv_rd_copy_fixed      (lv_rd_copy_fixed),
      .lv_rd_copy_tslot      (lv_rd_copy_tslot),
      .lv_rd_copy_target     (lv_rd_copy_target),
      .lv_fix_valid_p2       (lv_fix_valid_p2),
      .lv_fix_end_p2         (lv_fix_end_p2),
      .lv_fix_taken_p2       (lv_fix_taken_p2),
      .lv_fix_target_p2      (lv_fix_target_p2)
  );

  // ===========================================================================
  // Training queue and committed copies
  // ===========================================================================

  lv_ftq_tq u_tq (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_bred_valid      (lv_bred_valid),
      .lv_train_hold      (lv_train_hold),
      .lv_meta_wen_p2     (lv_live_p2),
      .lv_meta_idx_p2     (lv_idx_p2),
      .lv_meta_wdata_p2   ({lv_pred_meta_p2, lv_bpd_meta_p2, lv_meta_p2}),
      .lv_ftq_head        (lv_head),
      .lv_r2_valid        (lv_r2_valid),
      .lv_r2_ftq_idx      (lv_r2_ftq_idx),
      .lv_r2_tq_new       (lv_r2_tq_new),
      .lv_r2_tq_idx       (lv_r2_tq_idx),
      .lv_copy_idx        (lv_copy_idx),
      .lv_copy_start      (lv_rd_copy_start),
      .lv_copy_slot       (lv_rd_copy_slot),
      .lv_copy_fixed      (lv_rd_copy_fixed),
      .lv_copy_tslot      (lv_rd_copy_tslot),
      .lv_copy_target     (lv_rd_copy_target),
      .lv_copy_busy       (lv_copy_busy),
      .lv_copy_ptr        (lv_copy_ptr),
      .lv_tq_head         (lv_tq_head),
      .lv_ret_valid       (lv_ret_valid),
      .lv_ret_tq_valid    (lv_ret_tq_valid),
      .lv_ret_tq_idx      (lv_ret_tq_idx),
      .lv_ret_blk_end     (lv_ret_blk_end),
      .lv_ret_pc          (lv_ret_pc),
      .lv_ret_rvc         (lv_ret_rvc),
      .lv_ret_cfi         (lv_ret_cfi),
      .lv_ret_br_slot     (lv_ret_br_slot),
      .lv_ret_taken       (lv_ret_taken),
      .lv_ret_target      (lv_ret_target),
      .lv_ret_false_path  (lv_ret_false_path),
      .lv_ret_role        (lv_ret_role),
      .lv_btb_upd_valid   (lv_btb_upd_valid),
      .lv_btb_upd_ready   (lv_btb_upd_ready),
      .lv_btb_upd_pc      (lv_btb_upd_pc),
      .lv_btb_upd_slot    (lv_btb_upd_slot),
      .lv_btb_upd_target  (lv_btb_upd_target),
      .lv_btb_upd_meta    (lv_btb_upd_meta),
      .lv_ind_upd_valid   (lv_ind_upd_valid),
      .lv_ind_upd_pc      (lv_ind_upd_pc),
      .lv_ind_upd_path    (lv_ind_upd_path),
      .lv_ind_upd_target  (lv_ind_upd_target),
      .lv_bpd_upd_valid   (lv_bpd_upd_valid),
      .lv_bpd_upd_ready   (lv_bpd_upd_ready),
      .lv_bpd_upd_pc      (lv_bpd_upd_pc),
      .lv_bpd_upd_meta    (lv_bpd_upd_meta),
      .lv_bpd_upd_cond    (lv_bpd_upd_cond),
      .lv_bpd_upd_taken   (lv_bpd_upd_taken),
      .lv_bpd_upd_lost    (lv_bpd_upd_lost),
      .lv_hist_cmt_restore(lv_hist_cmt_restore),
      .lv_hist_cmt_br     (lv_hist_cmt_br),
      .lv_hist_cmt_taken  (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt    (lv_hist_cmt_tgt),
      .lv_ras_cmt_restore (lv_ras_cmt_restore),
      .lv_ras_cmt_valid   (lv_ras_cmt_valid),
      .lv_ras_cmt_push    (lv_ras_cmt_push),
      .lv_ras_cmt_pop     (lv_ras_cmt_pop),
      .lv_ras_cmt_addr    (lv_ras_cmt_addr),
      .lv_pred_trn_valid  (lv_pred_trn_valid),
      .lv_pred_trn_pc     (lv_pred_trn_pc),
      .lv_pred_trn_slot   (lv_pred_trn_slot),
      .lv_pred_trn_cond   (lv_pred_trn_cond),
      .lv_pred_trn_taken  (lv_pred_trn_taken),
      .lv_pred_trn_meta   (lv_pred_trn_meta)
  );

endmodule
