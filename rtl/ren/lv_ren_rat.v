// =============================================================================
// lv_ren_rat.v : speculative and retirement map of one class
// =============================================================================

module lv_ren_rat #(
    parameter FIXED_ZERO = 0
) (
    clk,
    rst_n,
    lv_map,
    lv_wr_valid_r2,
    lv_wr_lreg_r2,
    lv_wr_preg_r2,
    lv_ckpt_mask_r2,
    lv_ckpt_map_r2,
    lv_ret_wr_valid,
    lv_ret_wr_lreg,
    lv_ret_wr_preg,
    lv_restore_be,
    lv_restore_ckpt,
    lv_restore_map
);

  `include "lv_params.vh"

  localparam N = LV_DISP_N;
  localparam LREG_N = 32;
  localparam MAP_W = LREG_N * LV_PREG_W;

  input wire clk;
  input wire rst_n;

  // Speculative map, read in r1
  output wire [MAP_W-1:0] lv_map;

  // Group write in r2
  input wire [N-1:0] lv_wr_valid_r2;
  input wire [N*LV_LREG_W-1:0] lv_wr_lreg_r2;
  input wire [N*LV_PREG_W-1:0] lv_wr_preg_r2;
  input wire [N-1:0] lv_ckpt_mask_r2;
  output reg [MAP_W-1:0] lv_ckpt_map_r2;

  // Retirement
  input wire [N-1:0] lv_ret_wr_valid;
  input wire [N*LV_LREG_W-1:0] lv_ret_wr_lreg;
  input wire [N*LV_PREG_W-1:0] lv_ret_wr_preg;

  // Restore
  input wire lv_restore_be;
  input wire lv_restore_ckpt;
  input wire [MAP_W-1:0] lv_restore_map;

  reg [MAP_W-1:0] lv_map_q;
  reg [MAP_W-1:0] lv_map_next;
  reg [MAP_W-1:0] lv_ret_map_q;
  reg [MAP_W-1:0] lv_ret_map_next;

  integer lreg;
  integer slot;

  // Group write, and the same write cut after the checkpointed slot
  always @* begin
    lv_map_next    = lv_map_q;
    lv_ckpt_map_r2 = lv_map_q;
    for (slot = 0; slot < N; slot = slot + 1) begin
      for (lreg = 0; lreg < LREG_N; lreg = lreg + 1) begin
        if (lv_wr_valid_r2[slot] && (lv_wr_lreg_r2[slot*LV_LREG_W+:LV_LREG_W] == lreg[LV_LREG_W-1:0]) &&
            !(FIXED_ZERO && lreg == 0)) begin
          lv_map_next[lreg*LV_PREG_W+:LV_PREG_W] = lv_wr_preg_r2[slot*LV_PREG_W+:LV_PREG_W];
          if (lv_ckpt_mask_r2[slot]) begin
            lv_ckpt_map_r2[lreg*LV_PREG_W+:LV_PREG_W] = lv_wr_preg_r2[slot*LV_PREG_W+:LV_PREG_W];
          end
        end
      end
    end

    // The registered retirement map is copied, which keeps the retirement port
    // off this path. Nothing is in flight to retire in the cycle after a
    // back-end redirect.
    if (lv_restore_be) begin
      lv_map_next = lv_ret_map_q;
    end else if (lv_restore_ckpt) begin
      lv_map_next = lv_restore_map;
    end
    if (FIXED_ZERO) begin
      lv_map_next[0+:LV_PREG_W] = {LV_PREG_W{1'b0}};
    end
  end

  // Retirement write, the youngest slot wins
  always @* begin
    lv_ret_map_next = lv_ret_map_q;
    for (slot = 0; slot < N; slot = slot + 1) begin
      for (lreg = 0; lreg < LREG_N; lreg = lreg + 1) begin
        if (lv_ret_wr_valid[slot] && (lv_ret_wr_lreg[slot*LV_LREG_W+:LV_LREG_W] == lreg[LV_LREG_W-1:0]) &&
            !(FIXED_ZERO && lreg == 0)) begin
          lv_ret_map_next[lreg*LV_PREG_W+:LV_PREG_W] = lv_ret_wr_preg[slot*LV_PREG_W+:LV_PREG_W];
        end
      end
    end
  end

  // Reset map, logical i on physical i
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lreg = 0; lreg < LREG_N; lreg = lreg + 1) begin
        lv_map_q[lreg*LV_PREG_W+:LV_PREG_W]     <= lreg[LV_PREG_W-1:0];
        lv_ret_map_q[lreg*LV_PREG_W+:LV_PREG_W] <= lreg[LV_PREG_W-1:0];
      end
    end else begin
      lv_map_q     <= lv_map_next;
      lv_ret_map_q <= lv_ret_map_next;
    end
  end

  assign lv_map = lv_map_q;

endmodule
