// =============================================================================
// fakeram7_256x34.v : simulation model of the single-port SRAM macro
// =============================================================================

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  reg [33:0] mem[0:255];

  // Power-up contents are arbitrary, so every row starts with random bits
`ifndef SYNTHESIS
  initial begin : l_fill
    integer row;
    integer bit_index;
    for (row = 0; row < 256; row = row + 1) begin
      for (bit_index = 0; bit_index < 34; bit_index = bit_index + 1) begin
        mem[row][bit_index] = ($urandom & 32'd1) != 32'd0;
      end
    end
  end
`endif

  // Read data is only defined after a read, so it goes unknown otherwise to
  // catch a user that relies on the output being held.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end

    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {34{1'bx}};
    end
  end

endmodule
