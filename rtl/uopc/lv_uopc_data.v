// =============================================================================
// lv_uopc_data.v : micro-op record RAM and u1 read sequence
// =============================================================================

module lv_uopc_data (
    clk,
    rst_n,
    lv_flush_all,
    lv_drop_u1,
    lv_hit_acc_f0,
    lv_hit_set_f0,
    lv_hit_way0_f0,
    lv_hit_way1_f0,
    lv_hit_two_f0,
    lv_hit_idx_f0,
    lv_hit_pc_f0,
    lv_hit_end_f0,
    lv_hit_strad_f0,
    lv_u1_read,
    lv_u1_last,
    lv_u1_idx,
    lv_load_u1,
    lv_pc_u1,
    lv_end_u1,
    lv_strad_u1,
    lv_two_u1,
    lv_bw_req,
    lv_bw_row,
    lv_bw_data,
    lv_bw_go,
    lv_rdata_u2
);

  `include "lv_params.vh"
  `include "lv_uopc.vh"

  localparam SET_W = LV_UC_SET_W;
  localparam WAY_W = LV_UC_WAY_W;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire lv_drop_u1;

  // Hit accepted in f0
  input wire lv_hit_acc_f0;
  input wire [SET_W-1:0] lv_hit_set_f0;
  input wire [WAY_W-1:0] lv_hit_way0_f0;
  input wire [WAY_W-1:0] lv_hit_way1_f0;
  input wire lv_hit_two_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_hit_idx_f0;
  input wire [LV_VA_W-1:0] lv_hit_pc_f0;
  input wire [LV_FB_END_W-1:0] lv_hit_end_f0;
  input wire lv_hit_strad_f0;

  // u1 sequence and the block handed to u2
  output wire lv_u1_read;
  output wire lv_u1_last;
  output reg [LV_FTQ_IDX_W-1:0] lv_u1_idx;
  output wire lv_load_u1;
  output reg [LV_VA_W-1:0] lv_pc_u1;
  output reg [LV_FB_END_W-1:0] lv_end_u1;
  output reg lv_strad_u1;
  output reg lv_two_u1;

  // Build write, done in a cycle without a read
  input wire lv_bw_req;
  input wire [LV_UC_ROW_ADDR_W-1:0] lv_bw_row;
  input wire [LV_UC_ROW_W-1:0] lv_bw_data;
  output wire lv_bw_go;

  output wire [LV_UC_ROW_W-1:0] lv_rdata_u2;

  // ===========================================================================
  // u1 read sequence
  // ===========================================================================

  reg [LV_UC_U1_W-1:0] lv_u1_state;
  reg [SET_W-1:0] lv_set_u1;
  reg [WAY_W-1:0] lv_way0_u1;
  reg [WAY_W-1:0] lv_way1_u1;

  assign lv_u1_read = (lv_u1_state != LV_UC_U1_IDLE);
  assign lv_u1_last = (lv_u1_state == LV_UC_U1_PART1) ||
      ((lv_u1_state == LV_UC_U1_PART0) && !lv_two_u1);
  assign lv_load_u1 = (lv_u1_state == LV_UC_U1_PART0) && !lv_drop_u1 && !lv_flush_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_u1_state <= LV_UC_U1_IDLE;
    end else if (lv_flush_all) begin
      lv_u1_state <= LV_UC_U1_IDLE;
    end else if (lv_hit_acc_f0) begin
      lv_u1_state <= LV_UC_U1_PART0;
    end else if ((lv_u1_state == LV_UC_U1_PART0) && lv_two_u1 && !lv_drop_u1) begin
      lv_u1_state <= LV_UC_U1_PART1;
    end else begin
      lv_u1_state <= LV_UC_U1_IDLE;
    end
  end

  always @(posedge clk) begin
    if (lv_hit_acc_f0) begin
      lv_set_u1   <= lv_hit_set_f0;
      lv_way0_u1  <= lv_hit_way0_f0;
      lv_way1_u1  <= lv_hit_way1_f0;
      lv_two_u1   <= lv_hit_two_f0;
      lv_u1_idx   <= lv_hit_idx_f0;
      lv_pc_u1    <= lv_hit_pc_f0;
      lv_end_u1   <= lv_hit_end_f0;
      lv_strad_u1 <= lv_hit_strad_f0;
    end
  end

  // ===========================================================================
  // Record RAM
  // ===========================================================================

  wire [WAY_W-1:0] lv_rd_way = (lv_u1_state == LV_UC_U1_PART1) ? lv_way1_u1 : lv_way0_u1;

  assign lv_bw_go = lv_bw_req && !lv_u1_read;

  lv_ram_sp #(
      .DEPTH(LV_UC_ROWS),
      .WIDTH(LV_UC_ROW_W)
  ) u_ram (
      .clk     (clk),
      .lv_en   (lv_u1_read || lv_bw_go),
      .lv_we   (!lv_u1_read),
      .lv_addr (lv_u1_read ? {lv_set_u1, lv_rd_way} : lv_bw_row),
      .lv_wdata(lv_bw_data),
      .lv_rdata(lv_rdata_u2)
  );

endmodule
