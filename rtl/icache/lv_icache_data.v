// =============================================================================
// lv_icache_data.v : data macros, way select and byte rotate
// =============================================================================

module lv_icache_data (
    clk,
    lv_rd_en_f0,
    lv_row_even_f0,
    lv_row_odd_f0,
    lv_wr_en_f0,
    lv_wr_set_f0,
    lv_wr_way_f0,
    lv_wr_line_f0,
    lv_bank_first_f1,
    lv_off_f1,
    lv_hit_first_f1,
    lv_hit_next_f1,
    lv_fwd_chunk_a_f1,
    lv_fwd_chunk_b_f1,
    lv_block_f1
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam BANKS = 2;
  localparam HALVES = 2;
  localparam ROWS = LV_IC_SETS / BANKS;
  localparam ROW_W = LV_IC_SET_W - 1;
  localparam WAY_W = 3;
  localparam HALF_BITS = 8 * LV_IC_LINE_BYTES / HALVES;
  localparam LINE_BITS = 8 * LV_IC_LINE_BYTES;
  localparam BLOCK_BITS = 8 * LV_FB_BYTES;
  localparam OFF_W = 5;

  // Read enable index: bank * 2 + half, half 0 holds bytes 0 to 31
  localparam RD_EVEN_LOW = 0;
  localparam RD_EVEN_HIGH = 1;
  localparam RD_ODD_LOW = 2;
  localparam RD_ODD_HIGH = 3;

  input wire clk;

  // f0 read
  input wire [BANKS*HALVES-1:0] lv_rd_en_f0;
  input wire [ROW_W-1:0] lv_row_even_f0;
  input wire [ROW_W-1:0] lv_row_odd_f0;

  // f0 line write
  input wire lv_wr_en_f0;
  input wire [LV_IC_SET_W-1:0] lv_wr_set_f0;
  input wire [WAY_W-1:0] lv_wr_way_f0;
  input wire [LINE_BITS-1:0] lv_wr_line_f0;

  // f1 select, offset in halfwords within the line
  input wire lv_bank_first_f1;
  input wire [OFF_W-1:0] lv_off_f1;
  input wire [LV_IC_WAYS-1:0] lv_hit_first_f1;
  input wire [LV_IC_WAYS-1:0] lv_hit_next_f1;

  // Chunks forwarded from the fill buffers, zero where no line is forwarded
  input wire [HALF_BITS-1:0] lv_fwd_chunk_a_f1;
  input wire [HALF_BITS-1:0] lv_fwd_chunk_b_f1;
  output wire [BLOCK_BITS-1:0] lv_block_f1;

  // ===========================================================================
  // Macros
  // ===========================================================================

  wire [HALF_BITS-1:0] lv_rdata_f1[0:BANKS*HALVES*LV_IC_WAYS-1];

  genvar bank;
  genvar half;
  genvar way;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (half = 0; half < HALVES; half = half + 1) begin : g_half
        for (way = 0; way < LV_IC_WAYS; way = way + 1) begin : g_way
          wire lv_write_f0;
          wire lv_read_f0;

          assign lv_write_f0 = lv_wr_en_f0 && (lv_wr_set_f0[0] == bank) && (lv_wr_way_f0 == way);
          assign lv_read_f0  = lv_rd_en_f0[bank*HALVES+half];

          lv_ram_sp #(
              .DEPTH(ROWS),
              .WIDTH(HALF_BITS)
          ) u_ram (
              .clk(clk),
              .lv_en(lv_write_f0 || (lv_read_f0 && !lv_wr_en_f0)),
              .lv_we(lv_write_f0),
              .lv_addr (lv_write_f0 ? lv_wr_set_f0[LV_IC_SET_W-1:1] :
                        (bank == 0) ? lv_row_even_f0 : lv_row_odd_f0),
              .lv_wdata(lv_wr_line_f0[half*HALF_BITS+:HALF_BITS]),
              .lv_rdata(lv_rdata_f1[(bank*HALVES+half)*LV_IC_WAYS+way])
          );
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Way select
  // ===========================================================================

  reg [HALF_BITS-1:0] lv_sel_f1[0:BANKS*HALVES-1];
  wire [LV_IC_WAYS-1:0] lv_hit_even_f1;
  wire [LV_IC_WAYS-1:0] lv_hit_odd_f1;

  assign lv_hit_even_f1 = lv_bank_first_f1 ? lv_hit_next_f1 : lv_hit_first_f1;
  assign lv_hit_odd_f1  = lv_bank_first_f1 ? lv_hit_first_f1 : lv_hit_next_f1;

  integer part;
  integer w;
  always @(*) begin
    for (part = 0; part < BANKS * HALVES; part = part + 1) begin
      lv_sel_f1[part] = {HALF_BITS{1'b0}};
      for (w = 0; w < LV_IC_WAYS; w = w + 1) begin
        if ((part < RD_ODD_LOW) ? lv_hit_even_f1[w] : lv_hit_odd_f1[w]) begin
          lv_sel_f1[part] = lv_sel_f1[part] | lv_rdata_f1[part*LV_IC_WAYS+w];
        end
      end
    end
  end

  // ===========================================================================
  // Rotate
  // ===========================================================================

  // The block starts in chunk A and runs on into chunk B, which is the upper
  // half of the same line or the lower half of the next line. A line comes
  // either from a way or from a fill buffer, never both, so the two are ORed.
  wire [HALF_BITS-1:0] lv_chunk_a_f1;
  wire [HALF_BITS-1:0] lv_chunk_b_f1;
  wire [2*HALF_BITS-1:0] lv_window_f1;
  // The block is the low 32 bytes of the shifted window
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_BITS-1:0] lv_shifted_f1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire lv_start_high_f1;

  assign lv_start_high_f1 = lv_off_f1[OFF_W-1];

  assign lv_chunk_a_f1 = lv_fwd_chunk_a_f1 | (lv_bank_first_f1 ?
      (lv_start_high_f1 ? lv_sel_f1[RD_ODD_HIGH] : lv_sel_f1[RD_ODD_LOW]) :
      (lv_start_high_f1 ? lv_sel_f1[RD_EVEN_HIGH] : lv_sel_f1[RD_EVEN_LOW]));

  assign lv_chunk_b_f1 = lv_fwd_chunk_b_f1 | (lv_bank_first_f1 ?
      (lv_start_high_f1 ? lv_sel_f1[RD_EVEN_LOW] : lv_sel_f1[RD_ODD_HIGH]) :
      (lv_start_high_f1 ? lv_sel_f1[RD_ODD_LOW] : lv_sel_f1[RD_EVEN_HIGH]));

  assign lv_window_f1 = {lv_chunk_b_f1, lv_chunk_a_f1};
  assign lv_shifted_f1 = lv_window_f1 >> {lv_off_f1[OFF_W-2:0], 4'b0000};
  assign lv_block_f1 = lv_shifted_f1[BLOCK_BITS-1:0];

endmodule
