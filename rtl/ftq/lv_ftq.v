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
    lv_al_take_f1,
    lv_al_idx_f1,
    lv_fbi_end_f1,
    lv_fbi_taken_f1,
    lv_fbi_tslot_f1,
    lv_fbi_target_f1,
    lv_fbi_slot_f1,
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
    lv_bred_valid,
    lv_bred_kind,
    lv_bred_target
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam TGTS_W = LV_FB_SLOTS * LV_VA_W;
  localparam PRED_W = LV_BTB_META_W + TGTS_W + LV_PATH_W + 1;
  localparam PTR_W = LV_FTQ_IDX_W + 1;
  localparam LINE_W = LV_VA_W - 6;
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
  output wire lv_ras_cmt_restore;
  output wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  output wire [LV_RET_N-1:0] lv_ras_cmt_push;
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
  input wire [LV_BPD_META_W-1:0] lv_bpd_meta_p2;
  input wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  input wire lv_bpd_steal_p0;
  output wire [1:0] lv_hist_shift_p2;
  output wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  output wire lv_hist_path_valid_p2;
  output wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  output wire lv_hist_fix_valid;
  output wire [LV_HIST_W-1:0] lv_hist_fix_state;
  output wire [1:0] lv_hist_fix_shift;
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

  // Aligner
  input wire lv_al_take_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  output wire [LV_FB_END_W-1:0] lv_fbi_end_f1;
  output wire lv_fbi_taken_f1;
  output wire lv_fbi_tslot_f1;
  output wire [LV_VA_W-1:0] lv_fbi_target_f1;
  output wire [SLOTS_W-1:0] lv_fbi_slot_f1;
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
  input wire lv_bred_valid;
  // Every redirect kind restarts fetch the same way
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_BRK_W-1:0] lv_bred_kind;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bred_target;

  integer entry;
  integer slot;

  // ===========================================================================
  // Queue pointers, index plus wrap bit
  // ===========================================================================

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr[LV_FTQ_IDX_W-1:0] == LV_FTQ_N[LV_FTQ_IDX_W-1:0] - 1'b1) begin
        ptr_inc = {!ptr[LV_FTQ_IDX_W], {LV_FTQ_IDX_W{1'b0}}};
      end else begin
        ptr_inc = ptr + 1'b1;
      end
    end
  endfunction

  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [CNT_W-1:0] count;
    reg [LV_FTQ_IDX_W:0] sum;
    begin
      sum = {1'b0, ptr[LV_FTQ_IDX_W-1:0]} + {{(LV_FTQ_IDX_W + 1 - CNT_W) {1'b0}}, count};
      if (sum >= LV_FTQ_N[LV_FTQ_IDX_W:0]) begin
        ptr_add = {!ptr[LV_FTQ_IDX_W], sum[LV_FTQ_IDX_W-1:0] - LV_FTQ_N[LV_FTQ_IDX_W-1:0]};
      end else begin
        ptr_add = {ptr[LV_FTQ_IDX_W], sum[LV_FTQ_IDX_W-1:0]};
      end
    end
  endfunction

  // Entries from a to b, 0 to LV_FTQ_N
  function [PTR_W-1:0] ptr_dist;
    input [PTR_W-1:0] from;
    input [PTR_W-1:0] to;
    begin
      if (from[LV_FTQ_IDX_W] == to[LV_FTQ_IDX_W]) begin
        ptr_dist = {1'b0, to[LV_FTQ_IDX_W-1:0] - from[LV_FTQ_IDX_W-1:0]};
      end else begin
        ptr_dist = LV_FTQ_N[PTR_W-1:0] + {1'b0, to[LV_FTQ_IDX_W-1:0]} - {1'b0, from[LV_FTQ_IDX_W-1:0]};
      end
    end
  endfunction

  // Live index as a pointer, found from the head
  function [PTR_W-1:0] ptr_of;
    input [LV_FTQ_IDX_W-1:0] index;
    input [PTR_W-1:0] head;
    begin
      ptr_of = {
        (index >= head[LV_FTQ_IDX_W-1:0]) ? head[LV_FTQ_IDX_W] : !head[LV_FTQ_IDX_W], index
      };
    end
  endfunction

  reg [PTR_W-1:0] lv_head_q;
  reg [PTR_W-1:0] lv_tail_q;
  reg [PTR_W-1:0] lv_fetch_q;
  reg [PTR_W-1:0] lv_pf_q;

  // Reads are decodes over the 48 entries, so an index above 47 reads zero
  // instead of an undefined value.
  reg [LV_VA_W-1:0] lv_rd_pd_start;
  reg [SLOTS_W-1:0] lv_rd_pd_slot;
  reg [LV_FB_END_W-1:0] lv_rd_al_end;
  reg lv_rd_al_taken;
  reg lv_rd_al_tslot;
  reg [LV_VA_W-1:0] lv_rd_al_target;
  reg [SLOTS_W-1:0] lv_rd_al_slot;
  reg [LV_VA_W-1:0] lv_rd_fetch_start;
  reg [LV_VA_W-1:1] lv_rd_pf_start;
  reg [LV_FB_END_W-1:0] lv_rd_pf_end;
  reg [LV_FB_END_W:1] lv_rd_snap_start;
  reg [LV_FB_HW_W-1:0] lv_rd_snap_off0;
  reg [LV_FB_HW_W-1:0] lv_rd_snap_off1;
  reg [LV_FB_SLOTS-1:0] lv_rd_snap_shift;
  reg [LV_VA_W-1:0] lv_rd_copy_start;
  reg [SLOTS_W-1:0] lv_rd_copy_slot;
  reg lv_rd_copy_fixed;
  reg lv_rd_info_p2;

  // ===========================================================================
  // Redirect arbitration
  // ===========================================================================

  wire [LV_RES_N-1:0] lv_res_flush = lv_res_valid & (lv_res_mispredict | lv_res_diverged);
  wire lv_res_win = !lv_bred_valid && (lv_res_flush != {LV_RES_N{1'b0}});
  wire lv_res_sel = !lv_res_flush[0];
  wire lv_pd_win = !lv_bred_valid && !lv_res_win && lv_pd_valid_f2;
  wire lv_ext_valid = lv_bred_valid || lv_res_win || lv_pd_win;

  wire [LV_VA_W-1:0] lv_res_win_target = lv_res_target[lv_res_sel*LV_VA_W+:LV_VA_W];
  wire [LV_VA_W-1:0] lv_ext_target = lv_bred_valid ? lv_bred_target :
      (lv_res_win ? lv_res_win_target : lv_pd_target_f2);

  assign lv_flush_all = lv_bred_valid || lv_res_win;
  assign lv_flush_be = lv_bred_valid;
  assign lv_flush_ckpt_valid = lv_res_win;
  assign lv_flush_ckpt = lv_res_ckpt[lv_res_sel*LV_CKPT_IDX_W+:LV_CKPT_IDX_W];

  wire lv_over_p1;
  wire lv_over_p2;
  wire lv_live_p1;
  wire lv_live_p2;
  wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;

  // Partial flush keeps the redirecting entry and drops every younger one
  wire lv_part_valid = lv_pd_win || lv_over_p2 || lv_over_p1;
  wire [LV_FTQ_IDX_W-1:0] lv_part_idx = lv_pd_win ? lv_pd_idx_f2 : (lv_over_p2 ? lv_idx_p2 : lv_idx_p1);
  wire [PTR_W-1:0] lv_part_tail = ptr_inc(ptr_of(lv_part_idx, lv_head_q));

  reg [LV_FTQ_N-1:0] lv_mask;
  always @(*) begin
    for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
      if (lv_flush_all) begin
        lv_mask[entry] = 1'b1;
      end else if (!lv_part_valid) begin
        lv_mask[entry] = 1'b0;
      end else if (lv_head_q[LV_FTQ_IDX_W-1:0] <= lv_part_idx) begin
        lv_mask[entry] = !((entry >= lv_head_q[LV_FTQ_IDX_W-1:0]) && (entry <= lv_part_idx));
      end else begin
        lv_mask[entry] = !((entry >= lv_head_q[LV_FTQ_IDX_W-1:0]) || (entry <= lv_part_idx));
      end
    end
  end

  assign lv_flush_mask = lv_mask;

  // Training and prefetch wait in the first cycles after a full flush
  reg lv_flush_d1_q;
  reg lv_flush_d2_q;
  wire lv_train_hold = lv_flush_all || lv_flush_d1_q;
  wire lv_pf_hold = lv_flush_all || lv_flush_d1_q || lv_flush_d2_q;

  // ===========================================================================
  // Prediction pipeline
  // ===========================================================================

  wire lv_copy_busy;
  wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  wire [PTR_W-1:0] lv_copy_ptr;
  wire [PTR_W-1:0] lv_keep_ptr = lv_copy_busy ? lv_copy_ptr : lv_head_q;
  wire lv_room_p0 = (ptr_dist(lv_keep_ptr, lv_tail_q) < LV_FTQ_N[PTR_W-1:0]);

  reg [LV_FTQ_N-1:0] lv_info_q;
  reg [LV_FTQ_N-1:0] lv_fixed_q;
  // A block sent to f0 before this cycle can be taken by the aligner in this
  // cycle, so p2 keeps the p1 prediction for it. Looking at the aligner's take
  // itself would close a loop through the cache's flush gating.
  wire lv_sent_p2 = (ptr_dist(
      lv_head_q, ptr_of(lv_idx_p2, lv_head_q)
  ) < ptr_dist(
      lv_head_q, lv_fetch_q
  ));
  wire lv_info_taken_p2 = lv_rd_info_p2 || lv_sent_p2;

  wire [LV_FB_END_W-1:0] lv_p0_end;
  wire lv_p0_taken;
  wire lv_p0_tslot;
  wire [LV_VA_W-1:0] lv_p0_target;
  wire [SLOTS_W-1:0] lv_p0_slot;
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
  wire [PRED_W-1:0] lv_meta_p2;

  lv_ftq_pred u_pred (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lv_room_p0           (lv_room_p0),
      .lv_btb_steal_p0      (lv_btb_steal_p0),
      .lv_bpd_steal_p0      (lv_bpd_steal_p0),
      .lv_bred_valid        (lv_bred_valid),
      .lv_ext_valid         (lv_ext_valid),
      .lv_ext_target        (lv_ext_target),
      .lv_alloc_idx_p0      (lv_tail_q[LV_FTQ_IDX_W-1:0]),
      .lv_info_taken_p2     (lv_info_taken_p2),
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
      .lv_ras_top_p2        (lv_ras_top_p2),
      .lv_ind_hit_p2        (lv_ind_hit_p2),
      .lv_ind_target_p2     (lv_ind_target_p2),
      .lv_p0_end            (lv_p0_end),
      .lv_p0_taken          (lv_p0_taken),
      .lv_p0_tslot          (lv_p0_tslot),
      .lv_p0_target         (lv_p0_target),
      .lv_p0_slot           (lv_p0_slot),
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
      .lv_l0_wr_target      (lv_l0_wr_target)
  );

  wire lv_issue_p0 = lv_bp_valid_p0;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [LV_VA_W-1:0] lv_start_q[0:LV_FTQ_N-1];
  reg [LV_FB_END_W-1:0] lv_end_q[0:LV_FTQ_N-1];
  reg lv_taken_q[0:LV_FTQ_N-1];
  reg lv_tslot_q[0:LV_FTQ_N-1];
  reg [LV_VA_W-1:0] lv_target_q[0:LV_FTQ_N-1];
  reg [SLOTS_W-1:0] lv_slot_q[0:LV_FTQ_N-1];
  reg [LV_FB_SLOTS-1:0] lv_shift_q[0:LV_FTQ_N-1];


  // Predecode rewrite of its entry
  wire [LV_FB_END_W-1:0] lv_pd_end;
  wire lv_pd_taken;
  wire lv_pd_tslot;
  wire [SLOTS_W-1:0] lv_pd_slot;
  wire [LV_FB_SLOTS-1:0] lv_pd_shift;
  wire [1:0] lv_pd_fix_shift;
  wire [LV_FB_SLOTS:0] lv_pd_fix_bits;
  wire lv_pd_fix_path_valid;
  wire lv_pd_ras_push;
  wire lv_pd_ras_pop;
  wire [LV_VA_W-1:0] lv_pd_ras_addr;

  lv_ftq_pd u_pd (
      .lv_pd_start         (lv_rd_pd_start),
      .lv_pd_slot_old      (lv_rd_pd_slot),
      .lv_pd_off_f2        (lv_pd_off_f2),
      .lv_pd_rvc_f2        (lv_pd_rvc_f2),
      .lv_pd_cfi_f2        (lv_pd_cfi_f2),
      .lv_pd_target_f2     (lv_pd_target_f2),
      .lv_pd_end           (lv_pd_end),
      .lv_pd_taken         (lv_pd_taken),
      .lv_pd_tslot         (lv_pd_tslot),
      .lv_pd_slot          (lv_pd_slot),
      .lv_pd_shift         (lv_pd_shift),
      .lv_pd_fix_shift     (lv_pd_fix_shift),
      .lv_pd_fix_bits      (lv_pd_fix_bits),
      .lv_pd_fix_path_valid(lv_pd_fix_path_valid),
      .lv_pd_ras_push      (lv_pd_ras_push),
      .lv_pd_ras_pop       (lv_pd_ras_pop),
      .lv_pd_ras_addr      (lv_pd_ras_addr)
  );

  // Writes in p0, p1, p2 and predecode, the later ones winning
  always @(posedge clk) begin
    if (lv_issue_p0) begin
      lv_start_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]  <= lv_bp_pc_p0;
      lv_end_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]    <= lv_p0_end;
      lv_taken_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]  <= lv_p0_taken;
      lv_tslot_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]  <= lv_p0_tslot;
      lv_target_q[lv_tail_q[LV_FTQ_IDX_W-1:0]] <= lv_p0_target;
      lv_slot_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]   <= lv_p0_slot;
      lv_shift_q[lv_tail_q[LV_FTQ_IDX_W-1:0]]  <= {LV_FB_SLOTS{1'b0}};
    end

    if (lv_live_p1) begin
      lv_end_q[lv_idx_p1]    <= lv_p1_end;
      lv_taken_q[lv_idx_p1]  <= lv_p1_taken;
      lv_tslot_q[lv_idx_p1]  <= lv_p1_tslot;
      lv_target_q[lv_idx_p1] <= lv_p1_target;
      lv_slot_q[lv_idx_p1]   <= lv_p1_slot;
    end

    if (lv_live_p2) begin
      lv_end_q[lv_idx_p2]    <= lv_p2_end;
      lv_taken_q[lv_idx_p2]  <= lv_p2_taken;
      lv_tslot_q[lv_idx_p2]  <= lv_p2_tslot;
      lv_target_q[lv_idx_p2] <= lv_p2_target;
      lv_shift_q[lv_idx_p2]  <= lv_p2_shift;
    end

    if (lv_pd_win) begin
      lv_end_q[lv_pd_idx_f2]    <= lv_pd_end;
      lv_taken_q[lv_pd_idx_f2]  <= lv_pd_taken;
      lv_tslot_q[lv_pd_idx_f2]  <= lv_pd_tslot;
      lv_target_q[lv_pd_idx_f2] <= lv_pd_target_f2;
      lv_slot_q[lv_pd_idx_f2]   <= lv_pd_slot;
      lv_shift_q[lv_pd_idx_f2]  <= lv_pd_shift;
    end
  end

  // Block information taken by the aligner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_info_q <= {LV_FTQ_N{1'b0}};
    end else begin
      for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
        if (lv_issue_p0 && (lv_tail_q[LV_FTQ_IDX_W-1:0] == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_info_q[entry] <= 1'b0;
        end else if (lv_al_take_f1 && (lv_al_idx_f1 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_info_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Slots rewritten by predecode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fixed_q <= {LV_FTQ_N{1'b0}};
    end else begin
      for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
        if (lv_pd_win && (lv_pd_idx_f2 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_fixed_q[entry] <= 1'b1;
        end else if (lv_issue_p0 && (lv_tail_q[LV_FTQ_IDX_W-1:0] == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_fixed_q[entry] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Block information for the aligner
  // ===========================================================================

  wire lv_fbi_fwd = lv_live_p1 && (lv_idx_p1 == lv_al_idx_f1);

  assign lv_fbi_end_f1 = lv_fbi_fwd ? lv_p1_end : lv_rd_al_end;
  assign lv_fbi_taken_f1 = lv_fbi_fwd ? lv_p1_taken : lv_rd_al_taken;
  assign lv_fbi_tslot_f1 = lv_fbi_fwd ? lv_p1_tslot : lv_rd_al_tslot;
  assign lv_fbi_target_f1 = lv_fbi_fwd ? lv_p1_target : lv_rd_al_target;
  assign lv_fbi_slot_f1 = lv_fbi_fwd ? lv_p1_slot : lv_rd_al_slot;

  // ===========================================================================
  // Fetch, with the p0 block sent straight to f0 when nothing waits
  // ===========================================================================

  wire lv_unfetched = (lv_fetch_q != lv_tail_q);

  assign lv_fetch_valid_f0 = lv_unfetched || lv_issue_p0;
  assign lv_fetch_pc_f0 = lv_unfetched ? lv_rd_fetch_start : lv_bp_pc_p0;
  assign lv_fetch_idx_f0 = lv_fetch_q[LV_FTQ_IDX_W-1:0];

  wire [PTR_W-1:0] lv_fetch_step = (lv_fetch_valid_f0 && lv_fetch_ready_f0) ? ptr_inc(
      lv_fetch_q
  ) : lv_fetch_q;

  // ===========================================================================
  // Prefetch, line probes for entries ahead of fetch
  // ===========================================================================

  reg lv_pf_second_q;
  reg lv_pf_last_valid_q;
  reg [LINE_W-1:0] lv_pf_last_q;

  wire lv_pf_behind = (ptr_dist(lv_head_q, lv_pf_q) <= ptr_dist(lv_head_q, lv_fetch_q));
  wire [PTR_W-1:0] lv_pf_cand = lv_pf_behind ? ptr_inc(lv_fetch_q) : lv_pf_q;
  // The candidate after fetch can lie past a full queue's tail, where the
  // distance from the head wraps, so that case compares the fetch distance.
  wire [PTR_W-1:0] lv_pf_fetch_dist = ptr_dist(lv_head_q, lv_fetch_q);
  wire [PTR_W-1:0] lv_pf_tail_dist = ptr_dist(lv_head_q, lv_tail_q);
  wire lv_pf_avail = lv_pf_behind ? ((lv_pf_fetch_dist + 1'b1) < lv_pf_tail_dist) :
      (ptr_dist(lv_head_q, lv_pf_q) < lv_pf_tail_dist);
  wire [LV_FB_END_W:0] lv_pf_reach = {1'b0, lv_rd_pf_start[LV_FB_END_W:1]} + {1'b0, lv_rd_pf_end};
  wire lv_pf_cross = (lv_pf_reach > 6'd32);
  wire lv_pf_second = lv_pf_second_q && !lv_pf_behind;
  wire [LINE_W-1:0] lv_pf_line = lv_rd_pf_start[LV_VA_W-1:6] + {{(LINE_W - 1) {1'b0}}, lv_pf_second};
  wire lv_pf_dup = lv_pf_last_valid_q && (lv_pf_line == lv_pf_last_q);

  // Probes leave from a register, so the cache sees no path from the queue
  reg lv_pf_out_q;
  reg [LINE_W-1:0] lv_pf_out_line_q;

  assign lv_pf_valid = lv_pf_out_q && !lv_pf_hold;
  assign lv_pf_vaddr = {lv_pf_out_line_q, 6'd0};

  wire lv_pf_free = !lv_pf_out_q || (lv_pf_valid && lv_pf_ready);
  wire lv_pf_load = lv_pf_avail && !lv_pf_hold && lv_pf_free && !lv_pf_dup;
  wire lv_pf_done = lv_pf_avail && !lv_pf_hold && lv_pf_free;
  wire lv_pf_next_line = lv_pf_done && lv_pf_cross && !lv_pf_second;

  reg [PTR_W-1:0] lv_pf_step;
  always @(*) begin
    if (lv_pf_done && !lv_pf_next_line) begin
      lv_pf_step = ptr_inc(lv_pf_cand);
    end else begin
      lv_pf_step = lv_pf_cand;
    end
  end

  // ===========================================================================
  // Rename releases entries and takes snapshots
  // ===========================================================================

  wire lv_r2_ok = !lv_flush_all;
  reg [CNT_W-1:0] lv_release;
  reg lv_snap_valid;
  reg [LV_FTQ_IDX_W-1:0] lv_snap_ftq;
  reg [LV_CKPT_IDX_W-1:0] lv_snap_ckpt;
  reg [LV_VA_W-1:0] lv_snap_pc;
  reg lv_snap_rvc;
  reg [LV_CFI_W-1:0] lv_snap_cfi;

  always @(*) begin
    lv_release = {CNT_W{1'b0}};
    lv_snap_valid = 1'b0;
    lv_snap_ftq = lv_r2_ftq_idx[0+:LV_FTQ_IDX_W];
    lv_snap_ckpt = lv_r2_ckpt[0+:LV_CKPT_IDX_W];
    lv_snap_pc = lv_r2_pc[0+:LV_VA_W];
    lv_snap_rvc = lv_r2_rvc[0];
    lv_snap_cfi = lv_r2_cfi[0+:LV_CFI_W];
    for (slot = LV_DISP_N - 1; slot >= 0; slot = slot - 1) begin
      if (lv_r2_valid[slot] && lv_r2_blk_end[slot]) begin
        lv_release = lv_release + 1'b1;
      end
      if (lv_r2_valid[slot] && lv_r2_ckpt_valid[slot]) begin
        lv_snap_valid = lv_r2_ok;
        lv_snap_ftq = lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W];
        lv_snap_ckpt = lv_r2_ckpt[slot*LV_CKPT_IDX_W+:LV_CKPT_IDX_W];
        lv_snap_pc = lv_r2_pc[slot*LV_VA_W+:LV_VA_W];
        lv_snap_rvc = lv_r2_rvc[slot];
        lv_snap_cfi = lv_r2_cfi[slot*LV_CFI_W+:LV_CFI_W];
      end
    end
  end

  // Older slots of the same block that shifted, found by offset
  wire [LV_FB_END_W-1:0] lv_snap_off = lv_snap_pc[LV_FB_END_W:1] - lv_rd_snap_start;
  // Shifted flags written by p2 in the same cycle are taken from p2
  wire [LV_FB_SLOTS-1:0] lv_snap_shift = (lv_live_p2 && (lv_idx_p2 == lv_snap_ftq)) ? lv_p2_shift : lv_rd_snap_shift;
  wire lv_older0 = lv_snap_shift[0] && ({1'b0, lv_rd_snap_off0} < lv_snap_off);
  wire lv_older1 = lv_snap_shift[1] && ({1'b0, lv_rd_snap_off1} < lv_snap_off);
  wire [1:0] lv_snap_older = {1'b0, lv_older0} + {1'b0, lv_older1};

  // ===========================================================================
  // Entry read ports
  // ===========================================================================

  always @(*) begin
    lv_rd_pd_start    = {LV_VA_W{1'b0}};
    lv_rd_pd_slot     = {SLOTS_W{1'b0}};
    lv_rd_al_end      = {LV_FB_END_W{1'b0}};
    lv_rd_al_taken    = 1'b0;
    lv_rd_al_tslot    = 1'b0;
    lv_rd_al_target   = {LV_VA_W{1'b0}};
    lv_rd_al_slot     = {SLOTS_W{1'b0}};
    lv_rd_fetch_start = {LV_VA_W{1'b0}};
    lv_rd_pf_start    = {(LV_VA_W - 1) {1'b0}};
    lv_rd_pf_end      = {LV_FB_END_W{1'b0}};
    lv_rd_snap_start  = {LV_FB_END_W{1'b0}};
    lv_rd_snap_off0   = {LV_FB_HW_W{1'b0}};
    lv_rd_snap_off1   = {LV_FB_HW_W{1'b0}};
    lv_rd_snap_shift  = {LV_FB_SLOTS{1'b0}};
    lv_rd_copy_start  = {LV_VA_W{1'b0}};
    lv_rd_copy_slot   = {SLOTS_W{1'b0}};
    lv_rd_copy_fixed  = 1'b0;
    lv_rd_info_p2     = 1'b0;
    for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
      if (lv_pd_idx_f2 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_pd_start = lv_start_q[entry];
        lv_rd_pd_slot  = lv_slot_q[entry];
      end
      if (lv_al_idx_f1 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_al_end    = lv_end_q[entry];
        lv_rd_al_taken  = lv_taken_q[entry];
        lv_rd_al_tslot  = lv_tslot_q[entry];
        lv_rd_al_target = lv_target_q[entry];
        lv_rd_al_slot   = lv_slot_q[entry];
      end
      if (lv_fetch_q[LV_FTQ_IDX_W-1:0] == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_fetch_start = lv_start_q[entry];
      end
      if (lv_pf_cand[LV_FTQ_IDX_W-1:0] == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_pf_start = lv_start_q[entry][LV_VA_W-1:1];
        lv_rd_pf_end   = lv_end_q[entry];
      end
      if (lv_snap_ftq == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_snap_start = lv_start_q[entry][LV_FB_END_W:1];
        lv_rd_snap_off0  = lv_slot_q[entry][LV_SI_OFF_HI:LV_SI_OFF_LO];
        lv_rd_snap_off1  = lv_slot_q[entry][LV_SI_W+LV_SI_OFF_LO+:LV_FB_HW_W];
        lv_rd_snap_shift = lv_shift_q[entry];
      end
      if (lv_copy_idx == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_copy_start = lv_start_q[entry];
        lv_rd_copy_slot  = lv_slot_q[entry];
        lv_rd_copy_fixed = lv_fixed_q[entry];
      end
      if (lv_idx_p2 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_info_p2 = lv_info_q[entry];
      end
    end
  end

  // ===========================================================================
  // Pointer registers
  // ===========================================================================

  wire [PTR_W-1:0] lv_part_dist = ptr_dist(lv_head_q, lv_part_tail);
  wire lv_fetch_past = (ptr_dist(lv_head_q, lv_fetch_step) > lv_part_dist);
  wire lv_pf_past = (ptr_dist(lv_head_q, lv_pf_step) > lv_part_dist);

  wire [PTR_W-1:0] lv_tail_next = lv_flush_all ? lv_tail_q :
      (lv_part_valid ? lv_part_tail : (lv_issue_p0 ? ptr_inc(
      lv_tail_q
  ) : lv_tail_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_q          <= {PTR_W{1'b0}};
      lv_tail_q          <= {PTR_W{1'b0}};
      lv_fetch_q         <= {PTR_W{1'b0}};
      lv_pf_q            <= {PTR_W{1'b0}};
      lv_pf_second_q     <= 1'b0;
      lv_pf_last_valid_q <= 1'b0;
      lv_pf_last_q       <= {LINE_W{1'b0}};
      lv_pf_out_q        <= 1'b0;
      lv_pf_out_line_q   <= {LINE_W{1'b0}};
      lv_flush_d1_q      <= 1'b0;
      lv_flush_d2_q      <= 1'b0;
    end else begin
      lv_flush_d1_q <= lv_flush_all;
      lv_flush_d2_q <= lv_flush_d1_q;
      lv_tail_q     <= lv_tail_next;

      if (lv_flush_all) begin
        lv_head_q          <= lv_tail_q;
        lv_fetch_q         <= lv_tail_q;
        lv_pf_q            <= lv_tail_q;
        lv_pf_second_q     <= 1'b0;
        lv_pf_last_valid_q <= 1'b0;
        lv_pf_out_q        <= 1'b0;
      end else begin
        lv_head_q <= ptr_add(lv_head_q, lv_release);

        // Pointers past the new tail come back to it
        if (lv_part_valid && lv_fetch_past) begin
          lv_fetch_q <= lv_part_tail;
        end else begin
          lv_fetch_q <= lv_fetch_step;
        end

        if (lv_part_valid && lv_pf_past) begin
          lv_pf_q        <= lv_part_tail;
          lv_pf_second_q <= 1'b0;
        end else begin
          lv_pf_q        <= lv_pf_step;
          lv_pf_second_q <= lv_pf_next_line;
        end

        // A partial flush drops the probe waiting in the register
        if (lv_part_valid) begin
          lv_pf_out_q <= 1'b0;
        end else if (lv_pf_load) begin
          lv_pf_out_q        <= 1'b1;
          lv_pf_out_line_q   <= lv_pf_line;
          lv_pf_last_valid_q <= 1'b1;
          lv_pf_last_q       <= lv_pf_line;
        end else if (lv_pf_valid && lv_pf_ready) begin
          lv_pf_out_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Checkpoints and repair
  // ===========================================================================

  lv_ftq_fix u_fix (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_wr_valid_p2        (lv_live_p2),
      .lv_wr_idx_p2          (lv_idx_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
      .lv_ras_ckpt_p2        (lv_ras_ckpt_p2),
      .lv_snap_valid_r2      (lv_snap_valid),
      .lv_snap_ftq_r2        (lv_snap_ftq),
      .lv_snap_ckpt_r2       (lv_snap_ckpt),
      .lv_snap_pc_r2         (lv_snap_pc),
      .lv_snap_rvc_r2        (lv_snap_rvc),
      .lv_snap_cfi_r2        (lv_snap_cfi),
      .lv_snap_older_r2      (lv_snap_older),
      .lv_bred_valid         (lv_bred_valid),
      .lv_pd_win             (lv_pd_win),
      .lv_pd_idx_f2          (lv_pd_idx_f2),
      .lv_pd_fix_shift       (lv_pd_fix_shift),
      .lv_pd_fix_bits        (lv_pd_fix_bits),
      .lv_pd_fix_path_valid  (lv_pd_fix_path_valid),
      .lv_pd_target_f2       (lv_pd_target_f2),
      .lv_pd_ras_push        (lv_pd_ras_push),
      .lv_pd_ras_pop         (lv_pd_ras_pop),
      .lv_pd_ras_addr        (lv_pd_ras_addr),
      .lv_res_win            (lv_res_win),
      .lv_res_win_ckpt       (lv_flush_ckpt),
      .lv_res_win_taken      (lv_res_taken[lv_res_sel]),
      .lv_res_win_target     (lv_res_win_target),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_ras_fix_valid      (lv_ras_fix_valid),
      .lv_ras_fix_ckpt       (lv_ras_fix_ckpt),
      .lv_ras_fix_push       (lv_ras_fix_push),
      .lv_ras_fix_pop        (lv_ras_fix_pop),
      .lv_ras_fix_addr       (lv_ras_fix_addr)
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
      .lv_meta_wdata_p2   ({lv_bpd_meta_p2, lv_meta_p2}),
      .lv_ftq_head        (lv_head_q),
      .lv_r2_valid        (lv_r2_valid),
      .lv_r2_ftq_idx      (lv_r2_ftq_idx),
      .lv_r2_tq_new       (lv_r2_tq_new),
      .lv_r2_tq_idx       (lv_r2_tq_idx),
      .lv_copy_idx        (lv_copy_idx),
      .lv_copy_start      (lv_rd_copy_start),
      .lv_copy_slot       (lv_rd_copy_slot),
      .lv_copy_fixed      (lv_rd_copy_fixed),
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
      .lv_hist_cmt_restore(lv_hist_cmt_restore),
      .lv_hist_cmt_br     (lv_hist_cmt_br),
      .lv_hist_cmt_taken  (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt    (lv_hist_cmt_tgt),
      .lv_ras_cmt_restore (lv_ras_cmt_restore),
      .lv_ras_cmt_valid   (lv_ras_cmt_valid),
      .lv_ras_cmt_push    (lv_ras_cmt_push),
      .lv_ras_cmt_addr    (lv_ras_cmt_addr)
  );

endmodule
