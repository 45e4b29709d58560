// =============================================================================
// lv_ftq_redir.v : redirect arbitration and flush generation
// =============================================================================

module lv_ftq_redir (
    clk,
    rst_n,
    lv_head,
    lv_bred_valid,
    lv_bred_target,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_taken,
    lv_res_target,
    lv_res_mispredict,
    lv_res_diverged,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_target_f2,
    lv_over_p1,
    lv_idx_p1,
    lv_over_p2,
    lv_idx_p2,
    lv_refetch_p2,
    lv_ext_valid,
    lv_ext_target,
    lv_pd_win,
    lv_res_win,
    lv_res_win_taken,
    lv_res_win_target,
    lv_part_valid,
    lv_part_idx,
    lv_part_tail,
    lv_part_self,
    lv_train_hold,
    lv_pf_hold,
    lv_flush_all,
    lv_flush_mask,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = LV_FTQ_IDX_W + 1;
  localparam CNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [PTR_W-1:0] lv_head;

  // Redirect sources, oldest first
  input wire lv_bred_valid;
  input wire [LV_VA_W-1:0] lv_bred_target;
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  input wire [LV_RES_N-1:0] lv_res_taken;
  input wire [LV_RES_N*LV_VA_W-1:0] lv_res_target;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire lv_pd_valid_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;
  input wire lv_over_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire lv_over_p2;
  input wire lv_refetch_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;

  // Winner
  output wire lv_ext_valid;
  output wire [LV_VA_W-1:0] lv_ext_target;
  output wire lv_pd_win;
  output wire lv_res_win;
  output wire lv_res_win_taken;
  output wire [LV_VA_W-1:0] lv_res_win_target;

  // Partial flush and holds
  output wire lv_part_valid;
  output wire [LV_FTQ_IDX_W-1:0] lv_part_idx;
  output wire [PTR_W-1:0] lv_part_tail;
  output wire lv_part_self;
  output wire lv_train_hold;
  output wire lv_pf_hold;

  // Flush
  output wire lv_flush_all;
  output wire [LV_FTQ_N-1:0] lv_flush_mask;
  output wire lv_flush_be;
  output wire lv_flush_ckpt_valid;
  output wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  `include "lv_ftq_ptr.vh"

  // Entry from the head up to and including the redirecting one
  function kept;
    input [LV_FTQ_IDX_W-1:0] index;
    input [LV_FTQ_IDX_W-1:0] first;
    input [LV_FTQ_IDX_W-1:0] last;
    begin
      if (first <= last) begin
        kept = (index >= first) && (index <= last);
      end else begin
        kept = (index >= first) || (index <= last);
      end
    end
  endfunction

  integer entry;

  // ===========================================================================
  // Redirect arbitration
  // ===========================================================================

  wire [LV_RES_N-1:0] lv_res_flush = lv_res_valid & (lv_res_mispredict | lv_res_diverged);
  wire lv_res_sel = !lv_res_flush[0];

  assign lv_res_win = !lv_bred_valid && (lv_res_flush != {LV_RES_N{1'b0}});
  assign lv_pd_win = !lv_bred_valid && !lv_res_win && lv_pd_valid_f2;
  assign lv_ext_valid = lv_bred_valid || lv_res_win || lv_pd_win;

  assign lv_res_win_taken = lv_res_taken[lv_res_sel];
  assign lv_res_win_target = lv_res_target[lv_res_sel*LV_VA_W+:LV_VA_W];
  assign lv_ext_target = lv_bred_valid ? lv_bred_target :
      (lv_res_win ? lv_res_win_target : lv_pd_target_f2);

  assign lv_flush_all = lv_bred_valid || lv_res_win;
  assign lv_flush_be = lv_bred_valid;
  assign lv_flush_ckpt_valid = lv_res_win;
  assign lv_flush_ckpt = lv_res_ckpt[lv_res_sel*LV_CKPT_IDX_W+:LV_CKPT_IDX_W];

  // ===========================================================================
  // Squash mask
  // ===========================================================================

  // Partial flush keeps the redirecting entry and drops every younger one.
  // A p2 change of a block already sent to fetch also drops that block's own
  // fetch, which then restarts from the entry.
  assign lv_part_valid = lv_pd_win || lv_over_p2 || lv_over_p1;
  assign lv_part_idx = lv_pd_win ? lv_pd_idx_f2 : (lv_over_p2 ? lv_idx_p2 : lv_idx_p1);
  assign lv_part_tail = ptr_inc(ptr_of(lv_part_idx, lv_head));
  assign lv_part_self = lv_refetch_p2;

  // The mask of each source is built from its own index, and the late
  // redirect and override valids only gate them. Every valid already excludes
  // the sources above it, so the terms are ORed rather than chained. A refetch
  // comes only with a p2 override, so only the p2 term drops its own entry.
  reg [LV_FTQ_N-1:0] lv_drop_pd;
  reg [LV_FTQ_N-1:0] lv_drop_p2;
  reg [LV_FTQ_N-1:0] lv_self_p2;
  reg [LV_FTQ_N-1:0] lv_drop_p1;
  reg [LV_FTQ_N-1:0] lv_mask;

  always @(*) begin
    for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
      lv_drop_pd[entry] = !kept(entry[LV_FTQ_IDX_W-1:0], lv_head[LV_FTQ_IDX_W-1:0], lv_pd_idx_f2);
      lv_drop_p2[entry] = !kept(entry[LV_FTQ_IDX_W-1:0], lv_head[LV_FTQ_IDX_W-1:0], lv_idx_p2);
      lv_self_p2[entry] = entry[LV_FTQ_IDX_W-1:0] == lv_idx_p2;
      lv_drop_p1[entry] = !kept(entry[LV_FTQ_IDX_W-1:0], lv_head[LV_FTQ_IDX_W-1:0], lv_idx_p1);
    end
  end

  always @(*) begin
    lv_mask = {LV_FTQ_N{lv_flush_all}} | ({LV_FTQ_N{lv_pd_win}} & lv_drop_pd) |
        ({LV_FTQ_N{lv_over_p2}} & lv_drop_p2) | ({LV_FTQ_N{lv_refetch_p2}} & lv_self_p2) |
        ({LV_FTQ_N{lv_over_p1}} & lv_drop_p1);
  end

  assign lv_flush_mask = lv_mask;

  // ===========================================================================
  // Holds after a full flush
  // ===========================================================================

  // Training and prefetch wait in the first cycles after a full flush
  reg lv_flush_d1_q;
  reg lv_flush_d2_q;

  assign lv_train_hold = lv_flush_all || lv_flush_d1_q;
  assign lv_pf_hold = lv_flush_all || lv_flush_d1_q || lv_flush_d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_flush_d1_q <= 1'b0;
      lv_flush_d2_q <= 1'b0;
    end else begin
      lv_flush_d1_q <= lv_flush_all;
      lv_flush_d2_q <= lv_flush_d1_q;
    end
  end

endmodule
