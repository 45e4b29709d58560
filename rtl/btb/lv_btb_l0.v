// =============================================================================
// lv_btb_l0.v : 16-entry L0 BTB in flops
// =============================================================================

module lv_btb_l0 (
    clk,
    rst_n,
    lv_bp_pc_p0,
    lv_l0_hit_p0,
    lv_l0_slot_p0,
    lv_l0_taken_p0,
    lv_l0_target_p0,
    lv_l0_wr_valid,
    lv_l0_wr_pc,
    lv_l0_wr_slot,
    lv_l0_wr_taken,
    lv_l0_wr_target
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Tag is the whole halfword PC, target drops bit 0
  localparam L0_TAG_W = LV_VA_W - 1;
  localparam L0_IDX_W = 4;
  localparam LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  input wire clk;
  input wire rst_n;

  // Bit 0 of a halfword-aligned address is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_VA_W-1:0] lv_l0_wr_pc;
  input wire [LV_VA_W-1:0] lv_l0_wr_target;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire lv_l0_hit_p0;
  output wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_l0_slot_p0;
  output wire [LV_FB_SLOTS-1:0] lv_l0_taken_p0;
  output wire [LV_VA_W-1:0] lv_l0_target_p0;

  input wire lv_l0_wr_valid;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_l0_wr_slot;
  input wire [LV_FB_SLOTS-1:0] lv_l0_wr_taken;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [LV_L0_N-1:0] lv_l0_valid_q;
  reg [LFSR_W-1:0] lv_l0_lfsr_q;
  reg [L0_TAG_W-1:0] lv_l0_tag_q[0:LV_L0_N-1];
  reg [2*LV_SI_W-1:0] lv_l0_slot_q[0:LV_L0_N-1];
  reg [1:0] lv_l0_taken_q[0:LV_L0_N-1];
  reg [LV_VA_W-2:0] lv_l0_target_q[0:LV_L0_N-1];

  // ===========================================================================
  // Lookup
  // ===========================================================================

  reg [LV_L0_N-1:0] lv_l0_match_p0;
  reg [2*LV_SI_W-1:0] lv_l0_slot_sel_p0;
  reg [1:0] lv_l0_taken_sel_p0;
  reg [LV_VA_W-2:0] lv_l0_target_sel_p0;
  integer i;

  // Entries never share a tag, so the match vector is one-hot
  always @(*) begin
    lv_l0_slot_sel_p0   = {(2 * LV_SI_W) {1'b0}};
    lv_l0_taken_sel_p0  = 2'b00;
    lv_l0_target_sel_p0 = {(LV_VA_W - 1) {1'b0}};
    for (i = 0; i < LV_L0_N; i = i + 1) begin
      lv_l0_match_p0[i] = lv_l0_valid_q[i] && (lv_l0_tag_q[i] == lv_bp_pc_p0[LV_VA_W-1:1]);
      lv_l0_slot_sel_p0 = lv_l0_slot_sel_p0 | ({(2 * LV_SI_W) {lv_l0_match_p0[i]}} & lv_l0_slot_q[i]);
      lv_l0_taken_sel_p0 = lv_l0_taken_sel_p0 | ({2{lv_l0_match_p0[i]}} & lv_l0_taken_q[i]);
      lv_l0_target_sel_p0 = lv_l0_target_sel_p0 |
          ({(LV_VA_W - 1) {lv_l0_match_p0[i]}} & lv_l0_target_q[i]);
    end
  end

  assign lv_l0_hit_p0    = |lv_l0_match_p0;
  assign lv_l0_slot_p0   = lv_l0_slot_sel_p0;
  assign lv_l0_taken_p0  = lv_l0_taken_sel_p0;
  assign lv_l0_target_p0 = {lv_l0_target_sel_p0, 1'b0};

  // ===========================================================================
  // Write entry choice
  // ===========================================================================

  reg                 lv_l0_wr_hit;
  reg  [L0_IDX_W-1:0] lv_l0_wr_hit_idx;
  reg                 lv_l0_free_any;
  reg  [L0_IDX_W-1:0] lv_l0_free_idx;
  wire [L0_IDX_W-1:0] lv_l0_wr_idx;
  wire                lv_l0_alloc_random;
  wire [  LFSR_W-1:0] lv_l0_lfsr_next;

  // Lowest matching entry, and lowest free entry
  always @(*) begin
    lv_l0_wr_hit     = 1'b0;
    lv_l0_wr_hit_idx = {L0_IDX_W{1'b0}};
    lv_l0_free_any   = 1'b0;
    lv_l0_free_idx   = {L0_IDX_W{1'b0}};
    for (i = LV_L0_N - 1; i >= 0; i = i - 1) begin
      if (lv_l0_valid_q[i] && (lv_l0_tag_q[i] == lv_l0_wr_pc[LV_VA_W-1:1])) begin
        lv_l0_wr_hit     = 1'b1;
        lv_l0_wr_hit_idx = i[L0_IDX_W-1:0];
      end

      if (!lv_l0_valid_q[i]) begin
        lv_l0_free_any = 1'b1;
        lv_l0_free_idx = i[L0_IDX_W-1:0];
      end
    end
  end

  assign lv_l0_alloc_random = lv_l0_wr_valid && !lv_l0_wr_hit && !lv_l0_free_any;
  assign lv_l0_wr_idx = lv_l0_wr_hit ? lv_l0_wr_hit_idx :
      lv_l0_free_any ? lv_l0_free_idx : lv_l0_lfsr_q[L0_IDX_W-1:0];

  // Taps 16 14 13 11, shifted toward the top bit
  assign lv_l0_lfsr_next = {
    lv_l0_lfsr_q[LFSR_W-2:0],
    lv_l0_lfsr_q[15] ^ lv_l0_lfsr_q[13] ^ lv_l0_lfsr_q[12] ^ lv_l0_lfsr_q[10]
  };

  // ===========================================================================
  // State update
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_l0_valid_q <= {LV_L0_N{1'b0}};
      lv_l0_lfsr_q  <= LFSR_SEED;
    end else begin
      if (lv_l0_wr_valid) begin
        lv_l0_valid_q[lv_l0_wr_idx] <= 1'b1;
      end

      if (lv_l0_alloc_random) begin
        lv_l0_lfsr_q <= lv_l0_lfsr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_l0_wr_valid) begin
      lv_l0_tag_q[lv_l0_wr_idx]    <= lv_l0_wr_pc[LV_VA_W-1:1];
      lv_l0_slot_q[lv_l0_wr_idx]   <= lv_l0_wr_slot;
      lv_l0_taken_q[lv_l0_wr_idx]  <= lv_l0_wr_taken;
      lv_l0_target_q[lv_l0_wr_idx] <= lv_l0_wr_target[LV_VA_W-1:1];
    end
  end

endmodule
