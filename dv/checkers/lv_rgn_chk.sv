// =============================================================================
// lv_rgn_chk.sv : guard-tag pool and region-status port checks
// =============================================================================

`default_nettype none

module lv_rgn_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_flush_all,
    input logic        lv_rgn_valid,
    input logic        lv_rgn_ready,
    input logic [ 3:0] lv_rgn_gtag,
    input logic        lv_rgn_diverged,
    input logic [ 4:0] lv_head_q,
    input logic [ 4:0] lv_tail_q,
    input logic [ 4:0] lv_stat_q,
    input logic [15:0] lv_tag_ended,
    input logic [15:0] lv_tag_disp
);

  logic [4:0] lv_held;
  logic [4:0] lv_reported;

  assign lv_held     = lv_tail_q - lv_head_q;
  assign lv_reported = lv_stat_q - lv_head_q;

  // Pool pointers
  a_pool_size :
  assert property (@(posedge clk) disable iff (!rst_n) lv_held <= 5'd16)
  else $error("guard-tag pool holds more than 16 tags");

  a_stat_order :
  assert property (@(posedge clk) disable iff (!rst_n) lv_reported <= lv_held)
  else $error("status pointer outside the held tags");

  // Status port
  a_stat_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_rgn_valid |-> lv_tag_ended[lv_rgn_gtag] && lv_tag_disp[lv_rgn_gtag])
  else $error("status offered before its region ended or its guard transferred");

  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_rgn_valid && !lv_rgn_ready && !lv_flush_all |=>
      lv_rgn_valid && $stable(lv_rgn_gtag) && $stable(lv_rgn_diverged))
  else $error("status changed or withdrawn before its transfer");

  a_stat_reset :
  assert property (@(posedge clk) !rst_n |-> !lv_rgn_valid)
  else $error("status offered in reset");

endmodule

bind lv_dec_tag lv_rgn_chk u_lv_rgn_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_flush_all   (lv_flush_all),
    .lv_rgn_valid   (lv_rgn_valid),
    .lv_rgn_ready   (lv_rgn_ready),
    .lv_rgn_gtag    (lv_rgn_gtag),
    .lv_rgn_diverged(lv_rgn_diverged),
    .lv_head_q      (lv_head_q),
    .lv_tail_q      (lv_tail_q),
    .lv_stat_q      (lv_stat_q),
    .lv_tag_ended   (lv_tag_ended),
    .lv_tag_disp    (lv_tag_disp)
);

`default_nettype wire
