// =============================================================================
// lv_btb.v : target buffers, indirect predictor and return stack
// =============================================================================

module lv_btb (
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
    lv_btb_steal_p0
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Prediction request
  input wire lv_bp_valid_p0;
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_PATH_W-1:0] lv_bp_path_p0;

  // L0 result
  output wire lv_l0_hit_p0;
  output wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_l0_slot_p0;
  output wire [LV_FB_SLOTS-1:0] lv_l0_taken_p0;
  output wire [LV_VA_W-1:0] lv_l0_target_p0;

  // Main BTB result
  output wire lv_btb_hit_p1;
  output wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_btb_slot_p1;
  output wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_btb_target_p1;
  output wire [LV_BTB_META_W-1:0] lv_btb_meta_p1;

  // Return stack and indirect target
  output wire [LV_VA_W-1:0] lv_ras_top_p2;
  output wire lv_ind_hit_p2;
  output wire [LV_VA_W-1:0] lv_ind_target_p2;
  input wire lv_ras_push_p2;
  input wire lv_ras_pop_p2;
  input wire [LV_VA_W-1:0] lv_ras_addr_p2;
  output wire [LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  // Return stack repair and committed copy
  input wire lv_ras_fix_valid;
  input wire [LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  input wire lv_ras_fix_push;
  input wire lv_ras_fix_pop;
  input wire [LV_VA_W-1:0] lv_ras_fix_addr;
  input wire lv_ras_cmt_restore;
  input wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  input wire [LV_RET_N-1:0] lv_ras_cmt_push;
  input wire [LV_RET_N-1:0] lv_ras_cmt_pop;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  // L0 fill
  input wire lv_l0_wr_valid;
  input wire [LV_VA_W-1:0] lv_l0_wr_pc;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_l0_wr_slot;
  input wire [LV_FB_SLOTS-1:0] lv_l0_wr_taken;
  input wire [LV_VA_W-1:0] lv_l0_wr_target;

  // Training
  input wire lv_btb_upd_valid;
  output wire lv_btb_upd_ready;
  input wire [LV_VA_W-1:0] lv_btb_upd_pc;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_btb_upd_slot;
  input wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_btb_upd_target;
  input wire [LV_BTB_META_W-1:0] lv_btb_upd_meta;
  input wire lv_ind_upd_valid;
  input wire [LV_VA_W-1:0] lv_ind_upd_pc;
  input wire [LV_PATH_W-1:0] lv_ind_upd_path;
  input wire [LV_VA_W-1:0] lv_ind_upd_target;
  output wire lv_btb_steal_p0;

  // ===========================================================================
  // Tables
  // ===========================================================================

  lv_btb_l0 u_l0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_bp_pc_p0    (lv_bp_pc_p0),
      .lv_l0_hit_p0   (lv_l0_hit_p0),
      .lv_l0_slot_p0  (lv_l0_slot_p0),
      .lv_l0_taken_p0 (lv_l0_taken_p0),
      .lv_l0_target_p0(lv_l0_target_p0),
      .lv_l0_wr_valid (lv_l0_wr_valid),
      .lv_l0_wr_pc    (lv_l0_wr_pc),
      .lv_l0_wr_slot  (lv_l0_wr_slot),
      .lv_l0_wr_taken (lv_l0_wr_taken),
      .lv_l0_wr_target(lv_l0_wr_target)
  );

  lv_btb_main u_main (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_bp_valid_p0   (lv_bp_valid_p0),
      .lv_bp_pc_p0      (lv_bp_pc_p0),
      .lv_btb_hit_p1    (lv_btb_hit_p1),
      .lv_btb_slot_p1   (lv_btb_slot_p1),
      .lv_btb_target_p1 (lv_btb_target_p1),
      .lv_btb_meta_p1   (lv_btb_meta_p1),
      .lv_btb_upd_valid (lv_btb_upd_valid),
      .lv_btb_upd_ready (lv_btb_upd_ready),
      .lv_btb_upd_pc    (lv_btb_upd_pc),
      .lv_btb_upd_slot  (lv_btb_upd_slot),
      .lv_btb_upd_target(lv_btb_upd_target),
      .lv_btb_upd_meta  (lv_btb_upd_meta),
      .lv_btb_steal_p0  (lv_btb_steal_p0)
  );

  lv_btb_ind u_ind (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_bp_valid_p0   (lv_bp_valid_p0),
      .lv_bp_pc_p0      (lv_bp_pc_p0),
      .lv_bp_path_p0    (lv_bp_path_p0),
      .lv_ind_hit_p2    (lv_ind_hit_p2),
      .lv_ind_target_p2 (lv_ind_target_p2),
      .lv_ind_upd_valid (lv_ind_upd_valid),
      .lv_ind_upd_pc    (lv_ind_upd_pc),
      .lv_ind_upd_path  (lv_ind_upd_path),
      .lv_ind_upd_target(lv_ind_upd_target)
  );

  lv_btb_ras u_ras (
      .clk               (clk),
      .rst_n             (rst_n),
      .lv_ras_top_p2     (lv_ras_top_p2),
      .lv_ras_push_p2    (lv_ras_push_p2),
      .lv_ras_pop_p2     (lv_ras_pop_p2),
      .lv_ras_addr_p2    (lv_ras_addr_p2),
      .lv_ras_ckpt_p2    (lv_ras_ckpt_p2),
      .lv_ras_fix_valid  (lv_ras_fix_valid),
      .lv_ras_fix_ckpt   (lv_ras_fix_ckpt),
      .lv_ras_fix_push   (lv_ras_fix_push),
      .lv_ras_fix_pop    (lv_ras_fix_pop),
      .lv_ras_fix_addr   (lv_ras_fix_addr),
      .lv_ras_cmt_restore(lv_ras_cmt_restore),
      .lv_ras_cmt_valid  (lv_ras_cmt_valid),
      .lv_ras_cmt_push   (lv_ras_cmt_push),
      .lv_ras_cmt_pop    (lv_ras_cmt_pop),
      .lv_ras_cmt_addr   (lv_ras_cmt_addr)
  );

endmodule
