// =============================================================================
// lv_ftq_cmt.v : committed history and return-stack updates
// =============================================================================

module lv_ftq_cmt (
    lv_bred_valid,
    lv_ret_valid,
    lv_ret_pc,
    lv_ret_rvc,
    lv_ret_cfi,
    lv_ret_br_slot,
    lv_ret_taken,
    lv_ret_target,
    lv_ret_false_path,
    lv_ret_role,
    lv_hist_cmt_restore,
    lv_hist_cmt_br,
    lv_hist_cmt_taken,
    lv_hist_cmt_tgt,
    lv_ras_cmt_restore,
    lv_ras_cmt_valid,
    lv_ras_cmt_push,
    lv_ras_cmt_pop,
    lv_ras_cmt_addr
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire lv_bred_valid;

  // Retirement
  input wire [LV_RET_N-1:0] lv_ret_valid;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ret_pc;
  input wire [LV_RET_N-1:0] lv_ret_rvc;
  input wire [LV_RET_N*LV_CFI_W-1:0] lv_ret_cfi;
  input wire [LV_RET_N*LV_SLOT_W-1:0] lv_ret_br_slot;
  input wire [LV_RET_N-1:0] lv_ret_taken;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ret_target;
  input wire [LV_RET_N-1:0] lv_ret_false_path;
  input wire [LV_RET_N*LV_ROLE_W-1:0] lv_ret_role;

  // Committed copies
  output wire lv_hist_cmt_restore;
  output wire [LV_RET_N-1:0] lv_hist_cmt_br;
  output wire [LV_RET_N-1:0] lv_hist_cmt_taken;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;
  output wire lv_ras_cmt_restore;
  output wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  output wire [LV_RET_N-1:0] lv_ras_cmt_push;
  output wire [LV_RET_N-1:0] lv_ras_cmt_pop;
  output wire [LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  integer slot;

  reg [LV_RET_N-1:0] lv_cmt_br;
  reg [LV_RET_N-1:0] lv_cmt_taken;
  reg [LV_RET_N-1:0] lv_cmt_ras;
  reg [LV_RET_N-1:0] lv_cmt_push;
  reg [LV_RET_N-1:0] lv_cmt_pop;
  reg [LV_RET_N*LV_VA_W-1:0] lv_cmt_addr;
  reg [LV_CFI_W-1:0] lv_ret_cfi_one;
  reg lv_ret_true;
  reg lv_ret_guard;
  reg [LV_VA_W-1:0] lv_pc_one;
  reg [LV_VA_W-3:0] lv_pc_inc;

  always @(*) begin
    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      lv_ret_cfi_one = lv_ret_cfi[slot*LV_CFI_W+:LV_CFI_W];
      lv_ret_true = lv_ret_valid[slot] && !lv_ret_false_path[slot];
      lv_ret_guard = (lv_ret_role[slot*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_GUARD);
      lv_cmt_br[slot] = lv_ret_true && !lv_ret_guard && (lv_ret_cfi_one == LV_CFI_BR) &&
          ((lv_ret_br_slot[slot*LV_SLOT_W+:LV_SLOT_W] != LV_SLOT_NONE) || lv_ret_taken[slot]);
      lv_cmt_taken[slot] = lv_ret_true && !lv_ret_guard && lv_ret_taken[slot] &&
          (lv_ret_cfi_one != LV_CFI_NONE);
      lv_cmt_push[slot] = (lv_ret_cfi_one == LV_CFI_CALL) || (lv_ret_cfi_one == LV_CFI_ICALL) ||
          (lv_ret_cfi_one == LV_CFI_SWAP);
      lv_cmt_pop[slot] = (lv_ret_cfi_one == LV_CFI_RET) || (lv_ret_cfi_one == LV_CFI_SWAP);
      lv_cmt_ras[slot] = lv_ret_true && (lv_cmt_push[slot] || lv_cmt_pop[slot]);

      // Return address, with the length only selecting after the increment
      lv_pc_one = lv_ret_pc[slot*LV_VA_W+:LV_VA_W];
      lv_pc_inc = lv_pc_one[LV_VA_W-1:2] + 1'b1;
      if (lv_ret_rvc[slot] && !lv_pc_one[1]) begin
        lv_cmt_addr[slot*LV_VA_W+:LV_VA_W] = {lv_pc_one[LV_VA_W-1:2], 1'b1, lv_pc_one[0]};
      end else if (lv_ret_rvc[slot]) begin
        lv_cmt_addr[slot*LV_VA_W+:LV_VA_W] = {lv_pc_inc, 1'b0, lv_pc_one[0]};
      end else begin
        lv_cmt_addr[slot*LV_VA_W+:LV_VA_W] = {lv_pc_inc, lv_pc_one[1:0]};
      end
    end
  end

  assign lv_hist_cmt_restore = lv_bred_valid;
  assign lv_hist_cmt_br = lv_cmt_br;
  assign lv_hist_cmt_taken = lv_cmt_taken;
  assign lv_hist_cmt_tgt = lv_ret_target;
  assign lv_ras_cmt_restore = lv_bred_valid;
  assign lv_ras_cmt_valid = lv_cmt_ras;
  assign lv_ras_cmt_push = lv_cmt_push;
  assign lv_ras_cmt_pop = lv_cmt_pop;
  assign lv_ras_cmt_addr = lv_cmt_addr;

endmodule
