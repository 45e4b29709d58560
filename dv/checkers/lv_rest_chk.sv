// =============================================================================
// lv_rest_chk.sv : p0 straddle flag and rest register of the FTQ
// =============================================================================

`default_nettype none

module lv_rest_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_p0_straddle,
    input logic [ 4:0] lv_p0_end,
    input logic [ 4:0] lv_ft_end_p0,
    input logic        lv_rest_q,
    input logic        lv_rest_sel_q,
    input logic [ 5:0] lv_rest1_idx_q,
    input logic [63:0] lv_rest1_pc_q,
    input logic [ 5:0] lv_blk_idx_f0,
    input logic [63:0] lv_blk_next
);

  // Flag found from the L0 slots against the end
  a_p0_straddle :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_p0_straddle == (lv_p0_end == lv_ft_end_p0 + 5'd1))
  else
    $error(
        "p0 straddle flag %0b, end %0d, fall-through end %0d",
        $sampled(lv_p0_straddle),
        $sampled(lv_p0_end),
        $sampled(lv_ft_end_p0)
    );

  // Values of the cycle before
  logic        lv_rest_was_q;
  logic        lv_wait1_was_q;
  logic [ 5:0] lv_blk_idx_was_q;
  logic [63:0] lv_blk_next_was_q;
  logic [ 5:0] lv_rest1_idx_was_q;
  logic [63:0] lv_rest1_pc_was_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_rest_was_q  <= 1'b0;
      lv_wait1_was_q <= 1'b0;
    end else begin
      lv_rest_was_q  <= lv_rest_q;
      lv_wait1_was_q <= lv_rest_q && lv_rest_sel_q;
    end
  end

  always_ff @(posedge clk) begin
    lv_blk_idx_was_q   <= lv_blk_idx_f0;
    lv_blk_next_was_q  <= lv_blk_next;
    lv_rest1_idx_was_q <= lv_rest1_idx_q;
    lv_rest1_pc_was_q  <= lv_rest1_pc_q;
  end

  // A rest that starts waiting in register 1 is the block request of the
  // cycle before
  a_rest1_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lv_rest_q && lv_rest_sel_q && !lv_rest_was_q) |->
      ((lv_rest1_idx_q == lv_blk_idx_was_q) && (lv_rest1_pc_q == lv_blk_next_was_q)))
  else
    $error(
        "FTQ rest register 1 holds index %0d at %h, the block request was index %0d at %h",
        $sampled(lv_rest1_idx_q),
        $sampled(lv_rest1_pc_q),
        $sampled(lv_blk_idx_was_q),
        $sampled(lv_blk_next_was_q)
    );

  // Register 1 keeps its rest while it waits
  a_rest1_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lv_rest_q && lv_rest_sel_q && lv_wait1_was_q) |->
      ((lv_rest1_idx_q == lv_rest1_idx_was_q) && (lv_rest1_pc_q == lv_rest1_pc_was_q)))
  else
    $error(
        "FTQ rest register 1 changed to index %0d at %h while its rest waited",
        $sampled(lv_rest1_idx_q),
        $sampled(lv_rest1_pc_q)
    );

endmodule

bind lv_ftq_core lv_rest_chk u_lv_rest_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lv_p0_straddle(u_front.u_pred.lv_p0_straddle),
    .lv_p0_end     (u_front.u_pred.lv_p0_end),
    .lv_ft_end_p0  (u_front.u_pred.lv_ft_end_p0),
    .lv_rest_q     (u_store.u_tail.lv_rest_q),
    .lv_rest_sel_q (u_store.u_tail.lv_rest_sel_q),
    .lv_rest1_idx_q(u_store.u_tail.lv_rest1_idx_q),
    .lv_rest1_pc_q (u_store.u_tail.lv_rest1_pc_q),
    .lv_blk_idx_f0 (u_store.u_tail.lv_blk_idx_f0),
    .lv_blk_next   (u_store.u_tail.lv_blk_next)
);
