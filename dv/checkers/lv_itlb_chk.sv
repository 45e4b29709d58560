// =============================================================================
// lv_itlb_chk.sv : ITLB walk handshake and walk tracking
// =============================================================================

`default_nettype none

module lv_itlb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_lk_walk_f0,
    input logic [63:0] lv_lk_vaddr_f0,
    input logic        lv_walk_busy_q,
    input logic        lv_ptw_req_valid,
    input logic        lv_ptw_req_ready,
    input logic [63:0] lv_ptw_req_vaddr,
    input logic [63:0] lv_ptw_req_satp,
    input logic [ 1:0] lv_ptw_req_priv,
    input logic        lv_ptw_resp_valid
);

  // =============================================================================
  // Walk state
  // =============================================================================

  // Requests accepted and responses taken since reset
  logic            lv_owed_q;
  logic            lv_started_q;
  logic [63:0]     lv_started_vaddr_q;
  longint unsigned lv_walks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_owed_q          <= 1'b0;
      lv_started_q       <= 1'b0;
      lv_started_vaddr_q <= '0;
      lv_walks_q         <= 0;
    end else begin
      if (lv_ptw_req_valid && lv_ptw_req_ready) begin
        lv_owed_q  <= 1'b1;
        lv_walks_q <= lv_walks_q + 1;
      end else if (lv_ptw_resp_valid) begin
        lv_owed_q <= 1'b0;
      end
      lv_started_q       <= lv_lk_walk_f0;
      lv_started_vaddr_q <= lv_lk_vaddr_f0;
    end
  end

  // =============================================================================
  // Request
  // =============================================================================

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_ptw_req_valid && !lv_ptw_req_ready |=>
      lv_ptw_req_valid && $stable({lv_ptw_req_vaddr, lv_ptw_req_satp, lv_ptw_req_priv}))
  else $error("walk request withdrawn or changed before ready");

  a_req_one :
  assert property (@(posedge clk) disable iff (!rst_n) lv_ptw_req_valid |-> !lv_owed_q)
  else $error("walk request while the walker owes a response");

  // A missed lookup requests its walk in the next cycle
  a_req_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_started_q |-> lv_ptw_req_valid && lv_ptw_req_vaddr == lv_started_vaddr_q)
  else $error("walk for %h not requested in the cycle after its miss", $sampled(lv_started_vaddr_q));

  // =============================================================================
  // Tracking
  // =============================================================================

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lv_lk_walk_f0 |-> !lv_walk_busy_q)
  else $error("walk started while another is outstanding");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_walk_busy_q == (lv_ptw_req_valid || lv_owed_q))
  else $error("walk busy %b, request %b, response owed %b", $sampled(lv_walk_busy_q), $sampled(lv_ptw_req_valid),
              $sampled(lv_owed_q));

  a_resp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) lv_ptw_resp_valid |-> lv_owed_q)
  else $error("walk response without an accepted request");

  final $display("lv_itlb_chk: %0d walks", lv_walks_q);

endmodule

bind lv_itlb lv_itlb_chk u_lv_itlb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_lk_walk_f0    (lv_lk_walk_f0),
    .lv_lk_vaddr_f0   (lv_lk_vaddr_f0),
    .lv_walk_busy_q   (lv_walk_busy_q),
    .lv_ptw_req_valid (lv_ptw_req_valid),
    .lv_ptw_req_ready (lv_ptw_req_ready),
    .lv_ptw_req_vaddr (lv_ptw_req_vaddr),
    .lv_ptw_req_satp  (lv_ptw_req_satp),
    .lv_ptw_req_priv  (lv_ptw_req_priv),
    .lv_ptw_resp_valid(lv_ptw_resp_valid)
);

`default_nettype wire
