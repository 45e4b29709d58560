// =============================================================================
// lv_ren_r2.v : r2 register, register pop and operand select
// =============================================================================

module lv_ren_r2 #(
    parameter PAY_W = 1
) (
    clk,
    rst_n,
    lv_flush_all,
    lv_take_r2,
    lv_fire_r2,
    lv_valid_r1,
    lv_payload_r1,
    lv_opnd_valid_r1,
    lv_opnd_class_r1,
    lv_opnd_lreg_r1,
    lv_opnd_map_r1,
    lv_intra_hit_r1,
    lv_intra_slot_r1,
    lv_prev_hit_r1,
    lv_prev_slot_r1,
    lv_pop_pos_r1,
    lv_int_need_r1,
    lv_fp_need_r1,
    lv_ckpt_valid_r1,
    lv_ckpt_r1,
    lv_int_pop_r2,
    lv_fp_pop_r2,
    lv_valid_r2,
    lv_payload_r2,
    lv_opnd_valid_r2,
    lv_opnd_class_r2,
    lv_opnd_preg_r2,
    lv_dst_valid_r2,
    lv_dst_class_r2,
    lv_dst_lreg_r2,
    lv_dst_preg_r2,
    lv_int_need_r2,
    lv_fp_need_r2,
    lv_ckpt_valid_r2,
    lv_ckpt_r2
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam OPND_N = 4;
  localparam DST = 3;
  localparam SLOT_W = $clog2(LV_DISP_N);
  localparam CNT_W = $clog2(LV_DISP_N + 1);
  localparam SEL_N = 1 << SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire lv_take_r2;
  input wire lv_fire_r2;

  // r1 group
  input wire [N-1:0] lv_valid_r1;
  input wire [PAY_W-1:0] lv_payload_r1;
  input wire [N*OPND_N-1:0] lv_opnd_valid_r1;
  input wire [N*OPND_N-1:0] lv_opnd_class_r1;
  input wire [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r1;
  input wire [N*OPND_N*LV_PREG_W-1:0] lv_opnd_map_r1;
  input wire [N*OPND_N-1:0] lv_intra_hit_r1;
  input wire [N*OPND_N*SLOT_W-1:0] lv_intra_slot_r1;
  input wire [N*OPND_N-1:0] lv_prev_hit_r1;
  input wire [N*OPND_N*SLOT_W-1:0] lv_prev_slot_r1;
  input wire [N*SLOT_W-1:0] lv_pop_pos_r1;
  input wire [CNT_W-1:0] lv_int_need_r1;
  input wire [CNT_W-1:0] lv_fp_need_r1;
  input wire [N-1:0] lv_ckpt_valid_r1;
  input wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r1;

  // Registers at the free-list heads
  input wire [N*LV_PREG_W-1:0] lv_int_pop_r2;
  input wire [N*LV_PREG_W-1:0] lv_fp_pop_r2;

  // r2 group, renamed
  output wire [N-1:0] lv_valid_r2;
  output wire [PAY_W-1:0] lv_payload_r2;
  output wire [N*OPND_N-1:0] lv_opnd_valid_r2;
  output wire [N*OPND_N-1:0] lv_opnd_class_r2;
  output reg [N*OPND_N*LV_PREG_W-1:0] lv_opnd_preg_r2;
  output reg [N-1:0] lv_dst_valid_r2;
  output reg [N-1:0] lv_dst_class_r2;
  output reg [N*LV_LREG_W-1:0] lv_dst_lreg_r2;
  output reg [N*LV_PREG_W-1:0] lv_dst_preg_r2;
  output wire [CNT_W-1:0] lv_int_need_r2;
  output wire [CNT_W-1:0] lv_fp_need_r2;
  output wire [N-1:0] lv_ckpt_valid_r2;
  output wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r2;

  integer slot;
  integer opnd;

  // ===========================================================================
  // r2 register
  // ===========================================================================

  reg [N-1:0] lv_valid_r2_q;
  reg [PAY_W-1:0] lv_payload_r2_q;
  reg [N*OPND_N-1:0] lv_opnd_valid_r2_q;
  reg [N*OPND_N-1:0] lv_opnd_class_r2_q;
  reg [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r2_q;
  reg [N*OPND_N*LV_PREG_W-1:0] lv_opnd_map_r2_q;
  reg [N*OPND_N-1:0] lv_intra_hit_r2_q;
  reg [N*OPND_N*SLOT_W-1:0] lv_intra_slot_r2_q;
  reg [N*OPND_N-1:0] lv_prev_hit_r2_q;
  reg [N*OPND_N*SLOT_W-1:0] lv_prev_slot_r2_q;
  reg [N*SLOT_W-1:0] lv_pop_pos_r2_q;
  reg [CNT_W-1:0] lv_int_need_r2_q;
  reg [CNT_W-1:0] lv_fp_need_r2_q;
  reg [N-1:0] lv_ckpt_valid_r2_q;
  reg [LV_CKPT_IDX_W-1:0] lv_ckpt_r2_q;

  assign lv_valid_r2 = lv_valid_r2_q;
  assign lv_payload_r2 = lv_payload_r2_q;
  assign lv_opnd_valid_r2 = lv_opnd_valid_r2_q;
  assign lv_opnd_class_r2 = lv_opnd_class_r2_q;
  assign lv_int_need_r2 = lv_int_need_r2_q;
  assign lv_fp_need_r2 = lv_fp_need_r2_q;
  assign lv_ckpt_valid_r2 = lv_ckpt_valid_r2_q;
  assign lv_ckpt_r2 = lv_ckpt_r2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_r2_q <= {N{1'b0}};
    end else if (lv_flush_all) begin
      lv_valid_r2_q <= {N{1'b0}};
    end else if (lv_take_r2) begin
      lv_valid_r2_q <= lv_valid_r1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_payload_r2_q    <= {PAY_W{1'b0}};
      lv_opnd_valid_r2_q <= {(N * OPND_N) {1'b0}};
      lv_opnd_class_r2_q <= {(N * OPND_N) {1'b0}};
      lv_opnd_lreg_r2_q  <= {(N * OPND_N * LV_LREG_W) {1'b0}};
      lv_opnd_map_r2_q   <= {(N * OPND_N * LV_PREG_W) {1'b0}};
      lv_intra_hit_r2_q  <= {(N * OPND_N) {1'b0}};
      lv_intra_slot_r2_q <= {(N * OPND_N * SLOT_W) {1'b0}};
      lv_prev_hit_r2_q   <= {(N * OPND_N) {1'b0}};
      lv_prev_slot_r2_q  <= {(N * OPND_N * SLOT_W) {1'b0}};
      lv_pop_pos_r2_q    <= {(N * SLOT_W) {1'b0}};
      lv_int_need_r2_q   <= {CNT_W{1'b0}};
      lv_fp_need_r2_q    <= {CNT_W{1'b0}};
      lv_ckpt_valid_r2_q <= {N{1'b0}};
      lv_ckpt_r2_q       <= {LV_CKPT_IDX_W{1'b0}};
    end else if (lv_take_r2) begin
      lv_payload_r2_q    <= lv_payload_r1;
      lv_opnd_valid_r2_q <= lv_opnd_valid_r1;
      lv_opnd_class_r2_q <= lv_opnd_class_r1;
      lv_opnd_lreg_r2_q  <= lv_opnd_lreg_r1;
      lv_opnd_map_r2_q   <= lv_opnd_map_r1;
      lv_intra_hit_r2_q  <= lv_intra_hit_r1;
      lv_intra_slot_r2_q <= lv_intra_slot_r1;
      lv_prev_hit_r2_q   <= lv_prev_hit_r1;
      lv_prev_slot_r2_q  <= lv_prev_slot_r1;
      lv_pop_pos_r2_q    <= lv_pop_pos_r1;
      lv_int_need_r2_q   <= lv_int_need_r1;
      lv_fp_need_r2_q    <= lv_fp_need_r1;
      lv_ckpt_valid_r2_q <= lv_ckpt_valid_r1;
      lv_ckpt_r2_q       <= lv_ckpt_r1;
    end
  end

  // Destinations of the r2 group
  always @* begin
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_dst_valid_r2[slot] = lv_opnd_valid_r2_q[slot*OPND_N+DST];
      lv_dst_class_r2[slot] = lv_opnd_class_r2_q[slot*OPND_N+DST];
      lv_dst_lreg_r2[slot*LV_LREG_W+:LV_LREG_W] =
          lv_opnd_lreg_r2_q[(slot*OPND_N+DST)*LV_LREG_W+:LV_LREG_W];
    end
  end

  // ===========================================================================
  // Register pop and operand select
  // ===========================================================================

  reg [N*LV_PREG_W-1:0] lv_prev_dst_q;
  wire [SEL_N*LV_PREG_W-1:0] lv_int_pop_sel_r2;
  wire [SEL_N*LV_PREG_W-1:0] lv_fp_pop_sel_r2;
  wire [SEL_N*LV_PREG_W-1:0] lv_dst_preg_sel_r2;
  wire [SEL_N*LV_PREG_W-1:0] lv_prev_dst_sel_r2;
  reg [SLOT_W-1:0] lv_pos_r2;
  reg [SLOT_W-1:0] lv_from_r2;

  // Selects are three bits wide, so the six-entry vectors are padded to eight
  assign lv_int_pop_sel_r2  = {{((SEL_N - N) * LV_PREG_W) {1'b0}}, lv_int_pop_r2};
  assign lv_fp_pop_sel_r2   = {{((SEL_N - N) * LV_PREG_W) {1'b0}}, lv_fp_pop_r2};
  assign lv_dst_preg_sel_r2 = {{((SEL_N - N) * LV_PREG_W) {1'b0}}, lv_dst_preg_r2};
  assign lv_prev_dst_sel_r2 = {{((SEL_N - N) * LV_PREG_W) {1'b0}}, lv_prev_dst_q};

  // New destinations
  always @* begin
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_pos_r2 = lv_pop_pos_r2_q[slot*SLOT_W+:SLOT_W];
      if (!lv_dst_valid_r2[slot]) begin
        lv_dst_preg_r2[slot*LV_PREG_W+:LV_PREG_W] = {LV_PREG_W{1'b0}};
      end else if (lv_dst_class_r2[slot]) begin
        lv_dst_preg_r2[slot*LV_PREG_W+:LV_PREG_W] = lv_fp_pop_sel_r2[lv_pos_r2*LV_PREG_W+:LV_PREG_W];
      end else begin
        lv_dst_preg_r2[slot*LV_PREG_W+:LV_PREG_W] = lv_int_pop_sel_r2[lv_pos_r2*LV_PREG_W+:LV_PREG_W];
      end
    end
  end

  // Sources and old mappings take an older slot of the group first, then the
  // previous group, then the map read in r1
  always @* begin
    for (opnd = 0; opnd < N * OPND_N; opnd = opnd + 1) begin
      lv_from_r2 = {SLOT_W{1'b0}};
      if (!lv_opnd_valid_r2_q[opnd]) begin
        lv_opnd_preg_r2[opnd*LV_PREG_W+:LV_PREG_W] = {LV_PREG_W{1'b0}};
      end else if (lv_intra_hit_r2_q[opnd]) begin
        lv_from_r2 = lv_intra_slot_r2_q[opnd*SLOT_W+:SLOT_W];
        lv_opnd_preg_r2[opnd*LV_PREG_W+:LV_PREG_W] = lv_dst_preg_sel_r2[lv_from_r2*LV_PREG_W+:LV_PREG_W];
      end else if (lv_prev_hit_r2_q[opnd]) begin
        lv_from_r2 = lv_prev_slot_r2_q[opnd*SLOT_W+:SLOT_W];
        lv_opnd_preg_r2[opnd*LV_PREG_W+:LV_PREG_W] = lv_prev_dst_sel_r2[lv_from_r2*LV_PREG_W+:LV_PREG_W];
      end else begin
        lv_opnd_preg_r2[opnd*LV_PREG_W+:LV_PREG_W] = lv_opnd_map_r2_q[opnd*LV_PREG_W+:LV_PREG_W];
      end
    end
  end

  // The previous group's destinations, for the group behind it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_prev_dst_q <= {(N * LV_PREG_W) {1'b0}};
    end else if (lv_fire_r2) begin
      lv_prev_dst_q <= lv_dst_preg_r2;
    end
  end

endmodule
