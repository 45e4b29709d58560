// =============================================================================
// lv_report_chk.sv : registered predecode report against the f2 block
// =============================================================================

`default_nettype none

module lv_report_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_flush_all,
    input logic        lv_check_f2,
    input logic        lv_pd_valid_f2,
    input logic [ 5:0] lv_pd_idx_f2,
    input logic [15:0] lv_wr_valid_f2,
    input logic [ 5:0] lv_idx_f2,
    input logic        lv_fix_now,
    input logic        lv_live_p2,
    input logic [ 5:0] lv_idx_p2,
    input logic        lv_report_q,
    input logic        lv_drop_q,
    input logic [63:0] lv_pd_target_f2,
    input logic        lv_pend_valid_f2,
    input logic [63:0] lv_pend_next_f2
);

  logic lv_check_q;
  logic [5:0] lv_check_idx_q;
  logic lv_sent_q;
  logic [5:0] lv_sent_idx_q;
  logic [63:0] lv_sent_target_q;
  longint unsigned lv_sent_n;
  longint unsigned lv_withdrawn_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_check_q <= 1'b0;
      lv_sent_q  <= 1'b0;
    end else begin
      lv_check_q <= lv_check_f2;
      lv_sent_q  <= lv_pd_valid_f2 && !lv_flush_all;
    end
  end

  always_ff @(posedge clk) begin
    lv_check_idx_q   <= lv_idx_f2;
    lv_sent_idx_q    <= lv_pd_idx_f2;
    lv_sent_target_q <= lv_pd_target_f2;
  end

  // Reports taken by the FTQ, and reports on the block before the checked
  // one, a joined or cut straddler, dropped because the FTQ withdrew the
  // checked block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_sent_n      <= 0;
      lv_withdrawn_n <= 0;
    end else begin
      if (lv_pd_valid_f2 && !lv_flush_all) lv_sent_n <= lv_sent_n + 1;
      if (lv_report_q && lv_drop_q && !lv_flush_all && (lv_pd_idx_f2 != lv_check_idx_q))
        lv_withdrawn_n <= lv_withdrawn_n + 1;
    end
  end

  // Nothing younger reaches the buffer before the FTQ flushes
  a_report_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) lv_check_q |-> lv_wr_valid_f2 == 16'd0)
  else $error("aligner writes in the cycle after a predecode check failed");

  a_report_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_sent_q && (lv_wr_valid_f2 != 16'd0) |-> lv_idx_f2 == lv_sent_idx_q)
  else $error("aligner writes FTQ index %0d after another redirect", $sampled(lv_idx_f2));

  // The report is one cycle late, so its block has left p2
  a_report_past_p2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_pd_valid_f2 |-> !(lv_live_p2 && (lv_idx_p2 == lv_pd_idx_f2)))
  else $error("predecode report names FTQ index %0d in its p2 cycle", $sampled(lv_pd_idx_f2));

  // A report that reaches the FTQ wins over a p2 change of its block
  a_report_no_fix :
  assert property (@(posedge clk) disable iff (!rst_n) lv_pd_valid_f2 |-> !lv_fix_now)
  else $error("aligner applies a p2 change beside a predecode report");

  // Fetch restarts at the report's target, so a straddler that the aligner
  // still holds after the redirect must wait for its rest there
  a_report_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_sent_q && lv_pend_valid_f2 |-> lv_pend_next_f2 == lv_sent_target_q)
  else
    $error(
        "held straddler waits at %h after a redirect to %h",
        $sampled(
            lv_pend_next_f2
        ),
        $sampled(
            lv_sent_target_q
        )
    );

  final
    $display(
        "lv_report_chk: %0d predecode reports taken, %0d straddler reports withdrawn",
        lv_sent_n,
        lv_withdrawn_n
    );

endmodule

bind lv_fe_top lv_report_chk u_lv_report_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lv_flush_all    (lv_flush_all),
    .lv_check_f2     (u_align.lv_report_valid_f2),
    .lv_pd_valid_f2  (lv_pd_valid_f2),
    .lv_pd_idx_f2    (lv_pd_idx_f2),
    .lv_wr_valid_f2  (u_align.lv_wr_valid_f2),
    .lv_idx_f2       (u_align.lv_idx_f2),
    .lv_fix_now      (u_align.lv_fix_now),
    .lv_live_p2      (u_ftq.u_core.u_front.u_pred.lv_live_p2),
    .lv_idx_p2       (u_ftq.u_core.u_front.u_pred.lv_idx_p2),
    .lv_report_q     (u_align.lv_report_q),
    .lv_drop_q       (u_align.lv_drop_q),
    .lv_pd_target_f2 (lv_pd_target_f2),
    .lv_pend_valid_f2(u_align.lv_pend_valid_f2),
    .lv_pend_next_f2 (u_align.lv_pend_next_f2)
);

// A report never names an index that a flush dropped in the check cycle
bind lv_align lv_rec_chk #(
    .NAME("aligner predecode report")
) u_lv_rec_chk_report (
    .clk          (clk),
    .rst_n        (rst_n),
    .lv_flush_mask(lv_flush_mask),
    .lv_rec_valid (lv_pd_valid_f2),
    .lv_rec_idx   (lv_pd_idx_f2)
);

`default_nettype wire
