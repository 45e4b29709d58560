// =============================================================================
// lv_ren_dep.v : r1 dependency check within and across groups
// =============================================================================

module lv_ren_dep (
    lv_valid_r1,
    lv_opnd_valid_r1,
    lv_opnd_class_r1,
    lv_opnd_lreg_r1,
    lv_valid_r2,
    lv_dst_valid_r2,
    lv_dst_class_r2,
    lv_dst_lreg_r2,
    lv_intra_hit_r1,
    lv_intra_slot_r1,
    lv_prev_hit_r1,
    lv_prev_slot_r1,
    lv_pop_pos_r1,
    lv_int_need_r1,
    lv_fp_need_r1
);

  `include "lv_params.vh"

  localparam N = LV_DISP_N;
  localparam OPND_N = 4;
  localparam DST = 3;
  localparam SLOT_W = $clog2(LV_DISP_N);
  localparam CNT_W = $clog2(LV_DISP_N + 1);

  // Group in r1, operands in the order src1 src2 src3 dst
  input wire [N-1:0] lv_valid_r1;
  input wire [N*OPND_N-1:0] lv_opnd_valid_r1;
  input wire [N*OPND_N-1:0] lv_opnd_class_r1;
  input wire [N*OPND_N*LV_LREG_W-1:0] lv_opnd_lreg_r1;

  // Group in r2, whose writes the r1 table read misses
  input wire [N-1:0] lv_valid_r2;
  input wire [N-1:0] lv_dst_valid_r2;
  input wire [N-1:0] lv_dst_class_r2;
  input wire [N*LV_LREG_W-1:0] lv_dst_lreg_r2;

  // Producer of each operand
  output reg [N*OPND_N-1:0] lv_intra_hit_r1;
  output reg [N*OPND_N*SLOT_W-1:0] lv_intra_slot_r1;
  output reg [N*OPND_N-1:0] lv_prev_hit_r1;
  output reg [N*OPND_N*SLOT_W-1:0] lv_prev_slot_r1;

  // Pop position of each destination within its class, and the totals
  output reg [N*SLOT_W-1:0] lv_pop_pos_r1;
  output reg [CNT_W-1:0] lv_int_need_r1;
  output reg [CNT_W-1:0] lv_fp_need_r1;

  integer slot;
  integer opnd;
  integer older;
  integer flat;

  always @* begin
    lv_intra_hit_r1  = {(N * OPND_N) {1'b0}};
    lv_intra_slot_r1 = {(N * OPND_N * SLOT_W) {1'b0}};
    lv_prev_hit_r1   = {(N * OPND_N) {1'b0}};
    lv_prev_slot_r1  = {(N * OPND_N * SLOT_W) {1'b0}};

    for (slot = 0; slot < N; slot = slot + 1) begin
      for (opnd = 0; opnd < OPND_N; opnd = opnd + 1) begin
        flat = slot * OPND_N + opnd;

        // Previous group, the youngest writer wins
        for (older = 0; older < N; older = older + 1) begin
          if (lv_opnd_valid_r1[flat] && lv_valid_r2[older] && lv_dst_valid_r2[older] &&
              (lv_dst_class_r2[older] == lv_opnd_class_r1[flat]) &&
              (lv_dst_lreg_r2[older*LV_LREG_W+:LV_LREG_W] ==
               lv_opnd_lreg_r1[flat*LV_LREG_W+:LV_LREG_W])) begin
            lv_prev_hit_r1[flat] = 1'b1;
            lv_prev_slot_r1[flat*SLOT_W+:SLOT_W] = older[SLOT_W-1:0];
          end
        end

        // Older slots of the same group
        for (older = 0; older < slot; older = older + 1) begin
          if (lv_opnd_valid_r1[flat] && lv_valid_r1[older] &&
              lv_opnd_valid_r1[older*OPND_N+DST] &&
              (lv_opnd_class_r1[older*OPND_N+DST] == lv_opnd_class_r1[flat]) &&
              (lv_opnd_lreg_r1[(older*OPND_N+DST)*LV_LREG_W+:LV_LREG_W] ==
               lv_opnd_lreg_r1[flat*LV_LREG_W+:LV_LREG_W])) begin
            lv_intra_hit_r1[flat] = 1'b1;
            lv_intra_slot_r1[flat*SLOT_W+:SLOT_W] = older[SLOT_W-1:0];
          end
        end
      end
    end
  end

  // Free-list pop positions
  always @* begin
    lv_pop_pos_r1  = {(N * SLOT_W) {1'b0}};
    lv_int_need_r1 = {CNT_W{1'b0}};
    lv_fp_need_r1  = {CNT_W{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_pop_pos_r1[slot*SLOT_W+:SLOT_W] =
          lv_opnd_class_r1[slot*OPND_N+DST] ? lv_fp_need_r1 : lv_int_need_r1;
      if (lv_valid_r1[slot] && lv_opnd_valid_r1[slot*OPND_N+DST]) begin
        if (lv_opnd_class_r1[slot*OPND_N+DST]) begin
          lv_fp_need_r1 = lv_fp_need_r1 + 1'b1;
        end else begin
          lv_int_need_r1 = lv_int_need_r1 + 1'b1;
        end
      end
    end
  end

endmodule
