// =============================================================================
// lv_ftq_core.v : FTQ prediction, entries and repair
// =============================================================================

module lv_ftq_core (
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
    lv_l0_wr_valid,
    lv_l0_wr_pc,
    lv_l0_wr_slot,
    lv_l0_wr_taken,
    lv_l0_wr_target,
    lv_btb_steal_p0,
    lv_bpd_taken_p1,
    lv_bpd_taken_p2,
    lv_pred_noshift_p2,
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
    lv_r2_ckpt_valid,
    lv_r2_ckpt,
    lv_r2_pc,
    lv_r2_rvc,
    lv_r2_cfi,
    lv_r2_role,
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
    lv_head,
    lv_live_p2,
    lv_idx_p2,
    lv_train_hold,
    lv_meta_p2,
    lv_copy_busy,
    lv_copy_idx,
    lv_copy_ptr,
    lv_rd_copy_start,
    lv_rd_copy_slot,
    lv_rd_copy_fixed,
    lv_rd_copy_tslot,
    lv_rd_copy_target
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
  localparam CNT_W = 3;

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
  input wire [LV_DISP_N-1:0] lv_r2_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_r2_pc;
  input wire [LV_DISP_N-1:0] lv_r2_rvc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_r2_cfi;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_r2_role;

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

  // Training queue
  output wire [PTR_W-1:0] lv_head;
  output wire lv_live_p2;
  output wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  output wire lv_train_hold;
  output wire [PRED_W-1:0] lv_meta_p2;
  input wire lv_copy_busy;
  input wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  input wire [PTR_W-1:0] lv_copy_ptr;
  output wire [LV_VA_W-1:0] lv_rd_copy_start;
  output wire [SLOTS_W-1:0] lv_rd_copy_slot;
  output wire lv_rd_copy_fixed;
  output wire [LV_FB_SLOTS-1:0] lv_rd_copy_tslot;
  output wire [LV_VA_W-1:0] lv_rd_copy_target;

  // Pointer state that the bound proof checker reads in full
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PTR_W-1:0] lv_tail;
  wire [PTR_W-1:0] lv_fetch_ptr;
  wire [PTR_W-1:0] lv_pf_cand;
  wire [PTR_W-1:0] lv_keep_ptr;
  wire [LV_FTQ_IDX_W-1:0] lv_part_idx;
  wire [CNT_W-1:0] lv_release;
  wire lv_pf_done;
  /* verilator lint_on UNUSEDSIGNAL */

  wire lv_live_p1;
  wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  wire lv_pd_win;
  wire lv_res_win;
  wire lv_res_win_taken;
  wire [LV_VA_W-1:0] lv_res_win_target;
  wire lv_part_valid;
  wire [PTR_W-1:0] lv_part_tail;
  wire lv_part_self;
  wire lv_pf_hold;
  wire lv_room_p0;
  wire lv_sent_p2;
  wire lv_rd_info_p2;
  wire [LV_FB_END_W-1:0] lv_p0_end;
  wire lv_p0_taken;
  wire lv_p0_tslot;
  wire [LV_VA_W-1:0] lv_p0_target;
  wire [SLOTS_W-1:0] lv_p0_slot;
  wire lv_p0_straddle;
  wire [LV_FB_END_W-1:0] lv_p1_end;
  wire lv_p1_taken;
  wire lv_p1_tslot;
  wire [LV_VA_W-1:0] lv_p1_target;
  wire [SLOTS_W-1:0] lv_p1_slot;
  wire [LV_FB_END_W-1:0] lv_p2_end;
  wire lv_p2_taken;
  wire lv_p2_tslot;
  wire [LV_VA_W-1:0] lv_p2_target;
  wire [LV_FB_SLOTS-1:0] lv_p2_shift;

  // ===========================================================================
  // Prediction pipeline and redirects
  // ===========================================================================

  lv_ftq_front u_front (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .lv_ras_top_p2        (lv_ras_top_p2),
      .lv_ind_hit_p2        (lv_ind_hit_p2),
      .lv_ind_target_p2     (lv_ind_target_p2),
      .lv_ras_push_p2       (lv_ras_push_p2),
      .lv_ras_pop_p2        (lv_ras_pop_p2),
      .lv_ras_addr_p2       (lv_ras_addr_p2),
      .lv_l0_wr_valid       (lv_l0_wr_valid),
      .lv_l0_wr_pc          (lv_l0_wr_pc),
      .lv_l0_wr_slot        (lv_l0_wr_slot),
      .lv_l0_wr_taken       (lv_l0_wr_taken),
      .lv_l0_wr_target      (lv_l0_wr_target),
      .lv_btb_steal_p0      (lv_btb_steal_p0),
      .lv_bpd_taken_p1      (lv_bpd_taken_p1),
      .lv_bpd_taken_p2      (lv_bpd_taken_p2),
      .lv_pred_noshift_p2   (lv_pred_noshift_p2),
      .lv_bpd_steal_p0      (lv_bpd_steal_p0),
      .lv_hist_shift_p2     (lv_hist_shift_p2),
      .lv_hist_bits_p2      (lv_hist_bits_p2),
      .lv_hist_path_valid_p2(lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2  (lv_hist_path_tgt_p2),
      .lv_flush_all         (lv_flush_all),
      .lv_flush_mask        (lv_flush_mask),
      .lv_flush_be          (lv_flush_be),
      .lv_flush_ckpt_valid  (lv_flush_ckpt_valid),
      .lv_flush_ckpt        (lv_flush_ckpt),
      .lv_evt_rdr_p2        (lv_evt_rdr_p2),
      .lv_evt_rdr_p1        (lv_evt_rdr_p1),
      .lv_drop_f2           (lv_drop_f2),
      .lv_pd_valid_f2       (lv_pd_valid_f2),
      .lv_pd_idx_f2         (lv_pd_idx_f2),
      .lv_pd_target_f2      (lv_pd_target_f2),
      .lv_res_valid         (lv_res_valid),
      .lv_res_ckpt          (lv_res_ckpt),
      .lv_res_taken         (lv_res_taken),
      .lv_res_target        (lv_res_target),
      .lv_res_mispredict    (lv_res_mispredict),
      .lv_res_diverged      (lv_res_diverged),
      .lv_bred_valid        (lv_bred_valid),
      .lv_bred_target       (lv_bred_target),
      .lv_pred_force_p2     (lv_pred_force_p2),
      .lv_pred_guard_dir_p2 (lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2 (lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2     (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2   (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2    (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2    (lv_pred_jmoved_p2),
      .lv_blk_live_p1       (lv_blk_live_p1),
      .lv_blk_idx_p1        (lv_blk_idx_p1),
      .lv_blk_live_p2       (lv_blk_live_p2),
      .lv_blk_upd_p2        (lv_blk_upd_p2),
      .lv_blk_final_p2      (lv_blk_final_p2),
      .lv_blk_idx_p2        (lv_blk_idx_p2),
      .lv_blk_slot_p1       (lv_blk_slot_p1),
      .lv_blk_tgts_p1       (lv_blk_tgts_p1),
      .lv_blk_target_p1     (lv_blk_target_p1),
      .lv_blk_taken_p2      (lv_blk_taken_p2),
      .lv_blk_tslot_p2      (lv_blk_tslot_p2),
      .lv_blk_end_p2        (lv_blk_end_p2),
      .lv_alloc_idx_p0      (lv_tail[LV_FTQ_IDX_W-1:0]),
      .lv_part_idx          (lv_part_idx),
      .lv_head              (lv_head),
      .lv_live_p1           (lv_live_p1),
      .lv_live_p2           (lv_live_p2),
      .lv_idx_p1            (lv_idx_p1),
      .lv_idx_p2            (lv_idx_p2),
      .lv_pd_win            (lv_pd_win),
      .lv_res_win           (lv_res_win),
      .lv_res_win_taken     (lv_res_win_taken),
      .lv_res_win_target    (lv_res_win_target),
      .lv_part_valid        (lv_part_valid),
      .lv_part_tail         (lv_part_tail),
      .lv_part_self         (lv_part_self),
      .lv_train_hold        (lv_train_hold),
      .lv_pf_hold           (lv_pf_hold),
      .lv_room_p0           (lv_room_p0),
      .lv_sent_p2           (lv_sent_p2),
      .lv_rd_info_p2        (lv_rd_info_p2),
      .lv_p0_end            (lv_p0_end),
      .lv_p0_taken          (lv_p0_taken),
      .lv_p0_tslot          (lv_p0_tslot),
      .lv_p0_target         (lv_p0_target),
      .lv_p0_slot           (lv_p0_slot),
      .lv_p0_straddle       (lv_p0_straddle),
      .lv_p1_end            (lv_p1_end),
      .lv_p1_taken          (lv_p1_taken),
      .lv_p1_tslot          (lv_p1_tslot),
      .lv_p1_target         (lv_p1_target),
      .lv_p1_slot           (lv_p1_slot),
      .lv_p2_end            (lv_p2_end),
      .lv_p2_taken          (lv_p2_taken),
      .lv_p2_tslot          (lv_p2_tslot),
      .lv_p2_target         (lv_p2_target),
      .lv_p2_shift          (lv_p2_shift),
      .lv_meta_p2           (lv_meta_p2),
      .lv_fix_valid_p2      (lv_fix_valid_p2),
      .lv_fix_end_p2        (lv_fix_end_p2),
      .lv_fix_taken_p2      (lv_fix_taken_p2),
      .lv_fix_target_p2     (lv_fix_target_p2)
  );

  // ===========================================================================
  // Entries, pointers and repair
  // ===========================================================================

  lv_ftq_store u_store (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_bp_valid_p0        (lv_bp_valid_p0),
      .lv_bp_pc_p0           (lv_bp_pc_p0),
      .lv_ras_ckpt_p2        (lv_ras_ckpt_p2),
      .lv_ras_fix_valid      (lv_ras_fix_valid),
      .lv_ras_fix_ckpt       (lv_ras_fix_ckpt),
      .lv_ras_fix_push       (lv_ras_fix_push),
      .lv_ras_fix_pop        (lv_ras_fix_pop),
      .lv_ras_fix_addr       (lv_ras_fix_addr),
      .lv_pred_noshift_p2    (lv_pred_noshift_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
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
      .lv_flush_ckpt         (lv_flush_ckpt),
      .lv_al_take_f1         (lv_al_take_f1),
      .lv_al_idx_f1          (lv_al_idx_f1),
      .lv_fbi_end_f1         (lv_fbi_end_f1),
      .lv_fbi_taken_f1       (lv_fbi_taken_f1),
      .lv_fbi_tslot_f1       (lv_fbi_tslot_f1),
      .lv_fbi_target_f1      (lv_fbi_target_f1),
      .lv_fbi_slot_f1        (lv_fbi_slot_f1),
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
      .lv_bred_valid         (lv_bred_valid),
      .lv_tail               (lv_tail),
      .lv_fetch_ptr          (lv_fetch_ptr),
      .lv_pf_cand            (lv_pf_cand),
      .lv_keep_ptr           (lv_keep_ptr),
      .lv_release            (lv_release),
      .lv_pf_done            (lv_pf_done),
      .lv_head               (lv_head),
      .lv_live_p1            (lv_live_p1),
      .lv_live_p2            (lv_live_p2),
      .lv_idx_p1             (lv_idx_p1),
      .lv_idx_p2             (lv_idx_p2),
      .lv_pd_win             (lv_pd_win),
      .lv_res_win            (lv_res_win),
      .lv_res_win_taken      (lv_res_win_taken),
      .lv_res_win_target     (lv_res_win_target),
      .lv_part_valid         (lv_part_valid),
      .lv_part_tail          (lv_part_tail),
      .lv_part_self          (lv_part_self),
      .lv_pf_hold            (lv_pf_hold),
      .lv_room_p0            (lv_room_p0),
      .lv_sent_p2            (lv_sent_p2),
      .lv_rd_info_p2         (lv_rd_info_p2),
      .lv_p0_end             (lv_p0_end),
      .lv_p0_taken           (lv_p0_taken),
      .lv_p0_tslot           (lv_p0_tslot),
      .lv_p0_target          (lv_p0_target),
      .lv_p0_slot            (lv_p0_slot),
      .lv_p0_straddle        (lv_p0_straddle),
      .lv_p1_end             (lv_p1_end),
      .lv_p1_taken           (lv_p1_taken),
      .lv_p1_tslot           (lv_p1_tslot),
      .lv_p1_target          (lv_p1_target),
      .lv_p1_slot            (lv_p1_slot),
      .lv_p2_end             (lv_p2_end),
      .lv_p2_taken           (lv_p2_taken),
      .lv_p2_tslot           (lv_p2_tslot),
      .lv_p2_target          (lv_p2_target),
      .lv_p2_shift           (lv_p2_shift),
      .lv_copy_busy          (lv_copy_busy),
      .lv_copy_idx           (lv_copy_idx),
      .lv_copy_ptr           (lv_copy_ptr),
      .lv_rd_copy_start      (lv_rd_copy_start),
      .lv_rd_copy_slot       (lv_rd_copy_slot),
      .lv_rd_copy_fixed      (lv_rd_copy_fixed),
      .lv_rd_copy_tslot      (lv_rd_copy_tslot),
      .lv_rd_copy_target     (lv_rd_copy_target)
  );

endmodule
