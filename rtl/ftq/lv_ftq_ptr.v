// =============================================================================
// lv_ftq_ptr.v : FTQ pointers, fetch and prefetch
// =============================================================================

module lv_ftq_ptr (
    clk,
    rst_n,
    lv_issue_p0,
    lv_bp_pc_p0,
    lv_idx_p2,
    lv_flush_all,
    lv_part_valid,
    lv_part_tail,
    lv_part_self,
    lv_pf_hold,
    lv_copy_busy,
    lv_copy_ptr,
    lv_r2_valid,
    lv_r2_blk_end,
    lv_rd_fetch_start,
    lv_rd_pf_start,
    lv_rd_pf_end,
    lv_head,
    lv_tail,
    lv_fetch_ptr,
    lv_keep_ptr,
    lv_room_p0,
    lv_sent_p2,
    lv_release,
    lv_pf_cand,
    lv_pf_done,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_pf_valid,
    lv_pf_ready,
    lv_pf_vaddr
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = LV_FTQ_IDX_W + 1;
  localparam LINE_W = LV_VA_W - 6;
  localparam CNT_W = 3;

  input wire clk;
  input wire rst_n;

  // Allocation, flush and release
  input wire lv_issue_p0;
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  input wire lv_flush_all;
  input wire lv_part_valid;
  input wire [PTR_W-1:0] lv_part_tail;
  input wire lv_part_self;
  input wire lv_pf_hold;
  input wire lv_copy_busy;
  input wire [PTR_W-1:0] lv_copy_ptr;
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N-1:0] lv_r2_blk_end;

  // Entry reads at the fetch and prefetch pointers
  input wire [LV_VA_W-1:0] lv_rd_fetch_start;
  input wire [LV_VA_W-1:1] lv_rd_pf_start;
  input wire [LV_FB_END_W-1:0] lv_rd_pf_end;

  // Pointers
  output wire [PTR_W-1:0] lv_head;
  output wire [PTR_W-1:0] lv_tail;
  output wire [PTR_W-1:0] lv_fetch_ptr;
  output wire [PTR_W-1:0] lv_keep_ptr;
  output wire lv_room_p0;
  output wire lv_sent_p2;
  output reg [CNT_W-1:0] lv_release;
  output wire [PTR_W-1:0] lv_pf_cand;
  output wire lv_pf_done;

  // Fetch and prefetch
  output wire lv_fetch_valid_f0;
  input wire lv_fetch_ready_f0;
  output wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  output wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  output wire lv_pf_valid;
  input wire lv_pf_ready;
  output wire [LV_VA_W-1:0] lv_pf_vaddr;

  `include "lv_ftq_ptr.vh"

  integer slot;

  reg [PTR_W-1:0] lv_head_q;
  reg [PTR_W-1:0] lv_tail_q;
  reg [PTR_W-1:0] lv_fetch_q;
  reg [PTR_W-1:0] lv_pf_q;

  assign lv_head = lv_head_q;
  assign lv_tail = lv_tail_q;
  assign lv_fetch_ptr = lv_fetch_q;

  // ===========================================================================
  // Room and p2 information state
  // ===========================================================================

  assign lv_keep_ptr = lv_copy_busy ? lv_copy_ptr : lv_head_q;
  assign lv_room_p0 = (ptr_dist(lv_keep_ptr, lv_tail_q) < LV_FTQ_N[PTR_W-1:0]);

  // A block sent to f0 before this cycle can be taken by the aligner in this
  // cycle, so p2 keeps the p1 prediction for it. Looking at the aligner's take
  // itself would close a loop through the cache's flush gating.
  assign lv_sent_p2 = (ptr_dist(
      lv_head_q, ptr_of(lv_idx_p2, lv_head_q)
  ) < ptr_dist(
      lv_head_q, lv_fetch_q
  ));

  // ===========================================================================
  // Release by rename
  // ===========================================================================

  always @(*) begin
    lv_release = {CNT_W{1'b0}};
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      if (lv_r2_valid[slot] && lv_r2_blk_end[slot]) begin
        lv_release = lv_release + 1'b1;
      end
    end
  end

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
  assign lv_pf_cand = lv_pf_behind ? ptr_inc(lv_fetch_q) : lv_pf_q;
  // The candidate after fetch can lie past a full queue's tail, where the
  // distance from the head wraps, so that case compares the fetch distance.
  wire [PTR_W-1:0] lv_pf_fetch_dist = ptr_dist(lv_head_q, lv_fetch_q);
  wire [PTR_W-1:0] lv_pf_tail_dist = ptr_dist(lv_head_q, lv_tail_q);
  wire lv_pf_avail = lv_pf_behind ? ((lv_pf_fetch_dist + 1'b1) < lv_pf_tail_dist) : (ptr_dist(
      lv_head_q, lv_pf_q
  ) < lv_pf_tail_dist);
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
  wire lv_pf_next_line = lv_pf_done && lv_pf_cross && !lv_pf_second;

  assign lv_pf_done = lv_pf_avail && !lv_pf_hold && lv_pf_free;

  reg [PTR_W-1:0] lv_pf_step;
  always @(*) begin
    if (lv_pf_done && !lv_pf_next_line) begin
      lv_pf_step = ptr_inc(lv_pf_cand);
    end else begin
      lv_pf_step = lv_pf_cand;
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
    end else begin
      lv_tail_q <= lv_tail_next;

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
        if (lv_part_self) begin
          lv_fetch_q <= ptr_of(lv_idx_p2, lv_head_q);
        end else if (lv_part_valid && lv_fetch_past) begin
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

endmodule
