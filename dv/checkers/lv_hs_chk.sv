// =============================================================================
// lv_hs_chk.sv : payload and withdrawal of an offer with a ready
// =============================================================================

`default_nettype none

module lv_hs_chk #(
    parameter string NAME  = "offer",
    parameter int    WIDTH = 8,
    parameter int    HOLD  = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lv_flush,
    input logic             lv_valid,
    input logic             lv_ready,
    input logic [WIDTH-1:0] lv_payload
);

  // An offer seen and not taken, with its payload. An offer may fall without
  // a transfer only in the cycle of a flush and the HOLD - 1 cycles after it.
  logic             lv_owed_q;
  logic [WIDTH-1:0] lv_owed_payload_q;
  int               lv_since_flush_q;
  int               lv_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_owed_q         <= 1'b0;
      lv_owed_payload_q <= '0;
      lv_since_flush_q  <= HOLD;
      lv_taken_q        <= 0;
    end else begin
      if (lv_valid && lv_ready) begin
        lv_owed_q  <= 1'b0;
        lv_taken_q <= lv_taken_q + 1;
      end else if (lv_valid) begin
        lv_owed_q         <= 1'b1;
        lv_owed_payload_q <= lv_payload;
      end
      if (lv_flush) lv_since_flush_q <= 1;
      else if (lv_since_flush_q < HOLD) lv_since_flush_q <= lv_since_flush_q + 1;
    end
  end

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_owed_q && lv_valid |-> lv_payload == lv_owed_payload_q)
  else $error("%s: payload changed before its transfer", NAME);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_owed_q && !lv_valid |-> lv_flush || lv_since_flush_q < HOLD)
  else $error("%s: withdrawn without a transfer outside a flush", NAME);

  final $display("lv_hs_chk %s: %0d transfers", NAME, lv_taken_q);

endmodule

// The FTQ holds its updates low in the cycle of a full flush and the next one
bind lv_ftq_tq lv_hs_chk #(
    .NAME ("BTB update"),
    .WIDTH(LV_VA_W + SLOTS_W + TGTS_W + LV_BTB_META_W)
) u_lv_btb_hs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lv_flush  (lv_flush_all),
    .lv_valid  (lv_btb_upd_valid),
    .lv_ready  (lv_btb_upd_ready),
    .lv_payload({lv_btb_upd_pc, lv_btb_upd_slot, lv_btb_upd_target, lv_btb_upd_meta})
);

bind lv_ftq_tq lv_hs_chk #(
    .NAME ("direction update"),
    .WIDTH(LV_VA_W + LV_BPD_META_W + 2 * LV_FB_SLOTS + 1)
) u_lv_bpd_hs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lv_flush  (lv_flush_all),
    .lv_valid  (lv_bpd_upd_valid),
    .lv_ready  (lv_bpd_upd_ready),
    .lv_payload({lv_bpd_upd_pc, lv_bpd_upd_meta, lv_bpd_upd_cond, lv_bpd_upd_taken, lv_bpd_upd_lost})
);

`default_nettype wire
