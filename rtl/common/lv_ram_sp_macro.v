// =============================================================================
// lv_ram_sp_macro.v : one single-port SRAM macro tile
// =============================================================================

module lv_ram_sp_macro #(
    parameter SHAPE  = 0,
    parameter ADDR_W = 6,
    parameter WIDTH  = 256
) (
    input  wire              clk,
    input  wire              lv_ce,
    input  wire              lv_we,
    input  wire [ADDR_W-1:0] lv_addr,
    input  wire [ WIDTH-1:0] lv_wdata,
    output wire [ WIDTH-1:0] lv_rdata
);

  // Shape codes, as chosen by lv_ram_sp
  // Elaboration stops comparing at the shape in use, so later codes look unused
  /* verilator lint_off UNUSEDPARAM */
  localparam SHAPE_64X256 = 0;
  localparam SHAPE_256X256 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE_2048X39 = 3;
  localparam SHAPE_256X32 = 4;
  localparam SHAPE_256X34 = 5;
  localparam SHAPE_64X21 = 6;
  localparam SHAPE_64X25 = 7;
  localparam SHAPE_64X28 = 8;
  /* verilator lint_on UNUSEDPARAM */

  generate
    case (SHAPE)
      SHAPE_64X256: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_256X256: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_128X64: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_2048X39: begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_256X32: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_256X34: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_64X21: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      SHAPE_64X25: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
      default:
      begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (lv_ce),
            .we_in  (lv_we),
            .addr_in(lv_addr),
            .wd_in  (lv_wdata),
            .rd_out (lv_rdata)
        );
      end
    endcase
  endgenerate

endmodule
