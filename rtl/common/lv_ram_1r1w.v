// =============================================================================
// lv_ram_1r1w.v : one-read one-write RAM wrapper
// =============================================================================

module lv_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              lv_ren,
    input  wire [ADDR_W-1:0] lv_raddr,
    output wire [ WIDTH-1:0] lv_rdata,
    input  wire              lv_wen,
    input  wire [ADDR_W-1:0] lv_waddr,
    input  wire [ WIDTH-1:0] lv_wdata
);

  // ===========================================================================
  // Macro shape choice
  // ===========================================================================

  localparam MACRO_MIN_BITS = 4096;
  localparam SHAPE_N = 3;

  // Halo on each side in tenths of a micron, fixed cost per macro of 100 um2
  localparam HALO = 20;
  localparam MACRO_COST = 10000;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 128;
        1: shape_depth = 64;
        default: shape_depth = 32;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        1: shape_width = 64;
        default: shape_width = 46;
      endcase
    end
  endfunction

  // Outline from the LEF, rounded up to 0.1 um
  function integer shape_x;
    input integer shape;
    begin
      case (shape)
        0: shape_x = 84;
        1: shape_x = 84;
        default: shape_x = 61;
      endcase
    end
  endfunction

  function integer shape_y;
    input integer shape;
    begin
      case (shape)
        0: shape_y = 336;
        1: shape_y = 280;
        default: shape_y = 168;
      endcase
    end
  endfunction

  function integer shape_tiles;
    input integer shape;
    begin
      shape_tiles = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
    end
  endfunction

  function integer best_shape;
    input integer unused;
    integer shape;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPE_N; shape = shape + 1) begin
        cost = shape_tiles(shape) *
            ((shape_x(shape) + 2 * HALO) * (shape_y(shape) + 2 * HALO) + MACRO_COST);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(0);
  localparam M_DEPTH = shape_depth(SHAPE);
  localparam M_WIDTH = shape_width(SHAPE);
  localparam M_ADDR_W = $clog2(M_DEPTH);
  localparam ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FULL_W = M_ADDR_W + ((ROWS > 1) ? ROW_W : 0);
  localparam LINE_W = COLS * M_WIDTH;

  generate
    if (DEPTH * WIDTH <= MACRO_MIN_BITS) begin : g_flops

      // =======================================================================
      // Flop array
      // =======================================================================

      reg [WIDTH-1:0] lv_mem[0:DEPTH-1];
      reg [WIDTH-1:0] lv_rdata_q;

      // The read samples the array before this edge's write lands, so a
      // same-address pair returns the old data.
      always @(posedge clk) begin
        if (lv_wen) begin
          lv_mem[lv_waddr] <= lv_wdata;
        end

        if (lv_ren) begin
          lv_rdata_q <= lv_mem[lv_raddr];
        end
      end

      assign lv_rdata = lv_rdata_q;

    end else begin : g_macros

      // =======================================================================
      // Macro tiles
      // =======================================================================

      wire [     FULL_W-1:0] lv_raddr_full;
      wire [     FULL_W-1:0] lv_waddr_full;
      wire [     LINE_W-1:0] lv_wdata_line;
      wire [ROWS*LINE_W-1:0] lv_tile_rdata;
      wire [      ROW_W-1:0] lv_rrow;
      wire [      ROW_W-1:0] lv_wrow;
      reg  [      ROW_W-1:0] lv_rrow_q;
      reg                    lv_read_q;
      reg  [      WIDTH-1:0] lv_hold_q;

      // Bits above WIDTH come from padding columns and are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [     LINE_W-1:0] lv_line_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // Address and data padding
      if (FULL_W > ADDR_W) begin : g_addr_pad
        assign lv_raddr_full = {{(FULL_W - ADDR_W) {1'b0}}, lv_raddr};
        assign lv_waddr_full = {{(FULL_W - ADDR_W) {1'b0}}, lv_waddr};
      end else begin : g_addr_fit
        assign lv_raddr_full = lv_raddr;
        assign lv_waddr_full = lv_waddr;
      end

      if (LINE_W > WIDTH) begin : g_data_pad
        assign lv_wdata_line = {{(LINE_W - WIDTH) {1'b0}}, lv_wdata};
      end else begin : g_data_fit
        assign lv_wdata_line = lv_wdata;
      end

      if (ROWS > 1) begin : g_row_sel
        assign lv_rrow = lv_raddr_full[FULL_W-1:M_ADDR_W];
        assign lv_wrow = lv_waddr_full[FULL_W-1:M_ADDR_W];
      end else begin : g_row_one
        assign lv_rrow = 1'b0;
        assign lv_wrow = 1'b0;
      end

      // Tile array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          lv_ram_1r1w_macro #(
              .SHAPE (SHAPE),
              .ADDR_W(M_ADDR_W),
              .WIDTH (M_WIDTH)
          ) u_tile (
              .clk     (clk),
              .lv_ren  (lv_ren && (lv_rrow == row)),
              .lv_raddr(lv_raddr_full[M_ADDR_W-1:0]),
              .lv_rdata(lv_tile_rdata[row*LINE_W+col*M_WIDTH+:M_WIDTH]),
              .lv_wen  (lv_wen && (lv_wrow == row)),
              .lv_waddr(lv_waddr_full[M_ADDR_W-1:0]),
              .lv_wdata(lv_wdata_line[col*M_WIDTH+:M_WIDTH])
          );
        end
      end

      // Read row and hold
      // The macro output is undefined after a cycle without a read, so the
      // last read is kept in a register and selected until the next read.
      always @(posedge clk) begin
        lv_read_q <= lv_ren;
        if (lv_ren) begin
          lv_rrow_q <= lv_rrow;
        end

        if (lv_read_q) begin
          lv_hold_q <= lv_line_rdata[WIDTH-1:0];
        end
      end

      // Row select, written as a decode so that no read passes the last row
      integer sel;
      always @(*) begin
        lv_line_rdata = {LINE_W{1'b0}};
        for (sel = 0; sel < ROWS; sel = sel + 1) begin
          if (lv_rrow_q == sel[ROW_W-1:0]) begin
            lv_line_rdata = lv_tile_rdata[sel*LINE_W+:LINE_W];
          end
        end
      end
      assign lv_rdata = lv_read_q ? lv_line_rdata[WIDTH-1:0] : lv_hold_q;

    end
  endgenerate

endmodule
