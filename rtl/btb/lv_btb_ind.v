// =============================================================================
// lv_btb_ind.v : 512-entry tagged indirect target predictor
// =============================================================================

module lv_btb_ind (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_bp_path_p0,
    lv_ind_hit_p2,
    lv_ind_target_p2,
    lv_ind_upd_valid,
    lv_ind_upd_pc,
    lv_ind_upd_path,
    lv_ind_upd_target
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = 10;
  localparam ENT_W = TAG_W + LV_VA_W - 1;
  localparam PC_HI = LV_IND_IDX_W + TAG_W;

  input wire clk;
  input wire rst_n;

  input wire lv_bp_valid_p0;
  // Only PC bits 19:1 take part in the hash, and bit 0 of a target is zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_VA_W-1:0] lv_ind_upd_pc;
  input wire [LV_VA_W-1:0] lv_ind_upd_target;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_PATH_W-1:0] lv_bp_path_p0;
  output wire lv_ind_hit_p2;
  output wire [LV_VA_W-1:0] lv_ind_target_p2;

  input wire lv_ind_upd_valid;
  input wire [LV_PATH_W-1:0] lv_ind_upd_path;

  // ===========================================================================
  // Index and tag hash
  // ===========================================================================

  // Index from PC bits 9:1 and path bits 8:0, tag from PC bits 19:10 and
  // path bits 15:9, returned as tag above index
  function [PC_HI-1:0] hash_of;
    input [PC_HI-1:0] pc_bits;
    input [LV_PATH_W-1:0] path;
    begin
      hash_of = pc_bits ^ {{(PC_HI - LV_PATH_W) {1'b0}}, path};
    end
  endfunction

  // ===========================================================================
  // Table
  // ===========================================================================

  reg [LV_IND_N-1:0] lv_ind_valid_q;
  wire [PC_HI-1:0] lv_ind_hash_p0;
  wire [PC_HI-1:0] lv_ind_upd_hash;
  wire [LV_IND_IDX_W-1:0] lv_ind_idx_p0;
  wire [LV_IND_IDX_W-1:0] lv_ind_upd_idx;
  wire [ENT_W-1:0] lv_ind_rdata_p1;

  assign lv_ind_hash_p0  = hash_of(lv_bp_pc_p0[PC_HI:1], lv_bp_path_p0);
  assign lv_ind_upd_hash = hash_of(lv_ind_upd_pc[PC_HI:1], lv_ind_upd_path);
  assign lv_ind_idx_p0   = lv_ind_hash_p0[LV_IND_IDX_W-1:0];
  assign lv_ind_upd_idx  = lv_ind_upd_hash[LV_IND_IDX_W-1:0];

  lv_ram_1r1w #(
      .DEPTH(LV_IND_N),
      .WIDTH(ENT_W)
  ) u_ram (
      .clk     (clk),
      .lv_ren  (lv_bp_valid_p0),
      .lv_raddr(lv_ind_idx_p0),
      .lv_rdata(lv_ind_rdata_p1),
      .lv_wen  (lv_ind_upd_valid),
      .lv_waddr(lv_ind_upd_idx),
      .lv_wdata({lv_ind_upd_target[LV_VA_W-1:1], lv_ind_upd_hash[PC_HI-1:LV_IND_IDX_W]})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ind_valid_q <= {LV_IND_N{1'b0}};
    end else if (lv_ind_upd_valid) begin
      lv_ind_valid_q[lv_ind_upd_idx] <= 1'b1;
    end
  end

  // ===========================================================================
  // p1 compare, p2 result
  // ===========================================================================

  reg lv_ind_live_p1;
  reg [TAG_W-1:0] lv_ind_tag_p1;
  reg lv_ind_hit_q;
  reg [LV_VA_W-2:0] lv_ind_target_q;
  wire lv_ind_match_p1;

  // A read that meets a write to the same entry is taken as a miss, because
  // the RAM does not promise which data such a read returns.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ind_live_p1 <= 1'b0;
    end else begin
      lv_ind_live_p1 <= lv_bp_valid_p0 && lv_ind_valid_q[lv_ind_idx_p0] &&
          !(lv_ind_upd_valid && (lv_ind_upd_idx == lv_ind_idx_p0));
    end
  end

  always @(posedge clk) begin
    if (lv_bp_valid_p0) begin
      lv_ind_tag_p1 <= lv_ind_hash_p0[PC_HI-1:LV_IND_IDX_W];
    end
  end

  assign lv_ind_match_p1 = lv_ind_live_p1 && (lv_ind_rdata_p1[TAG_W-1:0] == lv_ind_tag_p1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ind_hit_q <= 1'b0;
    end else begin
      lv_ind_hit_q <= lv_ind_match_p1;
    end
  end

  always @(posedge clk) begin
    if (lv_ind_match_p1) begin
      lv_ind_target_q <= lv_ind_rdata_p1[ENT_W-1:TAG_W];
    end
  end

  assign lv_ind_hit_p2 = lv_ind_hit_q;
  assign lv_ind_target_p2 = {lv_ind_target_q, 1'b0};

endmodule
