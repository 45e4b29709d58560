// =============================================================================
// fakeregfile_32x46.v : simulation model of the 1R1W register-file macro
// =============================================================================

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] mem[0:31];

  // Power-up contents are arbitrary, so every row starts with random bits
`ifndef SYNTHESIS
  initial begin : l_fill
    integer row;
    integer bit_index;
    for (row = 0; row < 32; row = row + 1) begin
      for (bit_index = 0; bit_index < 46; bit_index = bit_index + 1) begin
        mem[row][bit_index] = ($urandom & 32'd1) != 32'd0;
      end
    end
  end
`endif

  // Write under bit mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read of the old data when the write hits the same row in the same cycle
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
