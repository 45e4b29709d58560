// =============================================================================
// fakeram7_64x28.v : simulation model of the single-port SRAM macro
// =============================================================================

module fakeram7_64x28 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [27:0] wd_in,
    output reg  [27:0] rd_out
);

  reg [27:0] mem[0:63];

  // Power-up contents are arbitrary, so every row starts with random bits
`ifndef SYNTHESIS
  initial begin : l_fill
    integer row;
    integer bit_index;
    for (row = 0; row < 64; row = row + 1) begin
      for (bit_index = 0; bit_index < 28; bit_index = bit_index + 1) begin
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
      rd_out <= {28{1'bx}};
    end
  end

endmodule
