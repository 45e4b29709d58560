// =============================================================================
// lv_crit_chk.sv : learner hand-off checks of the critical table
// =============================================================================

`default_nettype none

module lv_crit_chk #(
    parameter CRIT_N = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_crit_cand_valid,
    input logic [63:0] lv_crit_cand_pc,
    input logic        lv_conv_cand_ready,
    input logic        lv_conv_done_valid,
    input logic [63:0] lv_conv_done_pc,
    input logic        lv_crit_hold_valid_q,
    input logic        lv_crit_hold_sent_q,
    input logic [63:0] lv_crit_hold_pc_q
);

  initial
    a_crit_size :
    assert (CRIT_N >= 32 && CRIT_N <= 256 && (CRIT_N & (CRIT_N - 1)) == 0)
    else $error("CRIT_N %0d is not a power of two from 32 to 256", CRIT_N);

  // An offer holds its PC until the learner takes it
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_crit_cand_valid && !lv_conv_cand_ready |=> lv_crit_cand_valid && $stable(lv_crit_cand_pc))
  else $error("critical-table offer withdrawn or changed before the learner took it");

  // The learner finishes only the candidate it took
  a_done_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_conv_done_valid |-> lv_crit_hold_valid_q && lv_crit_hold_sent_q)
  else $error("learner done without a candidate taken from the critical table");

  a_done_pc :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_conv_done_valid |-> lv_conv_done_pc == lv_crit_hold_pc_q)
  else $error("learner done for PC %h, the held candidate is %h", lv_conv_done_pc, lv_crit_hold_pc_q);

endmodule

bind lv_crit lv_crit_chk #(
    .CRIT_N(CRIT_N)
) u_lv_crit_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lv_crit_cand_valid   (lv_crit_cand_valid),
    .lv_crit_cand_pc      (lv_crit_cand_pc),
    .lv_conv_cand_ready   (lv_conv_cand_ready),
    .lv_conv_done_valid   (lv_conv_done_valid),
    .lv_conv_done_pc      (lv_conv_done_pc),
    .lv_crit_hold_valid_q (lv_crit_hold_valid_q),
    .lv_crit_hold_sent_q  (lv_crit_hold_sent_q),
    .lv_crit_hold_pc_q    (lv_crit_hold_pc_q)
);

`default_nettype wire
