// =============================================================================
// lv_rec_chk.sv : fetch records against partial flushes
// =============================================================================

`default_nettype none

module lv_rec_chk #(
    parameter string NAME = "record"
) (
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] lv_flush_mask,
    input logic        lv_rec_valid,
    input logic [ 5:0] lv_rec_idx
);

  // Mask of the cycle before, by index
  logic [63:0] lv_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_mask_q <= '0;
    end else begin
      lv_mask_q <= {16'd0, lv_flush_mask};
    end
  end

  // An index that a flush dropped is allocated again to another block, so a
  // record that still names it one cycle later is stale
  a_rec_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_rec_valid |-> !lv_mask_q[lv_rec_idx])
  else
    $error(
        "%s names FTQ index %0d, dropped by the flush of the cycle before",
        NAME,
        $sampled(lv_rec_idx)
    );

endmodule

bind lv_ftq_core lv_rec_chk #(
    .NAME("FTQ last fetch")
) u_lv_rec_chk_last (
    .clk          (clk),
    .rst_n        (rst_n),
    .lv_flush_mask(lv_flush_mask),
    .lv_rec_valid (u_store.u_tail.lv_last_valid_q),
    .lv_rec_idx   (u_store.u_tail.lv_last_idx_q)
);

bind lv_ftq_core lv_rec_chk #(
    .NAME("FTQ waiting rest")
) u_lv_rec_chk_rest (
    .clk          (clk),
    .rst_n        (rst_n),
    .lv_flush_mask(lv_flush_mask),
    .lv_rec_valid (u_store.u_tail.lv_rest_q),
    .lv_rec_idx   (u_store.u_tail.lv_rest_idx)
);

bind lv_align lv_rec_chk #(
    .NAME("aligner block before")
) u_lv_rec_chk_prev (
    .clk          (clk),
    .rst_n        (rst_n),
    .lv_flush_mask(lv_flush_mask),
    .lv_rec_valid (lv_prev_valid_q),
    .lv_rec_idx   (lv_prev_idx_q)
);

`default_nettype wire
