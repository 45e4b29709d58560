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
  wire    [      PTR_W-1:0] lv_used_r2;
  wire    [      PTR_W-1:0] lv_room_r2;
  reg     [      PTR_W-1:0] lv_starts_r2;

  integer                   slot;

  assign lv_used_r2 = lv_tail_q - lv_tq_head;
  assign lv_room_r2 = LV_TQ_N[PTR_W-1:0] - lv_used_r2;

  // Each block start takes the next entry while the queue has room, and the
  // other micro-ops of the block inherit it, across groups if need be. The
  // entry index depends only on the starts before it, so the head reaches
  // nothing but the room compare.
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
          lv_cur_valid_r2 = lv_starts_r2 < lv_room_r2;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_tail_q <= {PTR_W{1'b0}};
    end else if (lv_restore_be) begin
      lv_tail_q <= {PTR_W{1'b0}};
    end else if (lv_restore_ckpt) begin
      lv_tail_q <= lv_restore_tail;
    end else if (lv_fire_r2) begin
      lv_tail_q <= lv_tail_q + lv_taken_r2;
    end
  end

endmodule
