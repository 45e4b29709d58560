// =============================================================================
// lv_ftq_tq.v : training queue, table training and committed copies
// =============================================================================

module lv_ftq_tq (
    clk,
    rst_n,
    lv_flush_all,
    lv_bred_valid,
    lv_train_hold,
    lv_meta_wen_p2,
    lv_meta_idx_p2,
    lv_meta_wdata_p2,
    lv_ftq_head,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_tq_new,
    lv_r2_tq_idx,
    lv_copy_idx,
    lv_copy_start,
    lv_copy_slot,
    lv_copy_fixed,
    lv_copy_tslot,
    lv_copy_target,
    lv_copy_busy,
    lv_copy_ptr,
    lv_tq_head,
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
    lv_bpd_upd_valid,
    lv_bpd_upd_ready,
    lv_bpd_upd_pc,
    lv_bpd_upd_meta,
    lv_bpd_upd_cond,
    lv_bpd_upd_taken,
    lv_bpd_upd_lost,
    lv_hist_cmt_restore,
    lv_hist_cmt_br,
    lv_hist_cmt_taken,
    lv_hist_cmt_tgt,
    lv_ras_cmt_restore,
    lv_ras_cmt_valid,
    lv_ras_cmt_push,
    lv_ras_cmt_pop,
    lv_ras_cmt_addr,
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
  localparam META_W = PRED_W + LV_BPD_META_W + LV_PRED_META_W;
  localparam TQ_W = LV_FB_SLOTS + 1 + META_W + SLOTS_W + LV_VA_W;
  localparam PTR_W = LV_FTQ_IDX_W + 1;

  // Fields of the training-queue word
  localparam W_START_LO = 0;
  localparam W_SLOT_LO = LV_VA_W;
  localparam W_BTBM_LO = W_SLOT_LO + SLOTS_W;
  localparam W_TGTS_LO = W_BTBM_LO + LV_BTB_META_W;
  localparam W_PATH_LO = W_TGTS_LO + TGTS_W;
  localparam W_HIT = W_PATH_LO + LV_PATH_W;
  localparam W_BPDM_LO = W_HIT + 1;
  localparam W_PMETA_LO = W_BPDM_LO + LV_BPD_META_W;
  localparam W_FIXED = W_PMETA_LO + LV_PRED_META_W;
  localparam W_TSLOT_LO = W_FIXED + 1;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire lv_bred_valid;
  input wire lv_train_hold;

  // Prediction meta-data of each FTQ entry, written in p2
  input wire lv_meta_wen_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_meta_idx_p2;
  input wire [META_W-1:0] lv_meta_wdata_p2;

  // New training-queue entries from rename
  input wire [PTR_W-1:0] lv_ftq_head;
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_tq_new;
  input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;

  // Entry fields read for a copy, and the keep pointer of the room check
  output wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  input wire [LV_VA_W-1:0] lv_copy_start;
  input wire [SLOTS_W-1:0] lv_copy_slot;
  input wire lv_copy_fixed;
  input wire [LV_FB_SLOTS-1:0] lv_copy_tslot;
  input wire [LV_VA_W-1:0] lv_copy_target;
  output wire lv_copy_busy;
  output wire [PTR_W-1:0] lv_copy_ptr;
  output wire [LV_TQ_IDX_W:0] lv_tq_head;

  // Retirement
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

  // Training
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
  output wire lv_bpd_upd_valid;
  input wire lv_bpd_upd_ready;
  output wire [LV_VA_W-1:0] lv_bpd_upd_pc;
  output wire [LV_BPD_META_W-1:0] lv_bpd_upd_meta;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_upd_cond;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_upd_taken;
  output wire lv_bpd_upd_lost;

  // Committed copies
  output wire lv_hist_cmt_restore;
  output wire [LV_RET_N-1:0] lv_hist_cmt_br;
  output wire [LV_RET_N-1:0] lv_hist_cmt_taken;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;
  output wire lv_ras_cmt_restore;
  output wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  output wire [LV_RET_N-1:0] lv_ras_cmt_push;
  output wire [LV_RET_N-1:0] lv_ras_cmt_pop;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  // Predication-table training, one pulse for each trained block
  output reg lv_pred_trn_valid;
  output reg [LV_VA_W-1:0] lv_pred_trn_pc;
  output reg [SLOTS_W-1:0] lv_pred_trn_slot;
  output reg [LV_FB_SLOTS-1:0] lv_pred_trn_cond;
  output reg [LV_FB_SLOTS-1:0] lv_pred_trn_taken;
  output reg [LV_PRED_META_W-1:0] lv_pred_trn_meta;

  integer slot;

  // ===========================================================================
  // Committed copies, straight from retirement
  // ===========================================================================

  lv_ftq_cmt u_cmt (
      .lv_bred_valid      (lv_bred_valid),
      .lv_ret_valid       (lv_ret_valid),
      .lv_ret_pc          (lv_ret_pc),
      .lv_ret_rvc         (lv_ret_rvc),
      .lv_ret_cfi         (lv_ret_cfi),
      .lv_ret_br_slot     (lv_ret_br_slot),
      .lv_ret_taken       (lv_ret_taken),
      .lv_ret_target      (lv_ret_target),
      .lv_ret_false_path  (lv_ret_false_path),
      .lv_ret_role        (lv_ret_role),
      .lv_hist_cmt_restore(lv_hist_cmt_restore),
      .lv_hist_cmt_br     (lv_hist_cmt_br),
      .lv_hist_cmt_taken  (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt    (lv_hist_cmt_tgt),
      .lv_ras_cmt_restore (lv_ras_cmt_restore),
      .lv_ras_cmt_valid   (lv_ras_cmt_valid),
      .lv_ras_cmt_push    (lv_ras_cmt_push),
      .lv_ras_cmt_pop     (lv_ras_cmt_pop),
      .lv_ras_cmt_addr    (lv_ras_cmt_addr)
  );

  // ===========================================================================
  // Copy of each new block into the training queue
  // ===========================================================================

  wire lv_cp_write;
  wire [LV_TQ_IDX_W-1:0] lv_cp_tq;
  wire [TQ_W-1:0] lv_cp_wdata;

  lv_ftq_cq u_cq (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_flush_all    (lv_flush_all),
      .lv_bred_valid   (lv_bred_valid),
      .lv_meta_wen_p2  (lv_meta_wen_p2),
      .lv_meta_idx_p2  (lv_meta_idx_p2),
      .lv_meta_wdata_p2(lv_meta_wdata_p2),
      .lv_ftq_head     (lv_ftq_head),
      .lv_r2_valid     (lv_r2_valid),
      .lv_r2_ftq_idx   (lv_r2_ftq_idx),
      .lv_r2_tq_new    (lv_r2_tq_new),
      .lv_r2_tq_idx    (lv_r2_tq_idx),
      .lv_copy_idx     (lv_copy_idx),
      .lv_copy_start   (lv_copy_start),
      .lv_copy_slot    (lv_copy_slot),
      .lv_copy_fixed   (lv_copy_fixed),
      .lv_copy_tslot   (lv_copy_tslot),
      .lv_copy_target  (lv_copy_target),
      .lv_copy_busy    (lv_copy_busy),
      .lv_copy_ptr     (lv_copy_ptr),
      .lv_cp_write     (lv_cp_write),
      .lv_cp_tq        (lv_cp_tq),
      .lv_cp_wdata     (lv_cp_wdata)
  );


  // ===========================================================================
  // Entry state
  // ===========================================================================

  reg [LV_TQ_N-1:0] lv_wait_q;
  reg [LV_TQ_N-1:0] lv_ok_q;
  reg [LV_TQ_N-1:0] lv_drop_q;
  reg [LV_TQ_N-1:0] lv_done_q;
  reg [LV_FB_SLOTS-1:0] lv_cond_q[0:LV_TQ_N-1];
  reg [LV_FB_SLOTS-1:0] lv_tk_q[0:LV_TQ_N-1];
  reg [LV_SLOT_W-1:0] lv_end_slot_q[0:LV_TQ_N-1];
  reg [LV_CFI_W-1:0] lv_end_cfi_q[0:LV_TQ_N-1];
  reg lv_end_taken_q[0:LV_TQ_N-1];
  reg lv_end_rvc_q[0:LV_TQ_N-1];
  reg [LV_FB_END_W-1:0] lv_end_hw_q[0:LV_TQ_N-1];
  reg [LV_VA_W-1:0] lv_end_target_q[0:LV_TQ_N-1];
  reg [LV_TQ_N-1:0] lv_lost_q;

  reg [LV_TQ_IDX_W:0] lv_head_q;
  wire [LV_TQ_IDX_W-1:0] lv_head_idx = lv_head_q[LV_TQ_IDX_W-1:0];

  assign lv_tq_head = lv_head_q;

  // ===========================================================================
  // Training engine
  // ===========================================================================

  // The entry at the head is read when it has retired and its meta-data has
  // arrived. A read whose data finds the output register busy is repeated.
  reg lv_s1_valid_q;
  reg lv_s1_ok_q;
  reg [LV_FB_SLOTS-1:0] lv_s1_cond_q;
  reg [LV_FB_SLOTS-1:0] lv_s1_tk_q;
  reg [LV_SLOT_W-1:0] lv_s1_end_slot_q;
  reg [LV_CFI_W-1:0] lv_s1_end_cfi_q;
  reg lv_s1_end_taken_q;
  reg lv_s1_end_rvc_q;
  reg [LV_FB_END_W-1:0] lv_s1_end_hw_q;
  reg [LV_VA_W-1:0] lv_s1_end_target_q;
  reg lv_s1_lost_q;

  reg lv_r_btb_q;
  reg lv_r_bpd_q;
  reg lv_r_ind_q;

  wire lv_btb_take = lv_btb_upd_valid && lv_btb_upd_ready;
  wire lv_bpd_take = lv_bpd_upd_valid && lv_bpd_upd_ready;
  wire lv_r_free = (!lv_r_btb_q || lv_btb_take) && (!lv_r_bpd_q || lv_bpd_take) && (!lv_r_ind_q || !lv_train_hold);
  wire lv_load = lv_s1_valid_q && lv_r_free && !lv_bred_valid;

  wire [LV_TQ_IDX_W-1:0] lv_cand = lv_load ? lv_head_idx + 1'b1 : lv_head_idx;
  wire lv_issue = lv_done_q[lv_cand] && (lv_ok_q[lv_cand] || lv_drop_q[lv_cand]) && !lv_bred_valid;

  wire [TQ_W-1:0] lv_tq_rdata;

  lv_ram_1r1w #(
      .DEPTH(LV_TQ_N),
      .WIDTH(TQ_W)
  ) u_tq (
      .clk     (clk),
      .lv_ren  (lv_issue),
      .lv_raddr(lv_cand),
      .lv_rdata(lv_tq_rdata),
      .lv_wen  (lv_cp_write),
      .lv_waddr(lv_cp_tq),
      .lv_wdata(lv_cp_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_s1_valid_q <= 1'b0;
    end else begin
      lv_s1_valid_q <= lv_issue;
    end
  end

  always @(posedge clk) begin
    lv_s1_ok_q         <= lv_ok_q[lv_cand];
    lv_s1_cond_q       <= lv_cond_q[lv_cand];
    lv_s1_tk_q         <= lv_tk_q[lv_cand];
    lv_s1_end_slot_q   <= lv_end_slot_q[lv_cand];
    lv_s1_end_cfi_q    <= lv_end_cfi_q[lv_cand];
    lv_s1_end_taken_q  <= lv_end_taken_q[lv_cand];
    lv_s1_end_rvc_q    <= lv_end_rvc_q[lv_cand];
    lv_s1_end_hw_q     <= lv_end_hw_q[lv_cand];
    lv_s1_end_target_q <= lv_end_target_q[lv_cand];
    lv_s1_lost_q       <= lv_lost_q[lv_cand];
  end

  // ===========================================================================
  // Update built from the entry and its outcome
  // ===========================================================================

  wire [LV_VA_W-1:0] lv_t_start = lv_tq_rdata[W_START_LO+:LV_VA_W];
  wire [SLOTS_W-1:0] lv_t_slot = lv_tq_rdata[W_SLOT_LO+:SLOTS_W];
  wire [TGTS_W-1:0] lv_t_tgts = lv_tq_rdata[W_TGTS_LO+:TGTS_W];
  wire [LV_FB_SLOTS-1:0] lv_t_tslot = lv_tq_rdata[W_TSLOT_LO+:LV_FB_SLOTS];
  wire lv_t_hit = lv_tq_rdata[W_HIT];
  wire lv_t_fixed = lv_tq_rdata[W_FIXED];

  // A slot is written only with a target that was predicted or resolved for
  // it. Without a main BTB hit only the taken slot was given one.
  wire [LV_FB_SLOTS-1:0] lv_t_resolved = {
    lv_s1_end_taken_q && (lv_s1_end_slot_q == LV_SLOT_1),
    lv_s1_end_taken_q && (lv_s1_end_slot_q == LV_SLOT_0)
  };
  wire [LV_FB_SLOTS-1:0] lv_t_known = {LV_FB_SLOTS{lv_t_hit}} | lv_t_tslot | lv_t_resolved;

  reg [SLOTS_W-1:0] lv_t_kept;

  always @(*) begin
    lv_t_kept = lv_t_slot;
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_t_kept[slot*LV_SI_W+LV_SI_VALID] = lv_t_slot[slot*LV_SI_W+LV_SI_VALID] && lv_t_known[slot];
    end
  end

  wire [LV_SI_W-1:0] lv_t_first = lv_t_kept[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_t_second = lv_t_kept[LV_SI_W+:LV_SI_W];

  // Offset of the ending instruction, from the low PC bits
  wire [LV_FB_END_W-1:0] lv_t_off = lv_s1_end_hw_q - lv_t_start[LV_FB_END_W:1];
  wire lv_t_insert = lv_s1_end_taken_q && (lv_s1_end_slot_q == LV_SLOT_NONE) &&
      (lv_s1_end_cfi_q != LV_CFI_NONE) && !lv_t_off[LV_FB_END_W-1];
  wire [LV_SI_W-1:0] lv_t_new = {1'b1, lv_t_off[LV_FB_HW_W-1:0], lv_s1_end_cfi_q, lv_s1_end_rvc_q};
  wire lv_t_before0 = lv_t_first[LV_SI_VALID] && ({1'b0, lv_t_first[LV_SI_OFF_HI:LV_SI_OFF_LO]} < lv_t_off);
  wire lv_t_before1 = lv_t_second[LV_SI_VALID] && ({1'b0, lv_t_second[LV_SI_OFF_HI:LV_SI_OFF_LO]} < lv_t_off);

  reg [SLOTS_W-1:0] lv_u_slot;
  reg [TGTS_W-1:0] lv_u_tgts;

  always @(*) begin
    lv_u_slot = lv_t_kept;
    lv_u_tgts = lv_t_tgts;
    if (lv_s1_end_taken_q && (lv_s1_end_slot_q == LV_SLOT_0)) begin
      lv_u_tgts[0+:LV_VA_W] = lv_s1_end_target_q;
    end
    if (lv_s1_end_taken_q && (lv_s1_end_slot_q == LV_SLOT_1)) begin
      lv_u_tgts[LV_VA_W+:LV_VA_W] = lv_s1_end_target_q;
    end

    // A taken branch or jump without a slot is inserted in offset order
    if (lv_t_insert) begin
      if (lv_t_before0) begin
        lv_u_slot = {lv_t_new, lv_t_first};
        lv_u_tgts = {lv_s1_end_target_q, lv_t_tgts[0+:LV_VA_W]};
      end else if (lv_t_first[LV_SI_VALID]) begin
        lv_u_slot = {lv_t_first, lv_t_new};
        lv_u_tgts = {lv_t_tgts[0+:LV_VA_W], lv_s1_end_target_q};
      end else if (lv_t_before1) begin
        lv_u_slot = {lv_t_new, lv_t_second};
        lv_u_tgts = {lv_s1_end_target_q, lv_t_tgts[LV_VA_W+:LV_VA_W]};
      end else begin
        lv_u_slot = {lv_t_second, lv_t_new};
        lv_u_tgts = {lv_t_tgts[LV_VA_W+:LV_VA_W], lv_s1_end_target_q};
      end
    end
  end

  // A main BTB hit is written again only when the entry would change. Every
  // write needs a p0 cycle without a lookup, so training each hit would steal
  // every other cycle from a loop that fetches one block a cycle.
  wire lv_t_slots = lv_t_first[LV_SI_VALID] || lv_t_second[LV_SI_VALID];
  wire lv_t_moved = lv_s1_end_taken_q && (lv_s1_end_cfi_q != LV_CFI_RET) &&
      (lv_s1_end_cfi_q != LV_CFI_SWAP) && (lv_u_tgts != lv_t_tgts);
  wire lv_t_change = lv_t_insert || lv_t_fixed || lv_t_moved || (!lv_t_hit && lv_t_slots);

  wire lv_u_btb = lv_s1_ok_q && lv_t_change && (lv_t_slots || lv_t_insert || lv_t_hit);
  wire lv_u_bpd = lv_s1_ok_q && (lv_s1_cond_q != {LV_FB_SLOTS{1'b0}});
  wire lv_u_ind = lv_s1_ok_q && lv_s1_end_taken_q &&
      ((lv_s1_end_cfi_q == LV_CFI_JALR) || (lv_s1_end_cfi_q == LV_CFI_ICALL));

  // Lost branches reach the next direction update. An entry whose copy was
  // dropped loses the branches it recorded.
  reg lv_lost_trn_q;
  wire lv_t_lost = lv_s1_lost_q || lv_lost_trn_q ||
      (!lv_s1_ok_q && (lv_s1_cond_q != {LV_FB_SLOTS{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_lost_trn_q <= 1'b0;
    end else if (lv_bred_valid) begin
      lv_lost_trn_q <= 1'b1;
    end else if (lv_load) begin
      lv_lost_trn_q <= lv_t_lost && !lv_u_bpd;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  reg [LV_VA_W-1:0] lv_r_pc_q;
  reg [SLOTS_W-1:0] lv_r_slot_q;
  reg [TGTS_W-1:0] lv_r_tgts_q;
  reg [LV_BTB_META_W-1:0] lv_r_btb_meta_q;
  reg [LV_BPD_META_W-1:0] lv_r_bpd_meta_q;
  reg [LV_FB_SLOTS-1:0] lv_r_cond_q;
  reg [LV_FB_SLOTS-1:0] lv_r_tk_q;
  reg [LV_PATH_W-1:0] lv_r_path_q;
  reg [LV_VA_W-1:0] lv_r_ind_tgt_q;
  reg lv_r_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_r_btb_q <= 1'b0;
      lv_r_bpd_q <= 1'b0;
      lv_r_ind_q <= 1'b0;
    end else if (lv_load) begin
      lv_r_btb_q <= lv_u_btb;
      lv_r_bpd_q <= lv_u_bpd;
      lv_r_ind_q <= lv_u_ind;
    end else begin
      if (lv_btb_take) begin
        lv_r_btb_q <= 1'b0;
      end
      if (lv_bpd_take) begin
        lv_r_bpd_q <= 1'b0;
      end
      if (lv_ind_upd_valid) begin
        lv_r_ind_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_load) begin
      lv_r_pc_q       <= lv_t_start;
      lv_r_slot_q     <= lv_u_slot;
      lv_r_tgts_q     <= lv_u_tgts;
      lv_r_btb_meta_q <= lv_tq_rdata[W_BTBM_LO+:LV_BTB_META_W];
      lv_r_bpd_meta_q <= lv_tq_rdata[W_BPDM_LO+:LV_BPD_META_W];
      lv_r_cond_q     <= lv_s1_cond_q;
      lv_r_tk_q       <= lv_s1_tk_q;
      lv_r_path_q     <= lv_tq_rdata[W_PATH_LO+:LV_PATH_W];
      lv_r_ind_tgt_q  <= lv_s1_end_target_q;
      lv_r_lost_q     <= lv_t_lost;
    end
  end

  // The predication table takes every trained block, with no ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_pred_trn_valid <= 1'b0;
    end else begin
      lv_pred_trn_valid <= lv_load && lv_s1_ok_q && (lv_s1_cond_q != {LV_FB_SLOTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (lv_load) begin
      lv_pred_trn_pc    <= lv_t_start;
      lv_pred_trn_slot  <= lv_t_slot;
      lv_pred_trn_cond  <= lv_s1_cond_q;
      lv_pred_trn_taken <= lv_s1_tk_q;
      lv_pred_trn_meta  <= lv_tq_rdata[W_PMETA_LO+:LV_PRED_META_W];
    end
  end

  // Updates are held for two cycles from a full flush, so that no table
  // queue fills and steals p0 while the first blocks after it are fetched.
  assign lv_btb_upd_valid  = lv_r_btb_q && !lv_train_hold;
  assign lv_btb_upd_pc     = lv_r_pc_q;
  assign lv_btb_upd_slot   = lv_r_slot_q;
  assign lv_btb_upd_target = lv_r_tgts_q;
  assign lv_btb_upd_meta   = lv_r_btb_meta_q;
  assign lv_bpd_upd_valid  = lv_r_bpd_q && !lv_train_hold;
  assign lv_bpd_upd_pc     = lv_r_pc_q;
  assign lv_bpd_upd_meta   = lv_r_bpd_meta_q;
  assign lv_bpd_upd_cond   = lv_r_cond_q;
  assign lv_bpd_upd_taken  = lv_r_tk_q;
  assign lv_bpd_upd_lost   = lv_r_lost_q;
  assign lv_ind_upd_valid  = lv_r_ind_q && !lv_train_hold;
  assign lv_ind_upd_pc     = lv_r_pc_q;
  assign lv_ind_upd_path   = lv_r_path_q;
  assign lv_ind_upd_target = lv_r_ind_tgt_q;

  // ===========================================================================
  // Entry state updates
  // ===========================================================================

  reg [LV_TQ_IDX_W-1:0] lv_ret_idx_one[0:LV_RET_N-1];
  reg [LV_SLOT_W-1:0] lv_ret_slot_one[0:LV_RET_N-1];
  reg [LV_RET_N-1:0] lv_ret_cond_one;

  always @(*) begin
    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      lv_ret_idx_one[slot] = lv_ret_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W];
      lv_ret_slot_one[slot] = lv_ret_br_slot[slot*LV_SLOT_W+:LV_SLOT_W];
      lv_ret_cond_one[slot] = (lv_ret_cfi[slot*LV_CFI_W+:LV_CFI_W] == LV_CFI_BR) &&
          (lv_ret_slot_one[slot] < LV_FB_SLOTS[LV_SLOT_W-1:0]);
    end
  end

  // A true-path conditional branch with a slot that retires without an entry
  // never trains. The next block end with an entry records the loss.
  reg lv_lost_ret_q;
  reg lv_lost_run;
  reg [LV_RET_N-1:0] lv_lost_mark;

  always @(*) begin
    lv_lost_run  = lv_lost_ret_q;
    lv_lost_mark = {LV_RET_N{1'b0}};
    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      if (lv_ret_valid[slot]) begin
        if (!lv_ret_tq_valid[slot] && lv_ret_cond_one[slot] && !lv_ret_false_path[slot]) begin
          lv_lost_run = 1'b1;
        end
        if (lv_ret_tq_valid[slot] && lv_ret_blk_end[slot]) begin
          lv_lost_mark[slot] = lv_lost_run;
          lv_lost_run        = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_lost_ret_q <= 1'b0;
    end else if (lv_bred_valid) begin
      lv_lost_ret_q <= 1'b0;
    end else begin
      lv_lost_ret_q <= lv_lost_run;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wait_q <= {LV_TQ_N{1'b0}};
      lv_ok_q   <= {LV_TQ_N{1'b0}};
      lv_drop_q <= {LV_TQ_N{1'b0}};
      lv_done_q <= {LV_TQ_N{1'b0}};
      lv_head_q <= {(LV_TQ_IDX_W + 1) {1'b0}};
    end else if (lv_bred_valid) begin
      lv_wait_q <= {LV_TQ_N{1'b0}};
      lv_ok_q   <= {LV_TQ_N{1'b0}};
      lv_drop_q <= {LV_TQ_N{1'b0}};
      lv_done_q <= {LV_TQ_N{1'b0}};
      lv_head_q <= {(LV_TQ_IDX_W + 1) {1'b0}};
    end else begin
      // Copies still queued at a full flush are dropped, the copy in flight lands
      if (lv_flush_all) begin
        lv_drop_q <= lv_drop_q | lv_wait_q;
        lv_wait_q <= {LV_TQ_N{1'b0}};
      end

      for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
        if (lv_r2_valid[slot] && lv_r2_tq_new[slot] && !lv_flush_all) begin
          lv_wait_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= 1'b1;
          lv_ok_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]]   <= 1'b0;
          lv_drop_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= 1'b0;
          lv_done_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= 1'b0;
        end
      end

      if (lv_cp_write) begin
        lv_wait_q[lv_cp_tq] <= 1'b0;
        lv_ok_q[lv_cp_tq]   <= 1'b1;
        lv_drop_q[lv_cp_tq] <= 1'b0;
      end

      for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
        if (lv_ret_valid[slot] && lv_ret_tq_valid[slot] && lv_ret_blk_end[slot]) begin
          lv_done_q[lv_ret_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= 1'b1;
        end
      end

      if (lv_load) begin
        lv_done_q[lv_head_idx] <= 1'b0;
        lv_ok_q[lv_head_idx]   <= 1'b0;
        lv_drop_q[lv_head_idx] <= 1'b0;
        lv_head_q              <= lv_head_q + 1'b1;
      end
    end
  end

  // Outcomes, one record for each entry
  always @(posedge clk) begin
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      if (lv_r2_valid[slot] && lv_r2_tq_new[slot]) begin
        lv_cond_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]] <= {LV_FB_SLOTS{1'b0}};
        lv_tk_q[lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W]]   <= {LV_FB_SLOTS{1'b0}};
      end
    end

    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      if (lv_ret_valid[slot] && lv_ret_tq_valid[slot]) begin
        // A branch on a false path never trains
        if (lv_ret_cond_one[slot] && !lv_ret_false_path[slot]) begin
          lv_cond_q[lv_ret_idx_one[slot]][lv_ret_slot_one[slot][0]] <= 1'b1;
          lv_tk_q[lv_ret_idx_one[slot]][lv_ret_slot_one[slot][0]]   <= lv_ret_taken[slot];
        end
        if (lv_ret_blk_end[slot]) begin
          lv_end_slot_q[lv_ret_idx_one[slot]]   <= lv_ret_slot_one[slot];
          lv_end_cfi_q[lv_ret_idx_one[slot]]    <= lv_ret_cfi[slot*LV_CFI_W+:LV_CFI_W];
          lv_end_taken_q[lv_ret_idx_one[slot]]  <= lv_ret_taken[slot];
          lv_end_rvc_q[lv_ret_idx_one[slot]]    <= lv_ret_rvc[slot];
          lv_end_hw_q[lv_ret_idx_one[slot]]     <= lv_ret_pc[slot*LV_VA_W+1+:LV_FB_END_W];
          lv_end_target_q[lv_ret_idx_one[slot]] <= lv_ret_target[slot*LV_VA_W+:LV_VA_W];
          lv_lost_q[lv_ret_idx_one[slot]]       <= lv_lost_mark[slot];
        end
      end
    end
  end

endmodule
