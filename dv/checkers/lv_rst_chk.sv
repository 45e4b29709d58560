// =============================================================================
// lv_rst_chk.sv : port traffic around a reset and the first cycle after it
// =============================================================================

`default_nettype none

module lv_rst_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lv_axi_arvalid,
    input logic       lv_axi_arready,
    input logic [2:0] lv_axi_arid,
    input logic       lv_axi_rvalid,
    input logic       lv_axi_rready,
    input logic [2:0] lv_axi_rid,
    input logic       lv_axi_rlast,
    input logic       lv_ptw_req_valid,
    input logic       lv_ptw_req_ready,
    input logic       lv_ptw_resp_valid,
    input logic       lv_dis_valid,
    input logic       lv_dis_ready,
    input logic       lv_rgn_valid,
    input logic       lv_rgn_ready,
    input logic [1:0] lv_res_valid,
    input logic [5:0] lv_ret_valid,
    input logic       lv_bred_valid,
    input logic       lv_csr_req_valid,
    input logic       lv_csr_req_ready,
    input logic       lv_csr_resp_valid
);

  // Traffic this many cycles before the reset still counts as in flight
  localparam int RECENT = 8;

  // =============================================================================
  // Traffic in flight
  // =============================================================================

  // The monitor keeps its state through the reset, so that the traffic at
  // the reset edge can be printed after it. It starts from cycle 0.
  int   lv_cycle_q;
  bit   lv_rst_q;
  bit   lv_first_q;
  int   lv_resets_q;
  bit   [7:0] lv_bursts_q;
  bit   lv_walk_q;
  int   lv_csr_fly_q;
  int   lv_since_dis_q;
  int   lv_since_res_q;
  int   lv_since_ret_q;
  bit   lv_bred_open_q;
  bit   lv_csr_offer_q;
  bit   lv_ar_offer_q;
  bit   lv_ptw_offer_q;

  wire lv_dis_fire = lv_dis_valid && lv_dis_ready && !lv_bred_valid && !(|lv_res_valid);

  always_ff @(posedge clk) begin
    lv_cycle_q <= lv_cycle_q + 1;
    lv_rst_q   <= rst_n;
    lv_first_q <= !rst_n;

    if (!rst_n) begin
      if (lv_rst_q && lv_cycle_q > 0) begin
        lv_resets_q <= lv_resets_q + 1;
        $display("RESET_TRAFFIC cycle=%0d dis=%0d axi=%0d ptw=%0d res=%0d ret=%0d bred=%0d csr=%0d",
                 lv_cycle_q, lv_since_dis_q <= RECENT, lv_bursts_q != '0 || lv_ar_offer_q,
                 lv_walk_q || lv_ptw_offer_q, lv_since_res_q <= RECENT,
                 lv_since_ret_q <= RECENT, lv_bred_open_q, lv_csr_fly_q > 0 || lv_csr_offer_q);
      end
      lv_bursts_q    <= '0;
      lv_walk_q      <= 1'b0;
      lv_csr_fly_q   <= 0;
      lv_since_dis_q <= RECENT + 1;
      lv_since_res_q <= RECENT + 1;
      lv_since_ret_q <= RECENT + 1;
      lv_bred_open_q <= 1'b0;
      lv_csr_offer_q <= 1'b0;
      lv_ar_offer_q  <= 1'b0;
      lv_ptw_offer_q <= 1'b0;
    end else begin
      if (lv_axi_rvalid && lv_axi_rready && lv_axi_rlast) lv_bursts_q[lv_axi_rid] <= 1'b0;
      if (lv_axi_arvalid && lv_axi_arready) lv_bursts_q[lv_axi_arid] <= 1'b1;
      if (lv_ptw_req_valid && lv_ptw_req_ready) lv_walk_q <= 1'b1;
      else if (lv_ptw_resp_valid) lv_walk_q <= 1'b0;
      lv_csr_fly_q   <= lv_csr_fly_q + int'(lv_csr_req_valid && lv_csr_req_ready) -
          int'(lv_csr_resp_valid);
      lv_since_dis_q <= lv_dis_valid ? 0 : lv_since_dis_q + 1;
      lv_since_res_q <= (lv_res_valid != '0) ? 0 : lv_since_res_q + 1;
      lv_since_ret_q <= (lv_ret_valid != '0) ? 0 : lv_since_ret_q + 1;
      lv_csr_offer_q <= lv_csr_req_valid;
      lv_ar_offer_q  <= lv_axi_arvalid;
      lv_ptw_offer_q <= lv_ptw_req_valid;

      // A redirect stays open until the first group after it transfers
      if (lv_bred_valid) lv_bred_open_q <= 1'b1;
      else if (lv_dis_fire) lv_bred_open_q <= 1'b0;

      if (lv_first_q && lv_resets_q > 0)
        $display("RESET_FIRST cycle=%0d bred=%0d csr_req=%0d csr_ready=%0d arready=%0d ptw_ready=%0d dis_ready=%0d rgn_ready=%0d",
                 lv_cycle_q, lv_bred_valid, lv_csr_req_valid, lv_csr_req_ready, lv_axi_arready,
                 lv_ptw_req_ready, lv_dis_ready, lv_rgn_ready);
    end
  end

  // =============================================================================
  // First cycle after reset
  // =============================================================================

  // The block offers nothing in the first cycle and refuses a register request
  a_first_block :
  assert property (@(posedge clk)
      rst_n && lv_first_q |-> !lv_dis_valid && !lv_rgn_valid && !lv_axi_arvalid &&
      !lv_ptw_req_valid && !lv_csr_req_ready && !lv_csr_resp_valid)
  else $error("block offers or accepts a transfer in the first cycle after reset");

  // Nothing is outstanding, so no partner may answer or resolve in it
  a_first_partner :
  assert property (@(posedge clk)
      rst_n && lv_first_q |-> !lv_axi_rvalid && !lv_ptw_resp_valid && lv_res_valid == '0 &&
      lv_ret_valid == '0)
  else $error("partner answers, resolves or retires in the first cycle after reset");

endmodule

bind lv_fe_top lv_rst_chk u_lv_rst_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_axi_arvalid   (lv_axi_arvalid),
    .lv_axi_arready   (lv_axi_arready),
    .lv_axi_arid      (lv_axi_arid),
    .lv_axi_rvalid    (lv_axi_rvalid),
    .lv_axi_rready    (lv_axi_rready),
    .lv_axi_rid       (lv_axi_rid),
    .lv_axi_rlast     (lv_axi_rlast),
    .lv_ptw_req_valid (lv_ptw_req_valid),
    .lv_ptw_req_ready (lv_ptw_req_ready),
    .lv_ptw_resp_valid(lv_ptw_resp_valid),
    .lv_dis_valid     (lv_dis_valid),
    .lv_dis_ready     (lv_dis_ready),
    .lv_rgn_valid     (lv_rgn_valid),
    .lv_rgn_ready     (lv_rgn_ready),
    .lv_res_valid     (lv_res_valid),
    .lv_ret_valid     (lv_ret_valid),
    .lv_bred_valid    (lv_bred_valid),
    .lv_csr_req_valid (lv_csr_req_valid),
    .lv_csr_req_ready (lv_csr_req_ready),
    .lv_csr_resp_valid(lv_csr_resp_valid)
);

`default_nettype wire
