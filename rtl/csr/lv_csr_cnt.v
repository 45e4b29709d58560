// =============================================================================
// lv_csr_cnt.v : 64-bit event counter with a split carry
// =============================================================================

module lv_csr_cnt (
    clk,
    rst_n,
    lv_cnt_inc,
    lv_cnt_wr,
    lv_cnt_wdata,
    lv_cnt_lo_q,
    lv_cnt_hi_q,
    lv_cnt_cy_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_csr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = LV_CSR_DATA_W / 2;

  input wire clk;
  input wire rst_n;
  input wire [LV_CSR_CNT_INC_W-1:0] lv_cnt_inc;
  input wire lv_cnt_wr;
  input wire [LV_CSR_DATA_W-1:0] lv_cnt_wdata;
  output reg [HALF_W-1:0] lv_cnt_lo_q;
  output reg [HALF_W-1:0] lv_cnt_hi_q;
  output reg lv_cnt_cy_q;

  // The high half takes the carry a cycle late to keep each add at 32 bits
  wire [HALF_W:0] lv_cnt_lo_sum = {1'b0, lv_cnt_lo_q} + {{(HALF_W + 1 - LV_CSR_CNT_INC_W) {1'b0}}, lv_cnt_inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cnt_lo_q <= {HALF_W{1'b0}};
      lv_cnt_hi_q <= {HALF_W{1'b0}};
      lv_cnt_cy_q <= 1'b0;
    end else if (lv_cnt_wr) begin
      lv_cnt_lo_q <= lv_cnt_wdata[HALF_W-1:0];
      lv_cnt_hi_q <= lv_cnt_wdata[LV_CSR_DATA_W-1:HALF_W];
      lv_cnt_cy_q <= 1'b0;
    end else begin
      lv_cnt_lo_q <= lv_cnt_lo_sum[HALF_W-1:0];
      lv_cnt_cy_q <= lv_cnt_lo_sum[HALF_W];
      lv_cnt_hi_q <= lv_cnt_hi_q + {{(HALF_W - 1) {1'b0}}, lv_cnt_cy_q};
    end
  end

endmodule
