// =============================================================================
// lv_ren_r1.v : r1 register, map read and dependency check
// =============================================================================

module lv_ren_r1 #(
    parameter PAY_W = 1
) (
    clk,
    rst_n,
    lv_flush_all,
    lv_de_ready,
    lv_de_valid,
    lv_de_payload,
    lv_de_src1_valid,
    lv_de_src1_class,
    lv_de_src1_lreg,
    lv_de_src2_valid,
    lv_de_src2_class,
    lv_de_src2_lreg,
    lv_de_src3_valid,
    lv_de_src3_class,
    lv_de_src3_lreg,
    lv_de_dst_valid,
    lv_de_dst_class,
    lv_de_dst_lreg,
    lv_de_ckpt_valid,
    lv_de_ckpt,
    lv_int_map,
    lv_fp_map,
    lv_valid_r2,
    lv_dst_valid_r2,
    lv_dst_class_r2,
    lv_dst_lreg_r2,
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
    lv_ckpt_r1
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam OPND_N = 4;
  localparam SLOT_W = $clog2(LV_DISP_N);
  localparam CNT_W = $clog2(LV_DISP_N + 1);
  localparam MAP_W = 32 * LV_PREG_W;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire lv_de_ready;

  // Decoded group
  input wire [N-1:0] lv_de_valid;
  input wire [PAY_W-1:0] lv_de_payload;
  input wire [N-1:0] lv_de_src1_valid;
  input wire [N-1:0] lv_de_src1_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src1_lreg;
  input wire [N-1:0] lv_de_src2_valid;
  input wire [N-1:0] lv_de_src2_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src2_lreg;
  input wire [N-1:0] lv_de_src3_valid;
  input wire [N-1:0] lv_de_src3_class;
  input wire [N*LV_LREG_W-1:0] lv_de_src3_lreg;
  input wire [N-1:0] lv_de_dst_valid;
  input wire [N-1:0] lv_de_dst_class;
  input wire [N*LV_LREG_W-1:0] lv_de_dst_lreg;
  input wire [N-1:0] lv_de_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_de_ckpt;

  // Speculative maps and the r2 group, whose writes the map read misses
  input wire [MAP_W-1:0] lv_int_map;
  input wire [MAP_W-1:0] lv_fp_map;
  input wire [N-1:0] lv_valid_r2;
  input wire [N-1:0] lv_dst_valid_r2;
  input wire [N-1:0] lv_dst_class_r2;
  input wire [N*LV_LREG_W-1:0] lv_dst_lreg_r2;

  // r1 group, operands in the order src1 src2 src3 dst
  output wire [N-1:0] lv_valid_r1;
  output wire [PAY_W-1:0] lv_payload_r1;
  output wire [N*OPND_N-1:0] lv_opnd_valid_r1;
  output wire [N*OPND_N-1:0] lv_opnd_class_r1;
  output wire [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r1;
  output reg [N*OPND_N*LV_PREG_W-1:0] lv_opnd_map_r1;
  output wire [N*OPND_N-1:0] lv_intra_hit_r1;
  output wire [N*OPND_N*SLOT_W-1:0] lv_intra_slot_r1;
  output wire [N*OPND_N-1:0] lv_prev_hit_r1;
  output wire [N*OPND_N*SLOT_W-1:0] lv_prev_slot_r1;
  output wire [N*SLOT_W-1:0] lv_pop_pos_r1;
  output wire [CNT_W-1:0] lv_int_need_r1;
  output wire [CNT_W-1:0] lv_fp_need_r1;
  output wire [N-1:0] lv_ckpt_valid_r1;
  output wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r1;

  integer slot;

  // ===========================================================================
  // Operands gathered as src1 src2 src3 dst for each slot
  // ===========================================================================

  reg [N*OPND_N-1:0] lv_opnd_valid_de;
  reg [N*OPND_N-1:0] lv_opnd_class_de;
  reg [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_de;

  always @* begin
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_opnd_valid_de[slot*OPND_N+0] = lv_de_valid[slot] && lv_de_src1_valid[slot];
      lv_opnd_valid_de[slot*OPND_N+1] = lv_de_valid[slot] && lv_de_src2_valid[slot];
      lv_opnd_valid_de[slot*OPND_N+2] = lv_de_valid[slot] && lv_de_src3_valid[slot];
      lv_opnd_valid_de[slot*OPND_N+3] = lv_de_valid[slot] && lv_de_dst_valid[slot];
      lv_opnd_class_de[slot*OPND_N+0] = lv_de_src1_class[slot];
      lv_opnd_class_de[slot*OPND_N+1] = lv_de_src2_class[slot];
      lv_opnd_class_de[slot*OPND_N+2] = lv_de_src3_class[slot];
      lv_opnd_class_de[slot*OPND_N+3] = lv_de_dst_class[slot];
      lv_opnd_lreg_de[(slot*OPND_N+0)*LV_LREG_W+:LV_LREG_W] =
          lv_de_src1_lreg[slot*LV_LREG_W+:LV_LREG_W];
      lv_opnd_lreg_de[(slot*OPND_N+1)*LV_LREG_W+:LV_LREG_W] =
          lv_de_src2_lreg[slot*LV_LREG_W+:LV_LREG_W];
      lv_opnd_lreg_de[(slot*OPND_N+2)*LV_LREG_W+:LV_LREG_W] =
          lv_de_src3_lreg[slot*LV_LREG_W+:LV_LREG_W];
      lv_opnd_lreg_de[(slot*OPND_N+3)*LV_LREG_W+:LV_LREG_W] =
          lv_de_dst_lreg[slot*LV_LREG_W+:LV_LREG_W];
    end
  end

  // ===========================================================================
  // r1 register
  // ===========================================================================

  reg [N-1:0] lv_valid_r1_q;
  reg [PAY_W-1:0] lv_payload_r1_q;
  reg [N*OPND_N-1:0] lv_opnd_valid_r1_q;
  reg [N*OPND_N-1:0] lv_opnd_class_r1_q;
  reg [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r1_q;
  reg [N-1:0] lv_ckpt_valid_r1_q;
  reg [LV_CKPT_IDX_W-1:0] lv_ckpt_r1_q;

  assign lv_valid_r1 = lv_valid_r1_q;
  assign lv_payload_r1 = lv_payload_r1_q;
  assign lv_opnd_valid_r1 = lv_opnd_valid_r1_q;
  assign lv_opnd_class_r1 = lv_opnd_class_r1_q;
  assign lv_opnd_lreg_r1 = lv_opnd_lreg_r1_q;
  assign lv_ckpt_valid_r1 = lv_ckpt_valid_r1_q;
  assign lv_ckpt_r1 = lv_ckpt_r1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_r1_q <= {N{1'b0}};
    end else if (lv_flush_all) begin
      lv_valid_r1_q <= {N{1'b0}};
    end else if (lv_de_ready) begin
      lv_valid_r1_q <= lv_de_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_payload_r1_q    <= {PAY_W{1'b0}};
      lv_opnd_valid_r1_q <= {(N * OPND_N) {1'b0}};
      lv_opnd_class_r1_q <= {(N * OPND_N) {1'b0}};
      lv_opnd_lreg_r1_q  <= {(N * OPND_N * LV_LREG_W) {1'b0}};
      lv_ckpt_valid_r1_q <= {N{1'b0}};
      lv_ckpt_r1_q       <= {LV_CKPT_IDX_W{1'b0}};
    end else if (lv_de_ready) begin
      lv_payload_r1_q    <= lv_de_payload;
      lv_opnd_valid_r1_q <= lv_opnd_valid_de;
      lv_opnd_class_r1_q <= lv_opnd_class_de;
      lv_opnd_lreg_r1_q  <= lv_opnd_lreg_de;
      lv_ckpt_valid_r1_q <= lv_de_valid & lv_de_ckpt_valid;
      lv_ckpt_r1_q       <= lv_de_ckpt;
    end
  end

  // ===========================================================================
  // Map read and dependency check
  // ===========================================================================

  reg [LV_LREG_W-1:0] lv_lreg_r1;

  always @* begin
    for (slot = 0; slot < N * OPND_N; slot = slot + 1) begin
      lv_lreg_r1 = lv_opnd_lreg_r1_q[slot*LV_LREG_W+:LV_LREG_W];
      lv_opnd_map_r1[slot*LV_PREG_W+:LV_PREG_W] = lv_opnd_class_r1_q[slot] ?
          lv_fp_map[lv_lreg_r1*LV_PREG_W+:LV_PREG_W] : lv_int_map[lv_lreg_r1*LV_PREG_W+:LV_PREG_W];
    end
  end

  lv_ren_dep u_dep (
      .lv_valid_r1     (lv_valid_r1_q),
      .lv_opnd_valid_r1(lv_opnd_valid_r1_q),
      .lv_opnd_class_r1(lv_opnd_class_r1_q),
      .lv_opnd_lreg_r1 (lv_opnd_lreg_r1_q),
      .lv_valid_r2     (lv_valid_r2),
      .lv_dst_valid_r2 (lv_dst_valid_r2),
      .lv_dst_class_r2 (lv_dst_class_r2),
      .lv_dst_lreg_r2  (lv_dst_lreg_r2),
      .lv_intra_hit_r1 (lv_intra_hit_r1),
      .lv_intra_slot_r1(lv_intra_slot_r1),
      .lv_prev_hit_r1  (lv_prev_hit_r1),
      .lv_prev_slot_r1 (lv_prev_slot_r1),
      .lv_pop_pos_r1   (lv_pop_pos_r1),
      .lv_int_need_r1  (lv_int_need_r1),
      .lv_fp_need_r1   (lv_fp_need_r1)
  );

endmodule
