// =============================================================================
// lv_btb_chk.sv : main BTB training handshake and write queue
// =============================================================================

`default_nettype none

module lv_btb_chk #(
    parameter int WQ_W = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic            lv_bp_valid_p0,
    input logic            lv_btb_steal_p0,
    input logic            lv_btb_upd_valid,
    input logic            lv_btb_upd_ready,
    input logic [   63:0]  lv_btb_upd_pc,
    input logic [   17:0]  lv_btb_upd_slot,
    input logic [  127:0]  lv_btb_upd_target,
    input logic [    7:0]  lv_btb_upd_meta,
    input logic            lv_wq_push,
    input logic [WQ_W-1:0] lv_wq_push_data,
    input logic            lv_wq_pop,
    input logic [WQ_W-1:0] lv_wq_pop_data,
    input logic [    1:0]  lv_wq_valid_q
);

  localparam int WQ_N = 2;

  wire [217:0] lv_upd_payload = {lv_btb_upd_pc, lv_btb_upd_slot, lv_btb_upd_target, lv_btb_upd_meta};

  // =============================================================================
  // Pending offer
  // =============================================================================

  logic         lv_owed_q;
  logic [217:0] lv_owed_payload_q;
  logic         lv_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_owed_q         <= 1'b0;
      lv_owed_payload_q <= '0;
      lv_run_q          <= 1'b0;
    end else begin
      lv_run_q <= 1'b1;
      if (lv_btb_upd_valid && lv_btb_upd_ready) begin
        lv_owed_q <= 1'b0;
      end else if (lv_btb_upd_valid) begin
        lv_owed_q         <= 1'b1;
        lv_owed_payload_q <= lv_upd_payload;
      end
    end
  end

  // =============================================================================
  // Handshake
  // =============================================================================

  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_run_q |-> !lv_btb_upd_ready)
  else $error("BTB update ready in the first cycle after reset");

  a_upd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_owed_q && lv_btb_upd_valid |-> lv_upd_payload == lv_owed_payload_q)
  else $error("BTB update for PC %h changed before its transfer", $sampled(lv_owed_payload_q[217:154]));

  // A full queue takes p0, so its head is written at once
  a_steal_full :
  assert property (@(posedge clk) disable iff (!rst_n) lv_btb_steal_p0 == (&lv_wq_valid_q))
  else $error("BTB steal %b with queue valids %b", $sampled(lv_btb_steal_p0), $sampled(lv_wq_valid_q));

  a_steal_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lv_btb_steal_p0 |-> !lv_bp_valid_p0)
  else $error("BTB lookup in a cycle that the training write takes");

  // =============================================================================
  // Write queue
  // =============================================================================

  lv_fifo_chk #(
      .NAME     ("BTB write queue"),
      .DEPTH    (WQ_N),
      .WIDTH    (WQ_W),
      .CNT_W    (2),
      .FULL_WAIT(0)
  ) u_wq (
      .clk         (clk),
      .rst_n       (rst_n),
      .lv_clear    (1'b0),
      .lv_push     (lv_wq_push),
      .lv_push_data(lv_wq_push_data),
      .lv_pop      (lv_wq_pop),
      .lv_pop_data (lv_wq_pop_data),
      .lv_count    (2'(lv_wq_valid_q[0]) + 2'(lv_wq_valid_q[1])),
      .lv_full     (&lv_wq_valid_q)
  );

endmodule

// Set, entry, way, live and hit bits of each queued update
bind lv_btb_main lv_btb_chk #(
    .WQ_W(LV_BTB_IDX_W + ENT_W + WAY_W + 2)
) u_lv_btb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_bp_valid_p0   (lv_bp_valid_p0),
    .lv_btb_steal_p0  (lv_btb_steal_p0),
    .lv_btb_upd_valid (lv_btb_upd_valid),
    .lv_btb_upd_ready (lv_btb_upd_ready),
    .lv_btb_upd_pc    (lv_btb_upd_pc),
    .lv_btb_upd_slot  (lv_btb_upd_slot),
    .lv_btb_upd_target(lv_btb_upd_target),
    .lv_btb_upd_meta  (lv_btb_upd_meta),
    .lv_wq_push       (lv_wq_push),
    .lv_wq_push_data  ({
        lv_btb_upd_pc[LV_BTB_IDX_W:1] ^ lv_btb_upd_pc[SET_HI:LV_BTB_IDX_W+1],
        lv_upd_entry,
        lv_btb_upd_meta[META_WAY_LO+:WAY_W],
        lv_upd_live,
        lv_btb_upd_meta[META_HIT]
    }),
    .lv_wq_pop        (lv_wq_pop_p0),
    .lv_wq_pop_data   ({
        lv_wr_set,
        lv_wr_entry,
        lv_wq_way_q[lv_wq_head_q],
        lv_wq_live_q[lv_wq_head_q],
        lv_wq_hit_q[lv_wq_head_q]
    }),
    .lv_wq_valid_q    (lv_wq_valid_q)
);

`default_nettype wire
