// =============================================================================
// lv_tq_chk.sv : training-queue order from retirement to the head
// =============================================================================

`default_nettype none

module lv_tq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_bred_valid,
    input logic [ 5:0] lv_ret_valid,
    input logic [ 5:0] lv_ret_tq_valid,
    input logic [35:0] lv_ret_tq_idx,
    input logic [ 5:0] lv_ret_blk_end,
    input logic        lv_load,
    input logic [ 6:0] lv_head_q
);

  localparam int TQ_N  = 64;
  localparam int RET_N = 6;

  // =============================================================================
  // Retired and loaded entries
  // =============================================================================

  // Blocks end at retirement in training-queue order, and the head loads them
  // in the same order
  logic [6:0] lv_done_ptr_q;
  logic [6:0] lv_head_ptr_q;
  logic [5:0] lv_bad_idx;
  logic [5:0] lv_want_idx;
  logic       lv_in_order;
  int         lv_ended;
  int         lv_peak_q;

  always_comb begin
    logic [6:0] next;
    next        = lv_done_ptr_q;
    lv_in_order = 1'b1;
    lv_ended    = 0;
    lv_bad_idx  = '0;
    lv_want_idx = '0;
    for (int slot = 0; slot < RET_N; slot++)
      if (lv_ret_valid[slot] && lv_ret_tq_valid[slot] && lv_ret_blk_end[slot]) begin
        if (lv_ret_tq_idx[slot*6+:6] != next[5:0] && lv_in_order) begin
          lv_in_order = 1'b0;
          lv_bad_idx  = lv_ret_tq_idx[slot*6+:6];
          lv_want_idx = next[5:0];
        end
        next = next + 7'd1;
        lv_ended++;
      end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_done_ptr_q <= '0;
      lv_head_ptr_q <= '0;
      lv_peak_q     <= 0;
    end else if (lv_bred_valid) begin
      lv_done_ptr_q <= '0;
      lv_head_ptr_q <= '0;
    end else begin
      lv_done_ptr_q <= lv_done_ptr_q + 7'(lv_ended);
      lv_head_ptr_q <= lv_head_ptr_q + 7'(lv_load);
      if (int'(7'(lv_done_ptr_q - lv_head_ptr_q)) > lv_peak_q)
        lv_peak_q <= int'(7'(lv_done_ptr_q - lv_head_ptr_q));
    end
  end

  // =============================================================================
  // Properties
  // =============================================================================

  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_bred_valid |-> lv_in_order)
  else $error("training queue: entry %0d retired its block end, entry %0d is next", $sampled(lv_bad_idx),
              $sampled(lv_want_idx));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(lv_done_ptr_q - lv_head_ptr_q) <= TQ_N)
  else $error("training queue: %0d retired entries wait for the head", $sampled(7'(lv_done_ptr_q - lv_head_ptr_q)));

  a_load_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_load |-> lv_done_ptr_q != lv_head_ptr_q)
  else $error("training queue: head entry %0d loaded before its block retired", $sampled(lv_head_q[5:0]));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) lv_head_q == lv_head_ptr_q)
  else $error("training queue: head %0d after %0d loads", $sampled(lv_head_q), $sampled(lv_head_ptr_q));

  final $display("lv_tq_chk: at most %0d retired entries waiting", lv_peak_q);

endmodule

bind lv_ftq_tq lv_tq_chk u_lv_tq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_bred_valid  (lv_bred_valid),
    .lv_ret_valid   (lv_ret_valid),
    .lv_ret_tq_valid(lv_ret_tq_valid),
    .lv_ret_tq_idx  (lv_ret_tq_idx),
    .lv_ret_blk_end (lv_ret_blk_end),
    .lv_load        (lv_load),
    .lv_head_q      (lv_head_q)
);

`default_nettype wire
