// =============================================================================
// lv_ram_1r1w_macro.v : one 1R1W register-file macro tile
// =============================================================================

module lv_ram_1r1w_macro #(
    parameter SHAPE  = 0,
    parameter ADDR_W = 7,
    parameter WIDTH  = 64
) (
    input  wire              clk,
    input  wire              lv_ren,
    input  wire [ADDR_W-1:0] lv_raddr,
    output wire [ WIDTH-1:0] lv_rdata,
    input  wire              lv_wen,
    input  wire [ADDR_W-1:0] lv_waddr,
    input  wire [ WIDTH-1:0] lv_wdata
);

  // Shape codes, as chosen by lv_ram_1r1w
  // Elaboration stops comparing at the shape in use, so later codes look unused
  /* verilator lint_off UNUSEDPARAM */
  localparam SHAPE_128X64 = 0;
  localparam SHAPE_64X64 = 1;
  localparam SHAPE_32X46 = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Whole rows are always written
  wire [WIDTH-1:0] lv_wmask;

  assign lv_wmask = {WIDTH{1'b1}};

  generate
    case (SHAPE)
      SHAPE_128X64: begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (lv_ren),
            .raddr_in (lv_raddr),
            .rdata_out(lv_rdata),
            .wclk     (clk),
            .wen_in   (lv_wen),
            .waddr_in (lv_waddr),
            .wdata_in (lv_wdata),
            .wmask_in (lv_wmask)
        );
      end
      SHAPE_64X64: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (lv_ren),
            .raddr_in (lv_raddr),
            .rdata_out(lv_rdata),
            .wclk     (clk),
            .wen_in   (lv_wen),
            .waddr_in (lv_waddr),
            .wdata_in (lv_wdata),
            .wmask_in (lv_wmask)
        );
      end
      default:
      begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (lv_ren),
            .raddr_in (lv_raddr),
            .rdata_out(lv_rdata),
            .wclk     (clk),
            .wen_in   (lv_wen),
            .waddr_in (lv_waddr),
            .wdata_in (lv_wdata),
            .wmask_in (lv_wmask)
        );
      end
    endcase
  endgenerate

endmodule
