// =============================================================================
// lv_trn_chk.sv : training delay after block retirement
// =============================================================================

`default_nettype none

module lv_trn_chk #(
    parameter int RET_N = 6,
    parameter int TQ_N  = 64,
    parameter int IDX_W = 6,
    parameter int LIMIT = 256
) (
    input logic               clk,
    input logic               rst_n,
    input logic               lv_flush_all,
    input logic               lv_bred_valid,
    input logic [  RET_N-1:0] lv_ret_valid,
    input logic [  RET_N-1:0] lv_ret_tq_valid,
    input logic [  RET_N-1:0] lv_ret_blk_end,
    input logic [RET_N*IDX_W-1:0] lv_ret_tq_idx,
    input logic               lv_load,
    input logic [  IDX_W-1:0] lv_head_idx,
    input logic [   TQ_N-1:0] lv_drop_q
);

  // The load into the output register offers the updates in the next cycle.
  // The cycle of a full flush and the three after it are not counted.
  longint unsigned lv_count_q;
  int              lv_quiet_q;
  bit              lv_wait_q   [TQ_N];
  longint unsigned lv_since_q  [TQ_N];
  longint unsigned lv_longest_q;
  int unsigned     lv_checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_count_q   <= 0;
      lv_quiet_q   <= 0;
      lv_longest_q <= 0;
      lv_checked_q <= 0;
      for (int i = 0; i < TQ_N; i++) lv_wait_q[i] <= 1'b0;
    end else begin
      longint unsigned count;

      if (lv_flush_all) lv_quiet_q <= 3;
      else if (lv_quiet_q > 0) lv_quiet_q <= lv_quiet_q - 1;
      count = (lv_flush_all || lv_quiet_q > 0) ? lv_count_q : lv_count_q + 1;
      lv_count_q <= count;

      // Entries the head passes, offered or released untrained
      if (lv_load && lv_wait_q[lv_head_idx]) begin
        if (!lv_drop_q[lv_head_idx]) begin
          lv_checked_q <= lv_checked_q + 1;
          if (count - lv_since_q[lv_head_idx] > lv_longest_q)
            lv_longest_q <= count - lv_since_q[lv_head_idx];
        end
        lv_wait_q[lv_head_idx] <= 1'b0;
      end

      for (int i = 0; i < TQ_N; i++) begin
        if (lv_wait_q[i] && !lv_drop_q[i] && count - lv_since_q[i] > LIMIT - 1)
          $error("training-queue entry %0d not offered %0d counted cycles after its retirement",
                 i, LIMIT);
      end

      for (int slot = 0; slot < RET_N; slot++) begin
        if (lv_ret_valid[slot] && lv_ret_tq_valid[slot] && lv_ret_blk_end[slot]) begin
          lv_wait_q[lv_ret_tq_idx[slot*IDX_W+:IDX_W]]  <= 1'b1;
          lv_since_q[lv_ret_tq_idx[slot*IDX_W+:IDX_W]] <= count;
        end
      end

      // A back-end redirect clears every entry
      if (lv_bred_valid) begin
        for (int i = 0; i < TQ_N; i++) lv_wait_q[i] <= 1'b0;
      end
    end
  end

  final $display("lv_trn_chk: %0d blocks offered, longest %0d counted cycles after retirement",
                 lv_checked_q, lv_longest_q);

endmodule

bind lv_ftq_tq lv_trn_chk u_lv_trn_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_flush_all   (lv_flush_all),
    .lv_bred_valid  (lv_bred_valid),
    .lv_ret_valid   (lv_ret_valid),
    .lv_ret_tq_valid(lv_ret_tq_valid),
    .lv_ret_blk_end (lv_ret_blk_end),
    .lv_ret_tq_idx  (lv_ret_tq_idx),
    .lv_load        (lv_load),
    .lv_head_idx    (lv_head_idx),
    .lv_drop_q      (lv_drop_q)
);

`default_nettype wire
