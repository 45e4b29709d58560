// =============================================================================
// lv_pred_snap.v : PC and role of checkpointed micro-ops
// =============================================================================

module lv_pred_snap (
    clk,
    rst_n,
    lv_flush_all,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_pc,
    lv_dis_cfi,
    lv_dis_ckpt_valid,
    lv_dis_ckpt,
    lv_dis_role,
    lv_dis_tq_valid,
    lv_res_ckpt,
    lv_res_tq_valid,
    lv_res_pc,
    lv_res_cond,
    lv_res_guard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam R = LV_RES_N;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;

  // Dispatch transfer
  input wire lv_dis_valid;
  input wire lv_dis_ready;
  input wire [N-1:0] lv_dis_slot_valid;
  input wire [N*LV_VA_W-1:0] lv_dis_pc;
  input wire [N*LV_CFI_W-1:0] lv_dis_cfi;
  input wire [N-1:0] lv_dis_ckpt_valid;
  input wire [N*LV_CKPT_IDX_W-1:0] lv_dis_ckpt;
  input wire [N*LV_ROLE_W-1:0] lv_dis_role;
  input wire [N-1:0] lv_dis_tq_valid;

  // Resolution slots
  input wire [R*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  output wire [R-1:0] lv_res_tq_valid;
  output wire [R*LV_VA_W-1:0] lv_res_pc;
  output wire [R-1:0] lv_res_cond;
  output wire [R-1:0] lv_res_guard;

  reg [LV_VA_W-1:0] lv_snap_pc_q[0:LV_CKPT_N-1];
  reg [LV_CKPT_N-1:0] lv_snap_cond_q;
  reg [LV_CKPT_N-1:0] lv_snap_guard_q;
  reg [LV_CKPT_N-1:0] lv_snap_tq_q;

  // No transfer happens in a full-flush cycle
  wire lv_xfer = lv_dis_valid && lv_dis_ready && !lv_flush_all;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_snap_cond_q  <= {LV_CKPT_N{1'b0}};
      lv_snap_guard_q <= {LV_CKPT_N{1'b0}};
      lv_snap_tq_q    <= {LV_CKPT_N{1'b0}};
      for (i = 0; i < LV_CKPT_N; i = i + 1) begin
        lv_snap_pc_q[i] <= {LV_VA_W{1'b0}};
      end
    end else if (lv_xfer) begin
      for (i = 0; i < N; i = i + 1) begin
        if (lv_dis_slot_valid[i] && lv_dis_ckpt_valid[i]) begin
          lv_snap_pc_q[lv_dis_ckpt[i*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]] <= lv_dis_pc[i*LV_VA_W+:LV_VA_W];
          lv_snap_cond_q[lv_dis_ckpt[i*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]] <=
              lv_dis_cfi[i*LV_CFI_W+:LV_CFI_W] == LV_CFI_BR;
          lv_snap_guard_q[lv_dis_ckpt[i*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]] <=
              lv_dis_role[i*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_GUARD;
          lv_snap_tq_q[lv_dis_ckpt[i*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]] <= lv_dis_tq_valid[i];
        end
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < R; s = s + 1) begin : g_res
      wire [LV_CKPT_IDX_W-1:0] lv_ck = lv_res_ckpt[s*LV_CKPT_IDX_W+:LV_CKPT_IDX_W];
      assign lv_res_pc[s*LV_VA_W+:LV_VA_W] = lv_snap_pc_q[lv_ck];
      assign lv_res_cond[s] = lv_snap_cond_q[lv_ck];
      assign lv_res_guard[s] = lv_snap_guard_q[lv_ck];
      assign lv_res_tq_valid[s] = lv_snap_tq_q[lv_ck];
    end
  endgenerate

endmodule
