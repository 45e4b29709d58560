// =============================================================================
// lv_csr_chk.sv : control-register port handshake and responses
// =============================================================================

`default_nettype none

module lv_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_csr_req_valid,
    input logic        lv_csr_req_ready,
    input logic [11:0] lv_csr_req_addr,
    input logic        lv_csr_req_write,
    input logic        lv_csr_resp_valid,
    input logic [63:0] lv_csr_resp_rdata,
    input logic        lv_csr_resp_err,
    input logic        lv_csr_req_q
);

  localparam logic [11:0] CTL_END  = 12'h008;
  localparam logic [11:0] CNT_BASE = 12'h100;
  localparam logic [11:0] CNT_END  = 12'h121;

  // =============================================================================
  // Requests in flight
  // =============================================================================

  // Stage 1 and 2 of each accepted request, with its address decoded
  logic [1:0] lv_fly_q;
  logic [1:0] lv_fly_write_q;
  logic [1:0] lv_fly_mapped_q;
  logic [1:0] lv_since_q;
  int         lv_taken_q;

  wire lv_accept = lv_csr_req_valid && lv_csr_req_ready;
  wire lv_mapped = lv_csr_req_addr < CTL_END ||
      (lv_csr_req_addr >= CNT_BASE && lv_csr_req_addr < CNT_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fly_q        <= '0;
      lv_fly_write_q  <= '0;
      lv_fly_mapped_q <= '0;
      lv_since_q      <= '0;
      lv_taken_q      <= 0;
    end else begin
      lv_fly_q        <= {lv_fly_q[0], lv_accept};
      lv_fly_write_q  <= {lv_fly_write_q[0], lv_csr_req_write};
      lv_fly_mapped_q <= {lv_fly_mapped_q[0], lv_mapped};
      if (lv_since_q != 2'd3) lv_since_q <= lv_since_q + 2'd1;
      if (lv_accept) lv_taken_q <= lv_taken_q + 1;
    end
  end

  // =============================================================================
  // Handshake
  // =============================================================================

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !lv_csr_req_ready && !lv_csr_resp_valid)
  else $error("control-register port active in reset");

  // Refused in the first cycle after reset, accepted in every later one
  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_csr_req_ready == (lv_since_q != 2'd0))
  else $error("control-register ready %b, %0d cycles after reset", $sampled(lv_csr_req_ready), $sampled(lv_since_q));

  // The request stage holds exactly the transfers
  a_req_stage :
  assert property (@(posedge clk) disable iff (!rst_n) lv_csr_req_q == lv_fly_q[0])
  else $error("control-register request stage %b, transfer in the last cycle %b", $sampled(lv_csr_req_q),
              $sampled(lv_fly_q[0]));

  // =============================================================================
  // Responses
  // =============================================================================

  a_resp_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lv_csr_resp_valid == lv_fly_q[1])
  else $error("control-register response %b, request two cycles before %b", $sampled(lv_csr_resp_valid),
              $sampled(lv_fly_q[1]));

  a_resp_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_csr_resp_valid |-> lv_csr_resp_err == !lv_fly_mapped_q[1])
  else $error("control-register error %b for a mapped address %b", $sampled(lv_csr_resp_err),
              $sampled(lv_fly_mapped_q[1]));

  a_resp_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_csr_resp_valid && (lv_fly_write_q[1] || !lv_fly_mapped_q[1]) |-> lv_csr_resp_rdata == '0)
  else $error("control-register write or error returns data %h", $sampled(lv_csr_resp_rdata));

  final $display("lv_csr_chk: %0d requests", lv_taken_q);

endmodule

bind lv_csr lv_csr_chk u_lv_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_csr_req_valid (lv_csr_req_valid),
    .lv_csr_req_ready (lv_csr_req_ready),
    .lv_csr_req_addr  (lv_csr_req_addr),
    .lv_csr_req_write (lv_csr_req_write),
    .lv_csr_resp_valid(lv_csr_resp_valid),
    .lv_csr_resp_rdata(lv_csr_resp_rdata),
    .lv_csr_resp_err  (lv_csr_resp_err),
    .lv_csr_req_q     (lv_csr_req_q)
);

`default_nettype wire
