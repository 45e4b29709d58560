// =============================================================================
// lv_ren.v : six-wide rename, r1 and r2
// =============================================================================

module lv_ren (
    clk,
    rst_n,
    lv_flush_all,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_de_valid,
    lv_de_ready,
    lv_de_pc,
    lv_de_insn,
    lv_de_rvc,
    lv_de_ftq_idx,
    lv_de_blk_end,
    lv_de_pred_taken,
    lv_de_pred_target,
    lv_de_br_slot,
    lv_de_fu,
    lv_de_op,
    lv_de_imm,
    lv_de_use_imm,
    lv_de_src1_valid,
    lv_de_src1_class,
    lv_de_src1_lreg,
    lv_de_src2_valid,
    lv_de_src2_class,
    lv_de_src2_lreg,
    lv_de_src3_valid,
    lv_de_src3_class,
    lv_de_src3_lreg,
    lv_de_dst_valid,
    lv_de_dst_class,
    lv_de_dst_lreg,
    lv_de_cfi,
    lv_de_ckpt_valid,
    lv_de_ckpt,
    lv_de_flt,
    lv_de_tval,
    lv_de_role,
    lv_de_gtag,
    lv_de_path,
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
    lv_ret_valid,
    lv_ret_dst_valid,
    lv_ret_dst_class,
    lv_ret_dst_lreg,
    lv_ret_dst_preg,
    lv_ret_dst_old,
    lv_evt_stall_preg,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_pc,
    lv_dis_insn,
    lv_dis_rvc,
    lv_dis_fu,
    lv_dis_op,
    lv_dis_imm,
    lv_dis_use_imm,
    lv_dis_src1_valid,
    lv_dis_src1_class,
    lv_dis_src1_preg,
    lv_dis_src2_valid,
    lv_dis_src2_class,
    lv_dis_src2_preg,
    lv_dis_src3_valid,
    lv_dis_src3_class,
    lv_dis_src3_preg,
    lv_dis_dst_valid,
    lv_dis_dst_class,
    lv_dis_dst_lreg,
    lv_dis_dst_preg,
    lv_dis_dst_old,
    lv_dis_cfi,
    lv_dis_br_slot,
    lv_dis_pred_taken,
    lv_dis_pred_target,
    lv_dis_ckpt_valid,
    lv_dis_ckpt,
    lv_dis_tq_valid,
    lv_dis_tq_idx,
    lv_dis_blk_end,
    lv_dis_flt,
    lv_dis_tval,
    lv_dis_role,
    lv_dis_gtag,
    lv_dis_path
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam N = LV_DISP_N;
  localparam OPND_N = 4;
  localparam DST = 3;
  localparam SLOT_W = $clog2(LV_DISP_N);
  localparam CNT_W = $clog2(LV_DISP_N + 1);
  localparam IMM_W = 32;
  localparam FL_IDX_W = 8;
  localparam MAP_W = 32 * LV_PREG_W;
  localparam TQ_PTR_W = LV_TQ_IDX_W + 1;

  // Dispatch bundle layout, fields in port order
  localparam OUT_W = N * (1 + LV_VA_W + LV_INSN_W + 1 + LV_FU_W + LV_OP_W + IMM_W + 1 + 3 * (2 + LV_PREG_W) +
      2 + LV_LREG_W + 2 * LV_PREG_W + LV_CFI_W + LV_SLOT_W + 1 + LV_VA_W + 1 + LV_CKPT_IDX_W +
      1 + LV_TQ_IDX_W + 1 + LV_FLT_W + LV_VA_W + LV_ROLE_W + LV_GTAG_W + 1);

  // Fields that pass from decode to dispatch unchanged
  localparam PAY_W = N * (LV_VA_W + LV_INSN_W + 1 + LV_FTQ_IDX_W + 1 + 1 + LV_VA_W + LV_SLOT_W +
      LV_FU_W + LV_OP_W + IMM_W + 1 + LV_CFI_W + LV_FLT_W + LV_VA_W + LV_ROLE_W + LV_GTAG_W + 1);

  input wire clk;
  input wire rst_n;

  // Flush
  input wire lv_flush_all;
  input wire lv_flush_be;
  input wire lv_flush_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Decoded group from decode
  input wire [N-1:0] lv_de_valid;
  output wire lv_de_ready;
  input wire [N*LV_VA_W-1:0] lv_de_pc;
  input wire [N*LV_INSN_W-1:0] lv_de_insn;
  input wire [N-1:0] lv_de_rvc;
  input wire [N*LV_FTQ_IDX_W-1:0] lv_de_ftq_idx;
  input wire [N-1:0] lv_de_blk_end;
  input wire [N-1:0] lv_de_pred_taken;
  input wire [N*LV_VA_W-1:0] lv_de_pred_target;
  input wire [N*LV_SLOT_W-1:0] lv_de_br_slot;
  input wire [N*LV_FU_W-1:0] lv_de_fu;
  input wire [N*LV_OP_W-1:0] lv_de_op;
  input wire [N*IMM_W-1:0] lv_de_imm;
  input wire [N-1:0] lv_de_use_imm;
  input wire [N-1:0] lv_de_src1_valid;
  input wire [N-1:0] lv_de_src1_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src1_lreg;
  input wire [N-1:0] lv_de_src2_valid;
  input wire [N-1:0] lv_de_src2_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src2_lreg;
  input wire [N-1:0] lv_de_src3_valid;
  input wire [N-1:0] lv_de_src3_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src3_lreg;
  input wire [N-1:0] lv_de_dst_valid;
  input wire [N-1:0] lv_de_dst_class;
  input wire [N*LV_LREG_W-1:0] lv_de_dst_lreg;
  input wire [N*LV_CFI_W-1:0] lv_de_cfi;
  input wire [N-1:0] lv_de_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_de_ckpt;
  input wire [N*LV_FLT_W-1:0] lv_de_flt;
  input wire [N*LV_VA_W-1:0] lv_de_tval;
  input wire [N*LV_ROLE_W-1:0] lv_de_role;
  input wire [N*LV_GTAG_W-1:0] lv_de_gtag;
  input wire [N-1:0] lv_de_path;

  // Report to the FTQ
  output wire [N-1:0] lv_r2_valid;
  output wire [N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  output wire [N-1:0] lv_r2_blk_end;
  output wire [N-1:0] lv_r2_tq_new;
  output wire [N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;
  output wire [N-1:0] lv_r2_ckpt_valid;
  output wire [N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  output wire [N*LV_VA_W-1:0] lv_r2_pc;
  output wire [N-1:0] lv_r2_rvc;
  output wire [N*LV_CFI_W-1:0] lv_r2_cfi;
  output wire [N*LV_SLOT_W-1:0] lv_r2_br_slot;
  output wire [N-1:0] lv_r2_pred_taken;
  output wire [N*LV_ROLE_W-1:0] lv_r2_role;
  input wire [TQ_PTR_W-1:0] lv_tq_head;

  // Retirement
  input wire [N-1:0] lv_ret_valid;
  input wire [N-1:0] lv_ret_dst_valid;
  input wire [N-1:0] lv_ret_dst_class;
  input wire [N*LV_LREG_W-1:0] lv_ret_dst_lreg;
  input wire [N*LV_PREG_W-1:0] lv_ret_dst_preg;
  input wire [N*LV_PREG_W-1:0] lv_ret_dst_old;

  // Counter event
  output wire lv_evt_stall_preg;

  // Dispatch
  output wire lv_dis_valid;
  input wire lv_dis_ready;
  output wire [N-1:0] lv_dis_slot_valid;
  output wire [N*LV_VA_W-1:0] lv_dis_pc;
  output wire [N*LV_INSN_W-1:0] lv_dis_insn;
  output wire [N-1:0] lv_dis_rvc;
  output wire [N*LV_FU_W-1:0] lv_dis_fu;
  output wire [N*LV_OP_W-1:0] lv_dis_op;
  output wire [N*IMM_W-1:0] lv_dis_imm;
  output wire [N-1:0] lv_dis_use_imm;
  output wire [N-1:0] lv_dis_src1_valid;
  output wire [N-1:0] lv_dis_src1_class;
  output wire [N*LV_PREG_W-1:0] lv_dis_src1_preg;
  output wire [N-1:0] lv_dis_src2_valid;
  output wire [N-1:0] lv_dis_src2_class;
  output wire [N*LV_PREG_W-1:0] lv_dis_src2_preg;
  output wire [N-1:0] lv_dis_src3_valid;
  output wire [N-1:0] lv_dis_src3_class;
  output wire [N*LV_PREG_W-1:0] lv_dis_src3_preg;
  output wire [N-1:0] lv_dis_dst_valid;
  output wire [N-1:0] lv_dis_dst_class;
  output wire [N*LV_LREG_W-1:0] lv_dis_dst_lreg;
  output wire [N*LV_PREG_W-1:0] lv_dis_dst_preg;
  output wire [N*LV_PREG_W-1:0] lv_dis_dst_old;
  output wire [N*LV_CFI_W-1:0] lv_dis_cfi;
  output wire [N*LV_SLOT_W-1:0] lv_dis_br_slot;
  output wire [N-1:0] lv_dis_pred_taken;
  output wire [N*LV_VA_W-1:0] lv_dis_pred_target;
  output wire [N-1:0] lv_dis_ckpt_valid;
  output wire [N*LV_CKPT_IDX_W-1:0] lv_dis_ckpt;
  output wire [N-1:0] lv_dis_tq_valid;
  output wire [N*LV_TQ_IDX_W-1:0] lv_dis_tq_idx;
  output wire [N-1:0] lv_dis_blk_end;
  output wire [N*LV_FLT_W-1:0] lv_dis_flt;
  output wire [N*LV_VA_W-1:0] lv_dis_tval;
  output wire [N*LV_ROLE_W-1:0] lv_dis_role;
  output wire [N*LV_GTAG_W-1:0] lv_dis_gtag;
  output wire [N-1:0] lv_dis_path;

  integer slot;
  integer opnd;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  wire [N-1:0] lv_valid_r1;
  wire [N-1:0] lv_valid_r2;
  wire lv_go_r2;
  wire lv_fire_r2;
  wire lv_take_r2;
  wire lv_space_r2;
  wire [FL_IDX_W:0] lv_int_free_r2;
  wire [FL_IDX_W:0] lv_fp_free_r2;
  wire [CNT_W-1:0] lv_int_need_r2;
  wire [CNT_W-1:0] lv_fp_need_r2;

  // The whole group waits for registers of both classes and a free output entry
  assign lv_go_r2 = (|lv_valid_r2) && lv_space_r2 &&
      ({{(FL_IDX_W + 1 - CNT_W) {1'b0}}, lv_int_need_r2} <= lv_int_free_r2) &&
      ({{(FL_IDX_W + 1 - CNT_W) {1'b0}}, lv_fp_need_r2} <= lv_fp_free_r2);
  assign lv_fire_r2 = lv_go_r2 && !lv_flush_all;
  assign lv_take_r2 = !(|lv_valid_r2) || lv_go_r2;
  assign lv_de_ready = !(|lv_valid_r1) || lv_take_r2;

  // Held for registers alone, with the skid entry free
  assign lv_evt_stall_preg = (|lv_valid_r2) && lv_space_r2 && !lv_go_r2 && !lv_flush_all;

  // ===========================================================================
  // r1, map read and dependency check
  // ===========================================================================

  wire [PAY_W-1:0] lv_de_payload = {
    lv_de_pc,
    lv_de_insn,
    lv_de_rvc,
    lv_de_ftq_idx,
    lv_de_blk_end,
    lv_de_pred_taken,
    lv_de_pred_target,
    lv_de_br_slot,
    lv_de_fu,
    lv_de_op,
    lv_de_imm,
    lv_de_use_imm,
    lv_de_cfi,
    lv_de_flt,
    lv_de_tval,
    lv_de_role,
    lv_de_gtag,
    lv_de_path
  };

  wire [MAP_W-1:0] lv_int_map;
  wire [MAP_W-1:0] lv_fp_map;
  wire [PAY_W-1:0] lv_payload_r1;
  wire [N*OPND_N-1:0] lv_opnd_valid_r1;
  wire [N*OPND_N-1:0] lv_opnd_class_r1;
  wire [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r1;
  wire [N*OPND_N*LV_PREG_W-1:0] lv_opnd_map_r1;
  wire [N*OPND_N-1:0] lv_intra_hit_r1;
  wire [N*OPND_N*SLOT_W-1:0] lv_intra_slot_r1;
  wire [N*OPND_N-1:0] lv_prev_hit_r1;
  wire [N*OPND_N*SLOT_W-1:0] lv_prev_slot_r1;
  wire [N*SLOT_W-1:0] lv_pop_pos_r1;
  wire [CNT_W-1:0] lv_int_need_r1;
  wire [CNT_W-1:0] lv_fp_need_r1;
  wire [N-1:0] lv_ckpt_valid_r1;
  wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r1;
  wire [N-1:0] lv_dst_valid_r2;
  wire [N-1:0] lv_dst_class_r2;
  wire [N*LV_LREG_W-1:0] lv_dst_lreg_r2;

  lv_ren_r1 #(
      .PAY_W(PAY_W)
  ) u_r1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_flush_all    (lv_flush_all),
      .lv_de_ready     (lv_de_ready),
      .lv_de_valid     (lv_de_valid),
      .lv_de_payload   (lv_de_payload),
      .lv_de_src1_valid(lv_de_src1_valid),
      .lv_de_src1_class(lv_de_src1_class),
      .lv_de_src1_lreg (lv_de_src1_lreg),
      .lv_de_src2_valid(lv_de_src2_valid),
      .lv_de_src2_class(lv_de_src2_class),
      .lv_de_src2_lreg (lv_de_src2_lreg),
      .lv_de_src3_valid(lv_de_src3_valid),
      .lv_de_src3_class(lv_de_src3_class),
      .lv_de_src3_lreg (lv_de_src3_lreg),
      .lv_de_dst_valid (lv_de_dst_valid),
      .lv_de_dst_class (lv_de_dst_class),
      .lv_de_dst_lreg  (lv_de_dst_lreg),
      .lv_de_ckpt_valid(lv_de_ckpt_valid),
      .lv_de_ckpt      (lv_de_ckpt),
      .lv_int_map      (lv_int_map),
      .lv_fp_map       (lv_fp_map),
      .lv_valid_r2     (lv_valid_r2),
      .lv_dst_valid_r2 (lv_dst_valid_r2),
      .lv_dst_class_r2 (lv_dst_class_r2),
      .lv_dst_lreg_r2  (lv_dst_lreg_r2),
      .lv_valid_r1     (lv_valid_r1),
      .lv_payload_r1   (lv_payload_r1),
      .lv_opnd_valid_r1(lv_opnd_valid_r1),
      .lv_opnd_class_r1(lv_opnd_class_r1),
      .lv_opnd_lreg_r1 (lv_opnd_lreg_r1),
      .lv_opnd_map_r1  (lv_opnd_map_r1),
      .lv_intra_hit_r1 (lv_intra_hit_r1),
      .lv_intra_slot_r1(lv_intra_slot_r1),
      .lv_prev_hit_r1  (lv_prev_hit_r1),
      .lv_prev_slot_r1 (lv_prev_slot_r1),
      .lv_pop_pos_r1   (lv_pop_pos_r1),
      .lv_int_need_r1  (lv_int_need_r1),
      .lv_fp_need_r1   (lv_fp_need_r1),
      .lv_ckpt_valid_r1(lv_ckpt_valid_r1),
      .lv_ckpt_r1      (lv_ckpt_r1)
  );

  // ===========================================================================
  // r2, register pop and operand select
  // ===========================================================================

  wire [N*LV_PREG_W-1:0] lv_int_pop_r2;
  wire [N*LV_PREG_W-1:0] lv_fp_pop_r2;
  wire [PAY_W-1:0] lv_payload_r2;
  wire [N*OPND_N-1:0] lv_opnd_valid_r2;
  wire [N*OPND_N-1:0] lv_opnd_class_r2;
  wire [N*OPND_N*LV_PREG_W-1:0] lv_opnd_preg_r2;
  wire [N*LV_PREG_W-1:0] lv_dst_preg_r2;
  wire [N-1:0] lv_ckpt_valid_r2;
  wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r2;

  lv_ren_r2 #(
      .PAY_W(PAY_W)
  ) u_r2 (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_flush_all    (lv_flush_all),
      .lv_take_r2      (lv_take_r2),
      .lv_fire_r2      (lv_fire_r2),
      .lv_valid_r1     (lv_valid_r1),
      .lv_payload_r1   (lv_payload_r1),
      .lv_opnd_valid_r1(lv_opnd_valid_r1),
      .lv_opnd_class_r1(lv_opnd_class_r1),
      .lv_opnd_lreg_r1 (lv_opnd_lreg_r1),
      .lv_opnd_map_r1  (lv_opnd_map_r1),
      .lv_intra_hit_r1 (lv_intra_hit_r1),
      .lv_intra_slot_r1(lv_intra_slot_r1),
      .lv_prev_hit_r1  (lv_prev_hit_r1),
      .lv_prev_slot_r1 (lv_prev_slot_r1),
      .lv_pop_pos_r1   (lv_pop_pos_r1),
      .lv_int_need_r1  (lv_int_need_r1),
      .lv_fp_need_r1   (lv_fp_need_r1),
      .lv_ckpt_valid_r1(lv_ckpt_valid_r1),
      .lv_ckpt_r1      (lv_ckpt_r1),
      .lv_int_pop_r2   (lv_int_pop_r2),
      .lv_fp_pop_r2    (lv_fp_pop_r2),
      .lv_valid_r2     (lv_valid_r2),
      .lv_payload_r2   (lv_payload_r2),
      .lv_opnd_valid_r2(lv_opnd_valid_r2),
      .lv_opnd_class_r2(lv_opnd_class_r2),
      .lv_opnd_preg_r2 (lv_opnd_preg_r2),
      .lv_dst_valid_r2 (lv_dst_valid_r2),
      .lv_dst_class_r2 (lv_dst_class_r2),
      .lv_dst_lreg_r2  (lv_dst_lreg_r2),
      .lv_dst_preg_r2  (lv_dst_preg_r2),
      .lv_int_need_r2  (lv_int_need_r2),
      .lv_fp_need_r2   (lv_fp_need_r2),
      .lv_ckpt_valid_r2(lv_ckpt_valid_r2),
      .lv_ckpt_r2      (lv_ckpt_r2)
  );

  wire [N*LV_VA_W-1:0] lv_pc_r2;
  wire [N*LV_INSN_W-1:0] lv_insn_r2;
  wire [N-1:0] lv_rvc_r2;
  wire [N*LV_FTQ_IDX_W-1:0] lv_ftq_idx_r2;
  wire [N-1:0] lv_blk_end_r2;
  wire [N-1:0] lv_pred_taken_r2;
  wire [N*LV_VA_W-1:0] lv_pred_target_r2;
  wire [N*LV_SLOT_W-1:0] lv_br_slot_r2;
  wire [N*LV_FU_W-1:0] lv_fu_r2;
  wire [N*LV_OP_W-1:0] lv_op_r2;
  wire [N*IMM_W-1:0] lv_imm_r2;
  wire [N-1:0] lv_use_imm_r2;
  wire [N*LV_CFI_W-1:0] lv_cfi_r2;
  wire [N*LV_FLT_W-1:0] lv_flt_r2;
  wire [N*LV_VA_W-1:0] lv_tval_r2;
  wire [N*LV_ROLE_W-1:0] lv_role_r2;
  wire [N*LV_GTAG_W-1:0] lv_gtag_r2;
  wire [N-1:0] lv_path_r2;

  assign {lv_pc_r2, lv_insn_r2, lv_rvc_r2, lv_ftq_idx_r2, lv_blk_end_r2, lv_pred_taken_r2,
          lv_pred_target_r2, lv_br_slot_r2, lv_fu_r2, lv_op_r2, lv_imm_r2, lv_use_imm_r2, lv_cfi_r2,
          lv_flt_r2, lv_tval_r2, lv_role_r2, lv_gtag_r2, lv_path_r2} = lv_payload_r2;

  // ===========================================================================
  // r2 maps, checkpoints and free lists
  // ===========================================================================

  wire [N-1:0] lv_ckpt_mask_r2;
  wire [TQ_PTR_W-1:0] lv_ckpt_tail_r2;
  wire lv_restore_be;
  wire lv_restore_ckpt;
  wire [TQ_PTR_W-1:0] lv_restore_tail;

  lv_ren_map u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_be        (lv_flush_be),
      .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
      .lv_flush_ckpt      (lv_flush_ckpt),
      .lv_fire_r2         (lv_fire_r2),
      .lv_valid_r2        (lv_valid_r2),
      .lv_dst_valid_r2    (lv_dst_valid_r2),
      .lv_dst_class_r2    (lv_dst_class_r2),
      .lv_dst_lreg_r2     (lv_dst_lreg_r2),
      .lv_dst_preg_r2     (lv_dst_preg_r2),
      .lv_ckpt_valid_r2   (lv_ckpt_valid_r2),
      .lv_ckpt_r2         (lv_ckpt_r2),
      .lv_ckpt_tail_r2    (lv_ckpt_tail_r2),
      .lv_int_need_r2     (lv_int_need_r2),
      .lv_fp_need_r2      (lv_fp_need_r2),
      .lv_ret_valid       (lv_ret_valid),
      .lv_ret_dst_valid   (lv_ret_dst_valid),
      .lv_ret_dst_class   (lv_ret_dst_class),
      .lv_ret_dst_lreg    (lv_ret_dst_lreg),
      .lv_ret_dst_preg    (lv_ret_dst_preg),
      .lv_ret_dst_old     (lv_ret_dst_old),
      .lv_int_map         (lv_int_map),
      .lv_fp_map          (lv_fp_map),
      .lv_int_pop_r2      (lv_int_pop_r2),
      .lv_fp_pop_r2       (lv_fp_pop_r2),
      .lv_int_free_r2     (lv_int_free_r2),
      .lv_fp_free_r2      (lv_fp_free_r2),
      .lv_ckpt_mask_r2    (lv_ckpt_mask_r2),
      .lv_restore_be      (lv_restore_be),
      .lv_restore_ckpt    (lv_restore_ckpt),
      .lv_restore_tail    (lv_restore_tail)
  );

  // ===========================================================================
  // r2 training queue
  // ===========================================================================

  wire [            N-1:0] lv_tq_valid_r2;
  wire [N*LV_TQ_IDX_W-1:0] lv_tq_idx_r2;
  wire [            N-1:0] lv_tq_new_r2;

  lv_ren_tq u_tq (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_flush_all   (lv_flush_all),
      .lv_restore_be  (lv_restore_be),
      .lv_restore_ckpt(lv_restore_ckpt),
      .lv_restore_tail(lv_restore_tail),
      .lv_tq_head     (lv_tq_head),
      .lv_valid_r2    (lv_valid_r2),
      .lv_blk_end_r2  (lv_blk_end_r2),
      .lv_fire_r2     (lv_fire_r2),
      .lv_ckpt_mask_r2(lv_ckpt_mask_r2),
      .lv_tq_valid_r2 (lv_tq_valid_r2),
      .lv_tq_idx_r2   (lv_tq_idx_r2),
      .lv_tq_new_r2   (lv_tq_new_r2),
      .lv_ckpt_tail_r2(lv_ckpt_tail_r2)
  );

  // ===========================================================================
  // Report to the FTQ
  // ===========================================================================

  wire [N*LV_CKPT_IDX_W-1:0] lv_ckpt_slot_r2;

  genvar each;
  generate
    for (each = 0; each < N; each = each + 1) begin : g_ckpt_slot
      assign lv_ckpt_slot_r2[each*LV_CKPT_IDX_W+:LV_CKPT_IDX_W] =
          lv_ckpt_valid_r2[each] ? lv_ckpt_r2 : {LV_CKPT_IDX_W{1'b0}};
    end
  endgenerate

  // The report leaves out lv_flush_all, which comes back from the FTQ late
  // in the cycle. The FTQ drops a report made in a flush cycle itself.
  assign lv_r2_valid      = {N{lv_go_r2}} & lv_valid_r2;
  assign lv_r2_ftq_idx    = lv_ftq_idx_r2;
  assign lv_r2_blk_end    = lv_blk_end_r2;
  assign lv_r2_tq_new     = {N{lv_go_r2}} & lv_tq_new_r2;
  assign lv_r2_tq_idx     = lv_tq_idx_r2;
  assign lv_r2_ckpt_valid = {N{lv_go_r2}} & lv_ckpt_valid_r2;
  assign lv_r2_ckpt       = lv_ckpt_slot_r2;
  assign lv_r2_pc         = lv_pc_r2;
  assign lv_r2_rvc        = lv_rvc_r2;
  assign lv_r2_cfi        = lv_cfi_r2;
  assign lv_r2_br_slot    = lv_br_slot_r2;
  assign lv_r2_pred_taken = lv_pred_taken_r2;
  assign lv_r2_role       = lv_role_r2;

  // ===========================================================================
  // Dispatch output
  // ===========================================================================

  reg [N-1:0] lv_src_valid_r2[0:2];
  reg [N-1:0] lv_src_class_r2[0:2];
  reg [N*LV_PREG_W-1:0] lv_src_preg_r2[0:2];
  reg [N*LV_PREG_W-1:0] lv_dst_old_r2;
  wire [OUT_W-1:0] lv_out_data_r2;
  wire [OUT_W-1:0] lv_out_data;

  always @* begin
    for (slot = 0; slot < N; slot = slot + 1) begin
      for (opnd = 0; opnd < 3; opnd = opnd + 1) begin
        lv_src_valid_r2[opnd][slot] = lv_opnd_valid_r2[slot*OPND_N+opnd];
        lv_src_class_r2[opnd][slot] = lv_opnd_valid_r2[slot*OPND_N+opnd] &&
            lv_opnd_class_r2[slot*OPND_N+opnd];
        lv_src_preg_r2[opnd][slot*LV_PREG_W+:LV_PREG_W] =
            lv_opnd_preg_r2[(slot*OPND_N+opnd)*LV_PREG_W+:LV_PREG_W];
      end
      lv_dst_old_r2[slot*LV_PREG_W+:LV_PREG_W] =
          lv_opnd_preg_r2[(slot*OPND_N+DST)*LV_PREG_W+:LV_PREG_W];
    end
  end

  assign lv_out_data_r2 = {
    lv_valid_r2,
    lv_pc_r2,
    lv_insn_r2,
    lv_rvc_r2,
    lv_fu_r2,
    lv_op_r2,
    lv_imm_r2,
    lv_use_imm_r2,
    lv_src_valid_r2[0],
    lv_src_class_r2[0],
    lv_src_preg_r2[0],
    lv_src_valid_r2[1],
    lv_src_class_r2[1],
    lv_src_preg_r2[1],
    lv_src_valid_r2[2],
    lv_src_class_r2[2],
    lv_src_preg_r2[2],
    lv_dst_valid_r2,
    lv_dst_valid_r2 & lv_dst_class_r2,
    lv_dst_lreg_r2,
    lv_dst_preg_r2,
    lv_dst_old_r2,
    lv_cfi_r2,
    lv_br_slot_r2,
    lv_pred_taken_r2,
    lv_pred_target_r2,
    lv_ckpt_valid_r2,
    lv_ckpt_slot_r2,
    lv_tq_valid_r2,
    lv_tq_idx_r2,
    lv_blk_end_r2,
    lv_flt_r2,
    lv_tval_r2,
    lv_role_r2,
    lv_gtag_r2,
    lv_path_r2
  };

  lv_ren_out #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_flush_all   (lv_flush_all),
      .lv_push_r2     (lv_fire_r2),
      .lv_push_data_r2(lv_out_data_r2),
      .lv_space_r2    (lv_space_r2),
      .lv_dis_valid   (lv_dis_valid),
      .lv_dis_ready   (lv_dis_ready),
      .lv_dis_data    (lv_out_data)
  );

  assign {lv_dis_slot_valid, lv_dis_pc, lv_dis_insn, lv_dis_rvc, lv_dis_fu, lv_dis_op, lv_dis_imm,
          lv_dis_use_imm, lv_dis_src1_valid, lv_dis_src1_class, lv_dis_src1_preg,
          lv_dis_src2_valid, lv_dis_src2_class, lv_dis_src2_preg, lv_dis_src3_valid,
          lv_dis_src3_class, lv_dis_src3_preg, lv_dis_dst_valid, lv_dis_dst_class,
          lv_dis_dst_lreg, lv_dis_dst_preg, lv_dis_dst_old, lv_dis_cfi, lv_dis_br_slot,
          lv_dis_pred_taken, lv_dis_pred_target, lv_dis_ckpt_valid, lv_dis_ckpt,
          lv_dis_tq_valid, lv_dis_tq_idx, lv_dis_blk_end, lv_dis_flt, lv_dis_tval, lv_dis_role,
          lv_dis_gtag, lv_dis_path} = lv_out_data;

endmodule
