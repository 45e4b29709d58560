// =============================================================================
// lv_dec.v : six-wide decode and checkpoint allocation
// =============================================================================

module lv_dec (
    clk,
    rst_n,
    lv_flush_all,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_ib_valid,
    lv_ib_ready,
    lv_ib_pc,
    lv_ib_insn,
    lv_ib_rvc,
    lv_ib_ftq_idx,
    lv_ib_blk_end,
    lv_ib_pred_taken,
    lv_ib_pred_target,
    lv_ib_br_slot,
    lv_ib_flt,
    lv_ib_tval,
    lv_res_valid,
    lv_res_ckpt,
    lv_ctl_body_max,
    lv_ib_rgn_valid,
    lv_ib_rgn_entry,
    lv_ib_rgn_guard,
    lv_ib_rgn_jumper,
    lv_pred_rd_entry_ib,
    lv_pred_rd_type_ib,
    lv_pred_rd_back_ib,
    lv_pred_rd_target_ib,
    lv_pred_rd_reconv_ib,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_role,
    lv_dis_gtag,
    lv_ret_valid,
    lv_ret_role,
    lv_rgn_valid,
    lv_rgn_ready,
    lv_rgn_gtag,
    lv_rgn_diverged,
    lv_evt_stall_ckpt,
    lv_evt_stall_gtag,
    lv_evt_rgn_open,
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
    lv_de_path
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_ctl.vh"
  `include "lv_pred.vh"

  localparam N = LV_DISP_N;

  input wire clk;
  input wire rst_n;

  // Flush
  input wire lv_flush_all;
  input wire lv_flush_be;
  input wire lv_flush_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Instruction buffer
  input wire [LV_DISP_N-1:0] lv_ib_valid;
  output wire lv_ib_ready;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_pc;
  input wire [LV_DISP_N*LV_INSN_W-1:0] lv_ib_insn;
  input wire [LV_DISP_N-1:0] lv_ib_rvc;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_ib_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_ib_blk_end;
  input wire [LV_DISP_N-1:0] lv_ib_pred_taken;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_pred_target;
  input wire [LV_DISP_N*LV_SLOT_W-1:0] lv_ib_br_slot;
  input wire [LV_DISP_N*LV_FLT_W-1:0] lv_ib_flt;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_tval;

  // Resolution
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;

  // Predicated regions
  input wire [LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;
  input wire [LV_DISP_N-1:0] lv_ib_rgn_valid;
  input wire [LV_DISP_N*LV_PRED_IDX_W-1:0] lv_ib_rgn_entry;
  input wire [LV_DISP_N-1:0] lv_ib_rgn_guard;
  input wire [LV_DISP_N-1:0] lv_ib_rgn_jumper;
  input wire [LV_PRED_IDX_W-1:0] lv_pred_rd_entry_ib;
  input wire [LV_CONV_W-1:0] lv_pred_rd_type_ib;
  input wire lv_pred_rd_back_ib;
  input wire [LV_VA_W-1:0] lv_pred_rd_target_ib;
  input wire [LV_VA_W-1:0] lv_pred_rd_reconv_ib;
  input wire lv_dis_valid;
  input wire lv_dis_ready;
  input wire [LV_DISP_N-1:0] lv_dis_slot_valid;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_dis_role;
  input wire [LV_DISP_N*LV_GTAG_W-1:0] lv_dis_gtag;
  input wire [LV_DISP_N-1:0] lv_ret_valid;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_ret_role;
  output wire lv_rgn_valid;
  input wire lv_rgn_ready;
  output wire [LV_GTAG_W-1:0] lv_rgn_gtag;
  output wire lv_rgn_diverged;

  // Performance events
  output wire lv_evt_stall_ckpt;
  output wire lv_evt_stall_gtag;
  output wire lv_evt_rgn_open;

  // Decoded group toward rename
  output wire [LV_DISP_N-1:0] lv_de_valid;
  input wire lv_de_ready;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_de_pc;
  output wire [LV_DISP_N*LV_INSN_W-1:0] lv_de_insn;
  output wire [LV_DISP_N-1:0] lv_de_rvc;
  output wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_de_ftq_idx;
  output wire [LV_DISP_N-1:0] lv_de_blk_end;
  output wire [LV_DISP_N-1:0] lv_de_pred_taken;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_de_pred_target;
  output wire [LV_DISP_N*LV_SLOT_W-1:0] lv_de_br_slot;
  output wire [LV_DISP_N*LV_FU_W-1:0] lv_de_fu;
  output wire [LV_DISP_N*LV_OP_W-1:0] lv_de_op;
  output wire [LV_DISP_N*LV_IMM_W-1:0] lv_de_imm;
  output wire [LV_DISP_N-1:0] lv_de_use_imm;
  output wire [LV_DISP_N-1:0] lv_de_src1_valid;
  output wire [LV_DISP_N-1:0] lv_de_src1_class;
  output wire [LV_DISP_N*LV_LREG_W-1:0] lv_de_src1_lreg;
  output wire [LV_DISP_N-1:0] lv_de_src2_valid;
  output wire [LV_DISP_N-1:0] lv_de_src2_class;
  output wire [LV_DISP_N*LV_LREG_W-1:0] lv_de_src2_lreg;
  output wire [LV_DISP_N-1:0] lv_de_src3_valid;
  output wire [LV_DISP_N-1:0] lv_de_src3_class;
  output wire [LV_DISP_N*LV_LREG_W-1:0] lv_de_src3_lreg;
  output wire [LV_DISP_N-1:0] lv_de_dst_valid;
  output wire [LV_DISP_N-1:0] lv_de_dst_class;
  output wire [LV_DISP_N*LV_LREG_W-1:0] lv_de_dst_lreg;
  output wire [LV_DISP_N*LV_CFI_W-1:0] lv_de_cfi;
  output wire [LV_DISP_N-1:0] lv_de_ckpt_valid;
  output wire [LV_CKPT_IDX_W-1:0] lv_de_ckpt;
  output wire [LV_DISP_N*LV_FLT_W-1:0] lv_de_flt;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_de_tval;
  output wire [LV_DISP_N*LV_ROLE_W-1:0] lv_de_role;
  output wire [LV_DISP_N*LV_GTAG_W-1:0] lv_de_gtag;
  output wire [LV_DISP_N-1:0] lv_de_path;

  // ===========================================================================
  // Decode register
  // ===========================================================================

  reg  [             N-1:0] lv_valid_de_q;
  reg  [     N*LV_VA_W-1:0] lv_pc_de_q;
  reg  [          N*32-1:0] lv_insn_de_q;
  reg  [             N-1:0] lv_rvc_de_q;
  reg  [N*LV_FTQ_IDX_W-1:0] lv_ftq_idx_de_q;
  reg  [             N-1:0] lv_blk_end_de_q;
  reg  [             N-1:0] lv_pred_taken_de_q;
  reg  [     N*LV_VA_W-1:0] lv_pred_target_de_q;
  reg  [   N*LV_SLOT_W-1:0] lv_br_slot_de_q;
  reg  [    N*LV_FLT_W-1:0] lv_flt_de_q;
  reg  [     N*LV_VA_W-1:0] lv_tval_de_q;

  wire                      lv_go_de;
  wire                      lv_rgn_hold_de;
  wire                      lv_rgn_wait_de;
  reg                       lv_shadow_q;

  assign lv_ib_ready = !(|lv_valid_de_q) || (lv_go_de && lv_de_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_de_q       <= {N{1'b0}};
      lv_pc_de_q          <= {(N * LV_VA_W) {1'b0}};
      lv_insn_de_q        <= {(N * 32) {1'b0}};
      lv_rvc_de_q         <= {N{1'b0}};
      lv_ftq_idx_de_q     <= {(N * LV_FTQ_IDX_W) {1'b0}};
      lv_blk_end_de_q     <= {N{1'b0}};
      lv_pred_taken_de_q  <= {N{1'b0}};
      lv_pred_target_de_q <= {(N * LV_VA_W) {1'b0}};
      lv_br_slot_de_q     <= {(N * LV_SLOT_W) {1'b0}};
      lv_flt_de_q         <= {(N * LV_FLT_W) {1'b0}};
      lv_tval_de_q        <= {(N * LV_VA_W) {1'b0}};
    end else if (lv_flush_all) begin
      lv_valid_de_q <= {N{1'b0}};
    end else if (lv_ib_ready) begin
      lv_valid_de_q       <= lv_ib_valid;
      lv_pc_de_q          <= lv_ib_pc;
      lv_insn_de_q        <= lv_ib_insn;
      lv_rvc_de_q         <= lv_ib_rvc;
      lv_ftq_idx_de_q     <= lv_ib_ftq_idx;
      lv_blk_end_de_q     <= lv_ib_blk_end;
      lv_pred_taken_de_q  <= lv_ib_pred_taken;
      lv_pred_target_de_q <= lv_ib_pred_target;
      lv_br_slot_de_q     <= lv_ib_br_slot;
      lv_flt_de_q         <= lv_ib_flt;
      lv_tval_de_q        <= lv_ib_tval;
    end
  end

  // ===========================================================================
  // Slot decoders
  // ===========================================================================

  wire [N-1:0] lv_ckpt_need_de;

  genvar slot;
  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_slot
      lv_dec_slot u_slot (
          .lv_insn_de      (lv_insn_de_q[slot*32+:32]),
          .lv_flt_in_de    (lv_flt_de_q[slot*LV_FLT_W+:LV_FLT_W]),
          .lv_tval_in_de   (lv_tval_de_q[slot*LV_VA_W+:LV_VA_W]),
          .lv_fu_de        (lv_de_fu[slot*LV_FU_W+:LV_FU_W]),
          .lv_op_de        (lv_de_op[slot*LV_OP_W+:LV_OP_W]),
          .lv_imm_de       (lv_de_imm[slot*32+:32]),
          .lv_use_imm_de   (lv_de_use_imm[slot]),
          .lv_src1_valid_de(lv_de_src1_valid[slot]),
          .lv_src1_class_de(lv_de_src1_class[slot]),
          .lv_src1_lreg_de (lv_de_src1_lreg[slot*LV_LREG_W+:LV_LREG_W]),
          .lv_src2_valid_de(lv_de_src2_valid[slot]),
          .lv_src2_class_de(lv_de_src2_class[slot]),
          .lv_src2_lreg_de (lv_de_src2_lreg[slot*LV_LREG_W+:LV_LREG_W]),
          .lv_src3_valid_de(lv_de_src3_valid[slot]),
          .lv_src3_class_de(lv_de_src3_class[slot]),
          .lv_src3_lreg_de (lv_de_src3_lreg[slot*LV_LREG_W+:LV_LREG_W]),
          .lv_dst_valid_de (lv_de_dst_valid[slot]),
          .lv_dst_class_de (lv_de_dst_class[slot]),
          .lv_dst_lreg_de  (lv_de_dst_lreg[slot*LV_LREG_W+:LV_LREG_W]),
          .lv_cfi_de       (lv_de_cfi[slot*LV_CFI_W+:LV_CFI_W]),
          .lv_ckpt_need_de (lv_ckpt_need_de[slot]),
          .lv_flt_de       (lv_de_flt[slot*LV_FLT_W+:LV_FLT_W]),
          .lv_tval_de      (lv_de_tval[slot*LV_VA_W+:LV_VA_W])
      );
    end
  endgenerate

  // Fields that pass through
  assign lv_de_pc          = lv_pc_de_q;
  assign lv_de_insn        = lv_insn_de_q;
  assign lv_de_rvc         = lv_rvc_de_q;
  assign lv_de_ftq_idx     = lv_ftq_idx_de_q;
  assign lv_de_blk_end     = lv_blk_end_de_q;
  assign lv_de_pred_taken  = lv_pred_taken_de_q;
  assign lv_de_pred_target = lv_pred_target_de_q;
  assign lv_de_br_slot     = lv_br_slot_de_q;

  // ===========================================================================
  // Checkpoint pool
  // ===========================================================================

  reg     [    LV_CKPT_N-1:0] lv_ckpt_free_q;
  reg     [    LV_CKPT_N-1:0] lv_ckpt_younger_q   [0:LV_CKPT_N-1];
  reg     [LV_CKPT_IDX_W-1:0] lv_ckpt_pick_de;
  reg     [    LV_CKPT_N-1:0] lv_ckpt_free_next;
  wire                        lv_ckpt_need_any_de;
  wire                        lv_ckpt_take_de;
  integer                     idx;

  assign lv_ckpt_need_any_de = |(lv_valid_de_q & lv_ckpt_need_de);

  // Lowest free index
  always @* begin
    lv_ckpt_pick_de = {LV_CKPT_IDX_W{1'b0}};
    for (idx = LV_CKPT_N - 1; idx >= 0; idx = idx - 1) begin
      if (lv_ckpt_free_q[idx]) begin
        lv_ckpt_pick_de = idx[LV_CKPT_IDX_W-1:0];
      end
    end
  end

  // A group that needs a checkpoint waits in de while the pool is empty, and a
  // group with a guard waits for a guard tag. Every group waits while a
  // diverged region's guard is unresolved.
  assign lv_rgn_wait_de   = lv_rgn_hold_de || lv_shadow_q;
  assign lv_go_de         = (!lv_ckpt_need_any_de || (|lv_ckpt_free_q)) && !lv_rgn_wait_de;
  assign lv_de_valid      = lv_go_de ? lv_valid_de_q : {N{1'b0}};
  assign lv_de_ckpt_valid = lv_de_valid & lv_ckpt_need_de;
  assign lv_de_ckpt       = lv_ckpt_pick_de;

  assign lv_ckpt_take_de  = lv_ckpt_need_any_de && lv_go_de && lv_de_ready && !lv_flush_all;

  // Release by resolution, by restore with everything younger, or all
  always @* begin
    lv_ckpt_free_next = lv_ckpt_free_q;
    if (lv_flush_be) begin
      lv_ckpt_free_next = {LV_CKPT_N{1'b1}};
    end else begin
      if (lv_res_valid[0]) begin
        lv_ckpt_free_next[lv_res_ckpt[0+:LV_CKPT_IDX_W]] = 1'b1;
      end
      if (lv_res_valid[1]) begin
        lv_ckpt_free_next[lv_res_ckpt[LV_CKPT_IDX_W+:LV_CKPT_IDX_W]] = 1'b1;
      end
      if (lv_flush_ckpt_valid) begin
        lv_ckpt_free_next = lv_ckpt_free_next | lv_ckpt_younger_q[lv_flush_ckpt];
        lv_ckpt_free_next[lv_flush_ckpt] = 1'b1;
      end
      if (lv_ckpt_take_de) begin
        lv_ckpt_free_next[lv_ckpt_pick_de] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ckpt_free_q <= {LV_CKPT_N{1'b1}};
    end else begin
      lv_ckpt_free_q <= lv_ckpt_free_next;
    end
  end

  // Row i of the age matrix marks the indices taken after i
  genvar row;
  generate
    for (row = 0; row < LV_CKPT_N; row = row + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lv_ckpt_younger_q[row] <= {LV_CKPT_N{1'b0}};
        end else if (lv_ckpt_take_de) begin
          if (lv_ckpt_pick_de == row) begin
            lv_ckpt_younger_q[row] <= {LV_CKPT_N{1'b0}};
          end else if (!lv_ckpt_free_q[row]) begin
            lv_ckpt_younger_q[row][lv_ckpt_pick_de] <= 1'b1;
          end
        end
      end
    end
  endgenerate


  // ===========================================================================
  // Predication marking
  // ===========================================================================

  wire                       lv_rgn_alloc_de;
  wire                       lv_leave_de;
  wire [                1:0] lv_end_valid_de;
  wire [    2*LV_GTAG_W-1:0] lv_end_tag_de;
  wire [                1:0] lv_end_div_de;
  wire [2*LV_RGN_SIZE_W-1:0] lv_end_size_de;
  wire                       lv_ck_in_de;
  wire [  LV_RGN_SIZE_W-1:0] lv_ck_pos_de;
  wire                       lv_tag_full;
  wire [      LV_GTAG_W-1:0] lv_tag_next;
  wire                       lv_cut_de;
  wire                       lv_div_end_de;
  wire [  LV_CKPT_IDX_W-1:0] lv_div_ckpt_de;
  reg  [  LV_CKPT_IDX_W-1:0] lv_shadow_ckpt_q;
  wire                       lv_shadow_set;
  wire                       lv_shadow_clr;

  assign lv_leave_de = (|lv_valid_de_q) && lv_go_de && lv_de_ready && !lv_flush_all;

  // Performance events
  assign lv_evt_stall_ckpt = lv_ckpt_need_any_de && !(|lv_ckpt_free_q);
  assign lv_evt_rgn_open = lv_leave_de && lv_rgn_alloc_de;

  // ===========================================================================
  // Diverged-region shadow
  // ===========================================================================

  // Micro-ops after a diverged end are flushed by its guard, but one of them can
  // be a jumper whose substituted target no checkpoint covers. Decode therefore
  // holds every later group until that guard resolves or is flushed.
  assign lv_shadow_set = (lv_leave_de || (lv_cut_de && !lv_flush_all)) && lv_div_end_de;
  assign lv_shadow_clr = lv_flush_be ||
      (lv_res_valid[0] && (lv_res_ckpt[0+:LV_CKPT_IDX_W] == lv_shadow_ckpt_q)) ||
      (lv_res_valid[1] && (lv_res_ckpt[LV_CKPT_IDX_W+:LV_CKPT_IDX_W] == lv_shadow_ckpt_q)) ||
      (lv_flush_ckpt_valid && ((lv_flush_ckpt == lv_shadow_ckpt_q) ||
                               lv_ckpt_younger_q[lv_flush_ckpt][lv_shadow_ckpt_q]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_shadow_q      <= 1'b0;
      lv_shadow_ckpt_q <= {LV_CKPT_IDX_W{1'b0}};
    end else if (lv_shadow_q) begin
      lv_shadow_q <= !lv_shadow_clr;
    end else if (lv_shadow_set) begin
      lv_shadow_q      <= 1'b1;
      lv_shadow_ckpt_q <= lv_div_ckpt_de;
    end
  end

  lv_dec_rgn u_rgn (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_flush_all        (lv_flush_all),
      .lv_ctl_body_max     (lv_ctl_body_max),
      .lv_load_de          (lv_ib_ready),
      .lv_ib_pc            (lv_ib_pc),
      .lv_ib_insn          (lv_ib_insn),
      .lv_ib_rvc           (lv_ib_rvc),
      .lv_ib_pred_taken    (lv_ib_pred_taken),
      .lv_ib_pred_target   (lv_ib_pred_target),
      .lv_ib_flt           (lv_ib_flt),
      .lv_ib_rgn_valid     (lv_ib_rgn_valid),
      .lv_ib_rgn_entry     (lv_ib_rgn_entry),
      .lv_ib_rgn_guard     (lv_ib_rgn_guard),
      .lv_ib_rgn_jumper    (lv_ib_rgn_jumper),
      .lv_valid_de         (lv_valid_de_q),
      .lv_leave_de         (lv_leave_de),
      .lv_pc_de            (lv_pc_de_q),
      .lv_insn_de          (lv_insn_de_q),
      .lv_pred_taken_de    (lv_pred_taken_de_q),
      .lv_pred_target_de   (lv_pred_target_de_q),
      .lv_cfi_de           (lv_de_cfi),
      .lv_flt_de           (lv_de_flt),
      .lv_ckpt_need_de     (lv_ckpt_need_de),
      .lv_ck_idx_de        (lv_ckpt_pick_de),
      .lv_pred_rd_entry_ib (lv_pred_rd_entry_ib),
      .lv_pred_rd_type_ib  (lv_pred_rd_type_ib),
      .lv_pred_rd_back_ib  (lv_pred_rd_back_ib),
      .lv_pred_rd_target_ib(lv_pred_rd_target_ib),
      .lv_pred_rd_reconv_ib(lv_pred_rd_reconv_ib),
      .lv_tag_full         (lv_tag_full),
      .lv_tag_next         (lv_tag_next),
      .lv_hold_de          (lv_rgn_hold_de),
      .lv_cut_de           (lv_cut_de),
      .lv_tag_wait_de      (lv_evt_stall_gtag),
      .lv_alloc_de         (lv_rgn_alloc_de),
      .lv_role_de          (lv_de_role),
      .lv_gtag_de          (lv_de_gtag),
      .lv_path_de          (lv_de_path),
      .lv_end_valid_de     (lv_end_valid_de),
      .lv_end_tag_de       (lv_end_tag_de),
      .lv_end_div_de       (lv_end_div_de),
      .lv_end_size_de      (lv_end_size_de),
      .lv_ck_in_de         (lv_ck_in_de),
      .lv_ck_pos_de        (lv_ck_pos_de),
      .lv_div_end_de       (lv_div_end_de),
      .lv_div_ckpt_de      (lv_div_ckpt_de)
  );

  lv_dec_tag u_tag (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_flush_be        (lv_flush_be),
      .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
      .lv_flush_ckpt      (lv_flush_ckpt),
      .lv_leave_de        (lv_leave_de),
      .lv_cut_de          (lv_cut_de),
      .lv_alloc_de        (lv_rgn_alloc_de),
      .lv_end_valid_de    (lv_end_valid_de),
      .lv_end_tag_de      (lv_end_tag_de),
      .lv_end_div_de      (lv_end_div_de),
      .lv_end_size_de     (lv_end_size_de),
      .lv_ck_take_de      (lv_ckpt_take_de),
      .lv_ck_idx_de       (lv_ckpt_pick_de),
      .lv_ck_in_de        (lv_ck_in_de),
      .lv_ck_pos_de       (lv_ck_pos_de),
      .lv_tag_full        (lv_tag_full),
      .lv_tag_next        (lv_tag_next),
      .lv_dis_valid       (lv_dis_valid),
      .lv_dis_ready       (lv_dis_ready),
      .lv_dis_slot_valid  (lv_dis_slot_valid),
      .lv_dis_role        (lv_dis_role),
      .lv_dis_gtag        (lv_dis_gtag),
      .lv_ret_valid       (lv_ret_valid),
      .lv_ret_role        (lv_ret_role),
      .lv_rgn_valid       (lv_rgn_valid),
      .lv_rgn_ready       (lv_rgn_ready),
      .lv_rgn_gtag        (lv_rgn_gtag),
      .lv_rgn_diverged    (lv_rgn_diverged)
  );

endmodule
