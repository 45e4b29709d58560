// =============================================================================
// lv_ren_tq.v : training-queue tail and block entry assignment
// =============================================================================

module lv_ren_tq (
    clk,
    rst_n,
    lv_flush_all,
    lv_restore_be,
    lv_restore_ckpt,
    lv_restore_tail,
    lv_tq_head,
    lv_valid_r2,
    lv_blk_end_r2,
    lv_fire_r2,
    lv_ckpt_mask_r2,
    lv_tq_valid_r2,
    lv_tq_idx_r2,
    lv_tq_new_r2,
    lv_ckpt_tail_r2
);

  `include "lv_params.vh"

  localparam N = LV_DISP_N;
  localparam PTR_W = LV_TQ_IDX_W + 1;
  localparam SEL_W = $clog2(LV_DISP_N);

  input wire clk;
  input wire rst_n;

  // Flush and restore
  input wire lv_flush_all;
  input wire lv_restore_be;
  input wire lv_restore_ckpt;
  input wire [PTR_W-1:0] lv_restore_tail;

  // Head from the FTQ, with its wrap bit
  input wire [PTR_W-1:0] lv_tq_head;

  // Group in r2
  input wire [N-1:0] lv_valid_r2;
  input wire [N-1:0] lv_blk_end_r2;
  input wire lv_fire_r2;
  input wire [N-1:0] lv_ckpt_mask_r2;
  output reg [N-1:0] lv_tq_valid_r2;
  output reg [N*LV_TQ_IDX_W-1:0] lv_tq_idx_r2;
  output reg [N-1:0] lv_tq_new_r2;
  output reg [PTR_W-1:0] lv_ckpt_tail_r2;

  reg                       lv_start_q;
  reg                       lv_cur_valid_q;
  reg     [LV_TQ_IDX_W-1:0] lv_cur_idx_q;
  reg     [      PTR_W-1:0] lv_tail_q;

  reg                       lv_start_r2;
  reg                       lv_cur_valid_r2;
  reg     [LV_TQ_IDX_W-1:0] lv_cur_idx_r2;
  reg     [      PTR_W-1:0] lv_taken_r2;
  reg     [      PTR_W-1:0] lv_taken_ckpt_r2;
  reg     [      PTR_W-1:0] lv_tail_next;
  reg     [      PTR_W-1:0] lv_head_seen_q;
  reg     [          N-1:0] lv_fits_held_q;
  reg     [          N-1:0] lv_fits_moved_q;
  wire                      lv_head_moved_r2;
  reg     [      PTR_W-1:0] lv_starts_r2;
  wire    [          N-1:0] lv_fits_r2;

  integer                   slot;

  // Whether the queue has room for the k-th block start of the group, found a
  // cycle ahead from the next tail. The head from the FTQ either holds or
  // advances by one in a cycle, so both cases are kept and the head of this
  // cycle picks one, which keeps the subtract off the path into the FTQ.
  // After a back-end redirect the head is cleared, but no group reaches r2
  // in the next cycle, and the following cycle is exact again.
  function [N-1:0] fits;
    input [PTR_W-1:0] tail;
    input [PTR_W-1:0] head;
    reg [PTR_W-1:0] room;
    integer count;
    begin
      room = LV_TQ_N[PTR_W-1:0] - (tail - head);
      for (count = 0; count < N; count = count + 1) begin
        fits[count] = count[PTR_W-1:0] < room;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_seen_q  <= {PTR_W{1'b0}};
      lv_fits_held_q  <= {N{1'b1}};
      lv_fits_moved_q <= {N{1'b1}};
    end else begin
      lv_head_seen_q  <= lv_tq_head;
      lv_fits_held_q  <= fits(lv_tail_next, lv_tq_head);
      lv_fits_moved_q <= fits(lv_tail_next, lv_tq_head + 1'b1);
    end
  end

  assign lv_head_moved_r2 = (lv_tq_head != lv_head_seen_q);
  assign lv_fits_r2 = lv_head_moved_r2 ? lv_fits_moved_q : lv_fits_held_q;

  // Each block start takes the next entry while the queue has room, and the
  // other micro-ops of the block inherit it, across groups if need be. The
  // entry index depends only on the starts before it, so the head reaches
  // nothing but the room bits.
  always @* begin
    lv_start_r2      = lv_start_q;
    lv_cur_valid_r2  = lv_cur_valid_q;
    lv_cur_idx_r2    = lv_cur_idx_q;
    lv_starts_r2     = {PTR_W{1'b0}};
    lv_taken_r2      = {PTR_W{1'b0}};
    lv_taken_ckpt_r2 = {PTR_W{1'b0}};
    lv_tq_valid_r2   = {N{1'b0}};
    lv_tq_idx_r2     = {(N * LV_TQ_IDX_W) {1'b0}};
    lv_tq_new_r2     = {N{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      if (lv_valid_r2[slot]) begin
        if (lv_start_r2) begin
          lv_cur_valid_r2 = lv_fits_r2[lv_starts_r2[SEL_W-1:0]];
          lv_cur_idx_r2   = lv_tail_q[LV_TQ_IDX_W-1:0] + lv_starts_r2[LV_TQ_IDX_W-1:0];
          lv_starts_r2    = lv_starts_r2 + 1'b1;
          if (lv_cur_valid_r2) begin
            lv_tq_new_r2[slot] = 1'b1;
            lv_taken_r2 = lv_taken_r2 + 1'b1;
            if (lv_ckpt_mask_r2[slot]) begin
              lv_taken_ckpt_r2 = lv_taken_ckpt_r2 + 1'b1;
            end
          end
        end
        lv_tq_valid_r2[slot] = lv_cur_valid_r2;
        lv_tq_idx_r2[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W] = lv_cur_idx_r2;
        lv_start_r2 = lv_blk_end_r2[slot];
      end
    end
    lv_ckpt_tail_r2 = lv_tail_q + lv_taken_ckpt_r2;
  end

  // A flush always leaves the next micro-op at the start of a new block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_start_q     <= 1'b1;
      lv_cur_valid_q <= 1'b0;
      lv_cur_idx_q   <= {LV_TQ_IDX_W{1'b0}};
    end else if (lv_flush_all) begin
      lv_start_q     <= 1'b1;
      lv_cur_valid_q <= 1'b0;
    end else if (lv_fire_r2) begin
      lv_start_q     <= lv_start_r2;
      lv_cur_valid_q <= lv_cur_valid_r2;
      lv_cur_idx_q   <= lv_cur_idx_r2;
    end
  end

  always @(*) begin
    if (lv_restore_be) begin
      lv_tail_next = {PTR_W{1'b0}};
    end else if (lv_restore_ckpt) begin
      lv_tail_next = lv_restore_tail;
    end else if (lv_fire_r2) begin
      lv_tail_next = lv_tail_q + lv_taken_r2;
    end else begin
      lv_tail_next = lv_tail_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_tail_q <= {PTR_W{1'b0}};
    end else begin
      lv_tail_q <= lv_tail_next;
    end
  end

endmodule
