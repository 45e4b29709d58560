// =============================================================================
// lv_ren_ckpt.v : rename checkpoint store and restore
// =============================================================================

module lv_ren_ckpt #(
    parameter WIDTH = 529
) (
    clk,
    rst_n,
    lv_wr_valid_r2,
    lv_wr_idx_r2,
    lv_wr_data_r2,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_restore_be,
    lv_restore_ckpt,
    lv_restore_data
);

  `include "lv_params.vh"

  input wire clk;
  input wire rst_n;

  // Write in r2
  input wire lv_wr_valid_r2;
  input wire [LV_CKPT_IDX_W-1:0] lv_wr_idx_r2;
  input wire [WIDTH-1:0] lv_wr_data_r2;

  // Flush, restored one cycle later
  input wire lv_flush_be;
  input wire lv_flush_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;
  output reg lv_restore_be;
  output reg lv_restore_ckpt;
  output wire [WIDTH-1:0] lv_restore_data;

  reg             lv_wr_valid_q;
  reg [      3:0] lv_wr_idx_q;
  reg [WIDTH-1:0] lv_wr_data_q;

  // The write lands a cycle after r2 to keep the pop and map logic off the
  // RAM inputs. The earliest restore of the entry reads it a cycle later still,
  // because its micro-op must first transfer and resolve.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wr_valid_q <= 1'b0;
      lv_wr_idx_q   <= {LV_CKPT_IDX_W{1'b0}};
    end else begin
      lv_wr_valid_q <= lv_wr_valid_r2;
      lv_wr_idx_q   <= lv_wr_idx_r2;
    end
  end

  // Data for the RAM, not reset
  always @(posedge clk) begin
    if (lv_wr_valid_r2) begin
      lv_wr_data_q <= lv_wr_data_r2;
    end
  end

  lv_ram_1r1w #(
      .DEPTH(LV_CKPT_N),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk     (clk),
      .lv_ren  (lv_flush_ckpt_valid),
      .lv_raddr(lv_flush_ckpt),
      .lv_rdata(lv_restore_data),
      .lv_wen  (lv_wr_valid_q),
      .lv_waddr(lv_wr_idx_q),
      .lv_wdata(lv_wr_data_q)
  );

  // A back-end redirect in the same cycle wins over the checkpoint
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_restore_be   <= 1'b0;
      lv_restore_ckpt <= 1'b0;
    end else begin
      lv_restore_be   <= lv_flush_be;
      lv_restore_ckpt <= lv_flush_ckpt_valid && !lv_flush_be;
    end
  end

endmodule
