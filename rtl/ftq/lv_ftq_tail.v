// =============================================================================
// lv_ftq_tail.v : second fetch for a taken straddling slot
// =============================================================================

module lv_ftq_tail (
    clk,
    rst_n,
    lv_flush_all,
    lv_part_valid,
    lv_part_tail,
    lv_part_self,
    lv_head,
    lv_tail,
    lv_fetch_ptr,
    lv_rd_fetch_end,
    lv_p0_straddle,
    lv_live_p1,
    lv_idx_p1,
    lv_p1_end,
    lv_live_p2,
    lv_idx_p2,
    lv_p2_end,
    lv_blk_valid_f0,
    lv_blk_ready_f0,
    lv_blk_pc_f0,
    lv_blk_idx_f0,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0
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
  input wire lv_flush_all;
  input wire lv_part_valid;
  input wire [PTR_W-1:0] lv_part_tail;
  input wire lv_part_self;
  input wire [PTR_W-1:0] lv_head;
  input wire [PTR_W-1:0] lv_tail;
  input wire [PTR_W-1:0] lv_fetch_ptr;

  // Block ends of the fetched entry and of the prediction stages
  input wire [LV_FB_END_W-1:0] lv_rd_fetch_end;
  input wire lv_p0_straddle;
  input wire lv_live_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire [LV_FB_END_W-1:0] lv_p1_end;
  input wire lv_live_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  input wire [LV_FB_END_W-1:0] lv_p2_end;

  // Block fetch from the pointers
  input wire lv_blk_valid_f0;
  output wire lv_blk_ready_f0;
  input wire [LV_VA_W-1:0] lv_blk_pc_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_f0;

  // Fetch port of the cache
  output wire lv_fetch_valid_f0;
  input wire lv_fetch_ready_f0;
  output wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  output wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;

  `include "lv_ftq_ptr.vh"

  // ===========================================================================
  // Block end seen by the aligner
  // ===========================================================================

  // The aligner reads the block information one cycle after the fetch, with
  // p1 forwarded, so the end is taken as p0, p1 or p2 hold it in this cycle.
  // The p0 block gives only whether it straddles.
  wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx = lv_fetch_ptr[LV_FTQ_IDX_W-1:0];
  wire lv_unfetched = (lv_fetch_ptr != lv_tail);
  reg [LV_FB_END_W-1:0] lv_end_f0;

  always @(*) begin
    if (lv_live_p2 && (lv_idx_p2 == lv_fetch_idx)) begin
      lv_end_f0 = lv_p2_end;
    end else if (lv_live_p1 && (lv_idx_p1 == lv_fetch_idx)) begin
      lv_end_f0 = lv_p1_end;
    end else begin
      lv_end_f0 = lv_rd_fetch_end;
    end
  end

  // A taken slot in the last halfword of a whole block ends one halfword past it
  localparam [LV_FB_END_W-1:0] STRADDLE_END = LV_FB_HW[LV_FB_END_W-1:0] + 1'b1;

  // ===========================================================================
  // Second fetch
  // ===========================================================================

  // The rest address and index wait in one of two registers, loaded from
  // early requests only. The partial flush of predecode arrives late in the
  // cycle, so it decides just the valid bit and the register in use.
  reg lv_rest_q;
  reg lv_rest_sel_q;
  reg [LV_FTQ_IDX_W-1:0] lv_rest0_idx_q;
  reg [LV_VA_W-1:0] lv_rest0_pc_q;
  reg [LV_FTQ_IDX_W-1:0] lv_rest1_idx_q;
  reg [LV_VA_W-1:0] lv_rest1_pc_q;
  reg lv_last_valid_q;
  reg [LV_FTQ_IDX_W-1:0] lv_last_idx_q;
  reg [LV_VA_W-1:0] lv_last_next_q;
  reg [LV_FB_END_W-1:0] lv_last_straddle_q;

  wire [LV_FTQ_IDX_W-1:0] lv_rest_idx = lv_rest_sel_q ? lv_rest1_idx_q : lv_rest0_idx_q;
  wire [LV_VA_W-1:0] lv_rest_pc = lv_rest_sel_q ? lv_rest1_pc_q : lv_rest0_pc_q;

  assign lv_fetch_valid_f0 = lv_rest_q || lv_blk_valid_f0;
  assign lv_fetch_pc_f0 = lv_rest_q ? lv_rest_pc : lv_blk_pc_f0;
  wire lv_p1_join;
  wire [LV_FTQ_IDX_W-1:0] lv_idx_p1_join = lv_p1_join ? lv_idx_p1 : lv_blk_idx_f0;
  assign lv_fetch_idx_f0 = lv_rest_q ? lv_rest_idx : lv_idx_p1_join;
  assign lv_blk_ready_f0 = lv_fetch_ready_f0 && !lv_rest_q;

  wire lv_blk_go = lv_blk_valid_f0 && lv_blk_ready_f0;
  wire lv_rest_go = lv_rest_q && lv_fetch_ready_f0;

  // A partial flush keeps the rest only for a block older than the redirect
  wire [PTR_W-1:0] lv_part_dist = ptr_dist(lv_head, lv_part_tail);
  wire [PTR_W-1:0] lv_rest_dist = ptr_dist(lv_head, ptr_of(lv_rest_idx, lv_head));
  wire [PTR_W-1:0] lv_blk_dist = ptr_dist(lv_head, ptr_of(lv_blk_idx_f0, lv_head));
  wire [PTR_W-1:0] lv_p1_dist = ptr_dist(lv_head, ptr_of(lv_idx_p1, lv_head));
  wire lv_rest_kept = !lv_part_valid || ((lv_rest_dist + 1'b1) < lv_part_dist);
  // A block fetched in the cycle in which p1 or p2 changes its own prediction
  // is fetched with the new end, so its rest is kept too
  wire lv_blk_kept = !lv_part_valid || ((lv_blk_dist + 1'b1) < lv_part_dist) ||
      (((lv_blk_dist + 1'b1) == lv_part_dist) && !lv_part_self);
  wire lv_p1_kept = !lv_part_valid || ((lv_p1_dist + 1'b1) <= lv_part_dist);

  // The record of the last fetch follows the flush like the fetch itself, so
  // that a reused index never meets the next address of a dropped block
  wire [PTR_W-1:0] lv_last_dist = ptr_dist(lv_head, ptr_of(lv_last_idx_q, lv_head));
  wire lv_last_kept = !lv_part_valid || ((lv_last_dist + 1'b1) < lv_part_dist) ||
      (((lv_last_dist + 1'b1) == lv_part_dist) && !lv_part_self);

  // The rest is fetched where the second half of the straddler lies, at the
  // block start plus 32 bytes. A block that the page cuts short straddles
  // one halfword past the page end instead, and its rest starts there.
  wire lv_blk_short = &lv_blk_pc_f0[11:5];
  wire [LV_FB_END_W-1:0] lv_blk_straddle = lv_blk_short ?
      (STRADDLE_END - {1'b0, lv_blk_pc_f0[4:1]}) : STRADDLE_END;
  wire [LV_VA_W-1:0] lv_blk_next = lv_blk_short ? {lv_blk_pc_f0[LV_VA_W-1:12] + 1'b1, 12'h000} :
      {lv_blk_pc_f0[LV_VA_W-1:5] + 1'b1, lv_blk_pc_f0[4:0]};
  // The L0 answer arrives late in the cycle, so the predictor finds the p0
  // straddle from the L0 slots without the end
  wire lv_straddle_f0 = lv_unfetched ? (lv_end_f0 == lv_blk_straddle) : lv_p0_straddle;
  wire lv_blk_ask = lv_blk_go && lv_straddle_f0;
  wire lv_blk_rest = lv_blk_ask && lv_blk_kept;

  // A p1 override that makes the last fetched block straddle asks for its
  // rest after the fetch, unless the rest is already waiting for that block.
  // A block offered in the same cycle at the rest address is the fall-through
  // of the old prediction, and it is fetched as the rest instead. It carries
  // the index of the rewritten block, which the partial flush of the override
  // keeps, so the first block after a redirect keeps the two-cycle straddle.
  wire lv_p1_straddle = lv_live_p1 && (lv_p1_end == lv_last_straddle_q) && lv_last_valid_q &&
      (lv_last_idx_q == lv_idx_p1);
  assign lv_p1_join = lv_p1_straddle && !lv_rest_q && lv_blk_valid_f0 &&
      (lv_blk_pc_f0 == lv_last_next_q);
  wire lv_p1_ask = lv_p1_straddle && !(lv_rest_q && (lv_rest_idx == lv_idx_p1)) &&
      !(lv_p1_join && lv_fetch_ready_f0);
  wire lv_p1_rest = lv_p1_ask && lv_p1_kept;

  // With no rest waiting, a p1 request loads register 0 and a block request
  // register 1. A p1 request behind a waiting rest loads the other register.
  // A block request never comes while a rest waits.
  wire lv_p1_reg = lv_rest_q && !lv_rest_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_rest_q       <= 1'b0;
      lv_rest_sel_q   <= 1'b0;
      lv_last_valid_q <= 1'b0;
    end else if (lv_flush_all) begin
      lv_rest_q       <= 1'b0;
      lv_last_valid_q <= 1'b0;
    end else begin
      if (lv_p1_rest) begin
        lv_rest_q     <= 1'b1;
        lv_rest_sel_q <= lv_p1_reg;
      end else if (lv_rest_go || (lv_rest_q && !lv_rest_kept)) begin
        lv_rest_q <= 1'b0;
      end else if (lv_blk_rest) begin
        lv_rest_q     <= 1'b1;
        lv_rest_sel_q <= 1'b1;
      end
      if (lv_blk_go) begin
        lv_last_valid_q <= lv_blk_kept;
      end else if (!lv_last_kept) begin
        lv_last_valid_q <= 1'b0;
      end
    end
  end

  // Register 1 follows the offered block whenever no rest waits, because a
  // block request loads it only in a cycle without a waiting rest. Its enable
  // then needs neither the handshake nor the block end.
  always @(posedge clk) begin
    if (lv_p1_ask && !lv_p1_reg) begin
      lv_rest0_idx_q <= lv_idx_p1;
      lv_rest0_pc_q  <= lv_last_next_q;
    end
    if (lv_rest_q) begin
      if (lv_p1_ask && lv_p1_reg) begin
        lv_rest1_idx_q <= lv_idx_p1;
        lv_rest1_pc_q  <= lv_last_next_q;
      end
    end else begin
      lv_rest1_idx_q <= lv_blk_idx_f0;
      lv_rest1_pc_q  <= lv_blk_next;
    end
    if (lv_blk_go) begin
      lv_last_idx_q  <= lv_blk_idx_f0;
      lv_last_next_q <= lv_blk_next;
    end
  end

  always @(posedge clk) begin
    if (lv_blk_go) begin
      lv_last_straddle_q <= lv_blk_straddle;
    end
  end

endmodule
