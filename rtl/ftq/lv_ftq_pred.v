// =============================================================================
// lv_ftq_pred.v : PC register and prediction pipeline p0 to p2
// =============================================================================

module lv_ftq_pred (
    clk,
    rst_n,
    lv_room_p0,
    lv_btb_steal_p0,
    lv_bpd_steal_p0,
    lv_bred_valid,
    lv_ext_valid,
    lv_ext_target,
    lv_alloc_idx_p0,
    lv_flush_all,
    lv_sent_p2,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_bp_path_p0,
    lv_l0_hit_p0,
    lv_l0_slot_p0,
    lv_l0_taken_p0,
    lv_l0_target_p0,
    lv_btb_hit_p1,
    lv_btb_slot_p1,
    lv_btb_target_p1,
    lv_btb_meta_p1,
    lv_bpd_taken_p1,
    lv_bpd_taken_p2,
    lv_pred_noshift_p2,
    lv_ras_top_p2,
    lv_ind_hit_p2,
    lv_ind_target_p2,
    lv_p0_end,
    lv_p0_taken,
    lv_p0_tslot,
    lv_p0_target,
    lv_p0_slot,
    lv_p0_straddle,
    lv_live_p1,
    lv_idx_p1,
    lv_p1_end,
    lv_p1_taken,
    lv_p1_tslot,
    lv_p1_target,
    lv_p1_slot,
    lv_over_p1,
    lv_live_p2,
    lv_idx_p2,
    lv_p2_end,
    lv_p2_taken,
    lv_p2_tslot,
    lv_p2_target,
    lv_p2_shift,
    lv_over_p2,
    lv_refetch_p2,
    lv_meta_p2,
    lv_hist_shift_p2,
    lv_hist_bits_p2,
    lv_hist_path_valid_p2,
    lv_hist_path_tgt_p2,
    lv_ras_push_p2,
    lv_ras_pop_p2,
    lv_ras_addr_p2,
    lv_l0_wr_valid,
    lv_l0_wr_pc,
    lv_l0_wr_slot,
    lv_l0_wr_taken,
    lv_l0_wr_target,
    lv_pred_force_p2,
    lv_pred_guard_dir_p2,
    lv_pred_guard_tgt_p2,
    lv_pred_jcand_p2,
    lv_pred_jtarget_p2,
    lv_pred_gmoved_p2,
    lv_pred_jmoved_p2,
    lv_blk_upd_p2,
    lv_blk_final_p2,
    lv_blk_slot_p1,
    lv_blk_tgts_p1,
    lv_fix_valid_p2,
    lv_fix_end_p2,
    lv_fix_taken_p2,
    lv_fix_target_p2
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam META_W = LV_BTB_META_W + LV_FB_SLOTS * LV_VA_W + LV_PATH_W + 1;
  localparam PAGE_OFF_W = 12;

  input wire clk;
  input wire rst_n;

  // Issue conditions and redirects from arbitration
  input wire lv_room_p0;
  input wire lv_btb_steal_p0;
  input wire lv_bpd_steal_p0;
  input wire lv_bred_valid;
  input wire lv_ext_valid;
  input wire [LV_VA_W-1:0] lv_ext_target;
  input wire [LV_FTQ_IDX_W-1:0] lv_alloc_idx_p0;
  input wire lv_flush_all;
  input wire lv_sent_p2;

  // Tables
  output wire lv_bp_valid_p0;
  output wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_PATH_W-1:0] lv_bp_path_p0;
  input wire lv_l0_hit_p0;
  input wire [SLOTS_W-1:0] lv_l0_slot_p0;
  input wire [LV_FB_SLOTS-1:0] lv_l0_taken_p0;
  input wire [LV_VA_W-1:0] lv_l0_target_p0;
  input wire lv_btb_hit_p1;
  input wire [SLOTS_W-1:0] lv_btb_slot_p1;
  input wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_btb_target_p1;
  input wire [LV_BTB_META_W-1:0] lv_btb_meta_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  input wire [LV_VA_W-1:0] lv_ras_top_p2;
  input wire lv_ind_hit_p2;
  input wire [LV_VA_W-1:0] lv_ind_target_p2;

  // Entry written in p0
  output wire [LV_FB_END_W-1:0] lv_p0_end;
  output wire lv_p0_taken;
  output wire lv_p0_tslot;
  output wire [LV_VA_W-1:0] lv_p0_target;
  output wire [SLOTS_W-1:0] lv_p0_slot;
  output wire lv_p0_straddle;

  // Entry rewritten in p1
  output reg lv_live_p1;
  output reg [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  output wire [LV_FB_END_W-1:0] lv_p1_end;
  output wire lv_p1_taken;
  output wire lv_p1_tslot;
  output wire [LV_VA_W-1:0] lv_p1_target;
  output wire [SLOTS_W-1:0] lv_p1_slot;
  output wire lv_over_p1;

  // Entry rewritten in p2
  output reg lv_live_p2;
  output reg [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  output wire [LV_FB_END_W-1:0] lv_p2_end;
  output wire lv_p2_taken;
  output wire lv_p2_tslot;
  output wire [LV_VA_W-1:0] lv_p2_target;
  output wire [LV_FB_SLOTS-1:0] lv_p2_shift;
  output wire lv_over_p2;
  output wire lv_refetch_p2;
  output wire [META_W-1:0] lv_meta_p2;

  // History and return stack update
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  output wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  output wire lv_hist_path_valid_p2;
  output wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  output wire lv_ras_push_p2;
  output wire lv_ras_pop_p2;
  output wire [LV_VA_W-1:0] lv_ras_addr_p2;

  // L0 fill
  output wire lv_l0_wr_valid;
  output wire [LV_VA_W-1:0] lv_l0_wr_pc;
  output wire [SLOTS_W-1:0] lv_l0_wr_slot;
  output wire [LV_FB_SLOTS-1:0] lv_l0_wr_taken;
  output wire [LV_VA_W-1:0] lv_l0_wr_target;

  // Predication steering of the p2 block
  input wire [LV_FB_SLOTS-1:0] lv_pred_force_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  input wire [LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  input wire [LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  input wire [LV_VA_W-1:0] lv_pred_jtarget_p2;
  input wire lv_pred_gmoved_p2;
  input wire lv_pred_jmoved_p2;
  output wire lv_blk_upd_p2;
  output wire lv_blk_final_p2;
  output wire [SLOTS_W-1:0] lv_blk_slot_p1;
  output wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_blk_tgts_p1;

  // p2 change of a block that fetch has already taken, applied by the aligner
  output wire lv_fix_valid_p2;
  output wire [LV_FB_END_W-1:0] lv_fix_end_p2;
  output wire lv_fix_taken_p2;
  output wire [LV_VA_W-1:0] lv_fix_target_p2;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function is_jump;
    input [LV_CFI_W-1:0] cfi;
    begin
      is_jump = (cfi != LV_CFI_NONE) && (cfi != LV_CFI_BR);
    end
  endfunction

  // Invalidate slots that lie past the page, have no type or break the order
  function [SLOTS_W-1:0] slot_clean;
    input [SLOTS_W-1:0] slots;
    input [LV_FB_END_W-1:0] limit;
    reg [LV_SI_W-1:0] first;
    reg [LV_SI_W-1:0] second;
    begin
      first = slots[0+:LV_SI_W];
      second = slots[LV_SI_W+:LV_SI_W];
      first[LV_SI_VALID] = first[LV_SI_VALID] && (first[LV_SI_CFI_HI:LV_SI_CFI_LO] != LV_CFI_NONE) &&
          ({1'b0, first[LV_SI_OFF_HI:LV_SI_OFF_LO]} < limit);
      second[LV_SI_VALID] = second[LV_SI_VALID] &&
          (second[LV_SI_CFI_HI:LV_SI_CFI_LO] != LV_CFI_NONE) &&
          ({1'b0, second[LV_SI_OFF_HI:LV_SI_OFF_LO]} < limit) &&
          (!first[LV_SI_VALID] || (second[LV_SI_OFF_HI:LV_SI_OFF_LO] > first[LV_SI_OFF_HI:LV_SI_OFF_LO]));
      slot_clean = {second, first};
    end
  endfunction

  function [LV_FB_END_W-1:0] slot_end;
    input [LV_SI_W-1:0] slot;
    begin
      slot_end = {1'b0, slot[LV_SI_OFF_HI:LV_SI_OFF_LO]} + (slot[LV_SI_RVC] ? 5'd1 : 5'd2);
    end
  endfunction

  // ===========================================================================
  // PC register and p0
  // ===========================================================================

  reg lv_run_q;
  reg [LV_VA_W-1:0] lv_pc_q;
  reg [1:0] lv_since_q;
  reg lv_edge_q;

  wire lv_issue_p0 = lv_run_q && lv_room_p0 && !lv_btb_steal_p0 && !lv_bpd_steal_p0;

  // Predication does not steer the first block after a full flush once it is
  // sent, nor the second when the first starts at the last halfword of a page,
  // because a steered block that was sent is fetched again.
  wire lv_fresh_p0 = (lv_since_q == 2'd0) || ((lv_since_q == 2'd1) && lv_edge_q);

  assign lv_bp_valid_p0 = lv_issue_p0;
  assign lv_bp_pc_p0 = lv_pc_q;

  // Fall-through stops at the page end
  wire [PAGE_OFF_W-2:0] lv_page_hw_p0 = lv_pc_q[PAGE_OFF_W-1:1];
  wire lv_page_tail_p0 = (lv_page_hw_p0[PAGE_OFF_W-2:LV_FB_HW_W] == {(PAGE_OFF_W - 1 - LV_FB_HW_W) {1'b1}}) &&
      (lv_page_hw_p0[LV_FB_HW_W-1:0] != {LV_FB_HW_W{1'b0}});
  wire [LV_FB_END_W-1:0] lv_ft_end_p0 = lv_page_tail_p0 ?
      (LV_FB_HW[LV_FB_END_W-1:0] - {1'b0, lv_page_hw_p0[LV_FB_HW_W-1:0]}) : LV_FB_HW[LV_FB_END_W-1:0];
  wire [LV_VA_W-1:0] lv_ft_pc_p0 = lv_pc_q + {{(LV_VA_W - LV_FB_END_W - 1) {1'b0}}, lv_ft_end_p0, 1'b0};

  // L0 quick prediction
  wire [SLOTS_W-1:0] lv_l0_clean_p0 = slot_clean(lv_l0_slot_p0, lv_ft_end_p0);
  wire [LV_SI_W-1:0] lv_l0_first_p0 = lv_l0_clean_p0[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_l0_second_p0 = lv_l0_clean_p0[LV_SI_W+:LV_SI_W];
  wire lv_l0_end0_p0 = lv_l0_first_p0[LV_SI_VALID] && (is_jump(
      lv_l0_first_p0[LV_SI_CFI_HI:LV_SI_CFI_LO]
  ) || lv_l0_taken_p0[0]);
  wire lv_l0_end1_p0 = lv_l0_second_p0[LV_SI_VALID] && (is_jump(
      lv_l0_second_p0[LV_SI_CFI_HI:LV_SI_CFI_LO]
  ) || lv_l0_taken_p0[1]);

  assign lv_p0_slot = lv_l0_hit_p0 ? lv_l0_clean_p0 : {SLOTS_W{1'b0}};
  assign lv_p0_taken = lv_l0_hit_p0 && (lv_l0_end0_p0 || lv_l0_end1_p0);
  assign lv_p0_tslot = !lv_l0_end0_p0;
  assign lv_p0_target = lv_l0_target_p0;
  assign lv_p0_end = !lv_p0_taken ? lv_ft_end_p0 : (lv_l0_end0_p0 ? slot_end(
      lv_l0_first_p0
  ) : slot_end(
      lv_l0_second_p0
  ));

  // The block straddles when it ends at a 32-bit slot on the last halfword
  // before the fall-through end. Each slot is checked on its own, so that the
  // end adder stays out of the fetch request.
  wire [LV_FB_END_W-1:0] lv_ft_last_p0 = lv_ft_end_p0 - 1'b1;
  wire lv_l0_cross0_p0 = !lv_l0_first_p0[LV_SI_RVC] &&
      ({1'b0, lv_l0_first_p0[LV_SI_OFF_HI:LV_SI_OFF_LO]} == lv_ft_last_p0);
  wire lv_l0_cross1_p0 = !lv_l0_second_p0[LV_SI_RVC] &&
      ({1'b0, lv_l0_second_p0[LV_SI_OFF_HI:LV_SI_OFF_LO]} == lv_ft_last_p0);

  assign lv_p0_straddle = lv_l0_hit_p0 &&
      (lv_l0_end0_p0 ? lv_l0_cross0_p0 : (lv_l0_end1_p0 && lv_l0_cross1_p0));

  // ===========================================================================
  // p1, main BTB and bimodal
  // ===========================================================================

  reg [LV_VA_W-1:0] lv_pc_p1;
  reg [LV_VA_W-1:0] lv_ft_pc_p1;
  reg [LV_FB_END_W-1:0] lv_ft_end_p1;
  reg [LV_FB_END_W-1:0] lv_q_end_p1;
  reg lv_q_taken_p1;
  reg lv_q_tslot_p1;
  reg [LV_VA_W-1:0] lv_q_target_p1;
  reg [SLOTS_W-1:0] lv_q_slot_p1;
  reg [LV_PATH_W-1:0] lv_path_p1;

  wire [SLOTS_W-1:0] lv_btb_clean_p1 = slot_clean(lv_btb_slot_p1, lv_ft_end_p1);
  wire [LV_SI_W-1:0] lv_btb_first_p1 = lv_btb_clean_p1[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_btb_second_p1 = lv_btb_clean_p1[LV_SI_W+:LV_SI_W];

  wire [LV_VA_W-1:0] lv_btb_target0_p1 = lv_btb_target_p1[0+:LV_VA_W];
  wire [LV_VA_W-1:0] lv_btb_target1_p1 = lv_btb_target_p1[LV_VA_W+:LV_VA_W];
  wire [LV_FB_SLOTS-1:0] lv_bim_taken_p1 = lv_bpd_taken_p1;

  wire lv_b_end0_p1 = lv_btb_first_p1[LV_SI_VALID] && (is_jump(
      lv_btb_first_p1[LV_SI_CFI_HI:LV_SI_CFI_LO]
  ) || lv_bim_taken_p1[0]);
  wire lv_b_end1_p1 = lv_btb_second_p1[LV_SI_VALID] && (is_jump(
      lv_btb_second_p1[LV_SI_CFI_HI:LV_SI_CFI_LO]
  ) || lv_bim_taken_p1[1]);
  wire lv_b_taken_p1 = lv_b_end0_p1 || lv_b_end1_p1;
  wire lv_b_tslot_p1 = !lv_b_end0_p1;
  wire [LV_VA_W-1:0] lv_b_target_p1 = lv_b_end0_p1 ? lv_btb_target0_p1 : lv_btb_target1_p1;
  wire [LV_FB_END_W-1:0] lv_b_end_p1 = !lv_b_taken_p1 ? lv_ft_end_p1 : (lv_b_end0_p1 ? slot_end(
      lv_btb_first_p1
  ) : slot_end(
      lv_btb_second_p1
  ));

  // Without a main BTB hit the quick prediction stands
  assign lv_p1_slot = lv_btb_hit_p1 ? lv_btb_clean_p1 : lv_q_slot_p1;
  assign lv_p1_taken = lv_btb_hit_p1 ? lv_b_taken_p1 : lv_q_taken_p1;
  assign lv_p1_tslot = lv_btb_hit_p1 ? lv_b_tslot_p1 : lv_q_tslot_p1;
  assign lv_p1_target = lv_btb_hit_p1 ? lv_b_target_p1 : lv_q_target_p1;
  assign lv_p1_end = lv_btb_hit_p1 ? lv_b_end_p1 : lv_q_end_p1;

  wire lv_diff_p1 = lv_btb_hit_p1 && ((lv_b_taken_p1 != lv_q_taken_p1) ||
      (lv_b_taken_p1 && ((lv_b_end_p1 != lv_q_end_p1) || (lv_b_target_p1 != lv_q_target_p1))));

  wire [LV_VA_W-1:0] lv_next_p1 = lv_p1_taken ? lv_p1_target : lv_ft_pc_p1;

  // Slot targets that p2 starts from, also registered by the predication unit
  wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_tgts_p1 = lv_btb_hit_p1 ? {lv_btb_target1_p1, lv_btb_target0_p1} :
      {2{lv_q_target_p1}};

  // The fill leaves from registers one cycle after p1, so that the main BTB
  // answer and the L0 entry choice fall in different cycles
  reg lv_fill_p2;
  reg [LV_VA_W-1:0] lv_fill_pc_p2;
  reg [SLOTS_W-1:0] lv_fill_slot_p2;
  reg [LV_FB_SLOTS-1:0] lv_fill_taken_p2;
  reg [LV_VA_W-1:0] lv_fill_target_p2;

  assign lv_l0_wr_valid  = lv_fill_p2;
  assign lv_l0_wr_pc     = lv_fill_pc_p2;
  assign lv_l0_wr_slot   = lv_fill_slot_p2;
  assign lv_l0_wr_taken  = lv_fill_taken_p2;
  assign lv_l0_wr_target = lv_fill_target_p2;

  // ===========================================================================
  // p2, final direction, return stack and indirect target
  // ===========================================================================

  reg [LV_VA_W-1:0] lv_pc_p2;
  reg [LV_VA_W-1:0] lv_ft_pc_p2;
  reg [LV_FB_END_W-1:0] lv_ft_end_p2;
  reg [LV_FB_END_W-1:0] lv_q_end_p2;
  reg lv_q_taken_p2;
  reg lv_q_tslot_p2;
  reg [LV_VA_W-1:0] lv_q_target_p2;
  reg [SLOTS_W-1:0] lv_q_slot_p2;
  reg [LV_FB_SLOTS*LV_VA_W-1:0] lv_tgts_p2;
  reg [LV_BTB_META_W-1:0] lv_btb_meta_p2;
  reg [LV_PATH_W-1:0] lv_path_p2;
  reg lv_btb_hit_p2;

  wire [LV_SI_W-1:0] lv_first_p2 = lv_q_slot_p2[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_second_p2 = lv_q_slot_p2[LV_SI_W+:LV_SI_W];
  wire [LV_CFI_W-1:0] lv_cfi0_p2 = lv_first_p2[LV_SI_CFI_HI:LV_SI_CFI_LO];
  wire [LV_CFI_W-1:0] lv_cfi1_p2 = lv_second_p2[LV_SI_CFI_HI:LV_SI_CFI_LO];

  // Address after the p1 end, from registers
  wire [LV_VA_W-1:0] lv_q_ft_pc_p2 = lv_pc_p2 + {{(LV_VA_W - LV_FB_END_W - 1) {1'b0}}, lv_q_end_p2, 1'b0};

  reg lv_fresh_p1;
  reg lv_fresh_p2;
  wire lv_hold_p2 = lv_fresh_p2 && lv_sent_p2;

  // A predicated guard takes its forced direction
  wire [LV_FB_SLOTS-1:0] lv_force_p2 = lv_pred_force_p2 & {LV_FB_SLOTS{!lv_hold_p2}};
  wire [LV_FB_SLOTS-1:0] lv_dir_p2 = (lv_bpd_taken_p2 & ~lv_force_p2) |
      (lv_pred_guard_dir_p2 & lv_force_p2);
  wire lv_f_end0_p2 = lv_first_p2[LV_SI_VALID] && (is_jump(lv_cfi0_p2) || lv_dir_p2[0]);
  wire lv_f_end1_p2 = lv_second_p2[LV_SI_VALID] && (is_jump(lv_cfi1_p2) || lv_dir_p2[1]);
  wire lv_f_taken_p2 = lv_f_end0_p2 || lv_f_end1_p2;
  wire lv_f_tslot_p2 = !lv_f_end0_p2;
  // Each slot works out its target and its compare with the p1 target, and
  // the ending slot, which the forced direction can change late in the
  // cycle, only selects among them. Predication compares its jumper and guard
  // targets with the p1 target itself, so that a late substitution only
  // selects a compare result.
  function [LV_VA_W-1:0] slot_target;
    input [LV_CFI_W-1:0] cfi;
    input [LV_VA_W-1:0] btb_target;
    input [LV_VA_W-1:0] ras_top;
    input ind_hit;
    input [LV_VA_W-1:0] ind_target;
    begin
      case (cfi)
        LV_CFI_RET, LV_CFI_SWAP: slot_target = ras_top;
        LV_CFI_JALR, LV_CFI_ICALL: slot_target = ind_hit ? ind_target : btb_target;
        default: slot_target = btb_target;
      endcase
    end
  endfunction

  function slot_moved;
    input [LV_CFI_W-1:0] cfi;
    input btb_moved;
    input ras_moved;
    input ind_hit;
    input ind_moved;
    begin
      case (cfi)
        LV_CFI_RET, LV_CFI_SWAP: slot_moved = ras_moved;
        LV_CFI_JALR, LV_CFI_ICALL: slot_moved = ind_hit ? ind_moved : btb_moved;
        default: slot_moved = btb_moved;
      endcase
    end
  endfunction

  wire [LV_VA_W-1:0] lv_table0_p2 = slot_target(
      lv_cfi0_p2, lv_tgts_p2[0+:LV_VA_W], lv_ras_top_p2, lv_ind_hit_p2, lv_ind_target_p2
  );
  wire [LV_VA_W-1:0] lv_table1_p2 = slot_target(
      lv_cfi1_p2, lv_tgts_p2[LV_VA_W+:LV_VA_W], lv_ras_top_p2, lv_ind_hit_p2, lv_ind_target_p2
  );

  // Compares with the p1 target
  wire lv_btb0_moved_p2 = lv_tgts_p2[0+:LV_VA_W] != lv_q_target_p2;
  wire lv_btb1_moved_p2 = lv_tgts_p2[LV_VA_W+:LV_VA_W] != lv_q_target_p2;
  wire lv_ras_moved_p2 = lv_ras_top_p2 != lv_q_target_p2;
  wire lv_ind_moved_p2 = lv_ind_target_p2 != lv_q_target_p2;
  wire lv_table0_moved_p2 = slot_moved(
      lv_cfi0_p2, lv_btb0_moved_p2, lv_ras_moved_p2, lv_ind_hit_p2, lv_ind_moved_p2
  );
  wire lv_table1_moved_p2 = slot_moved(
      lv_cfi1_p2, lv_btb1_moved_p2, lv_ras_moved_p2, lv_ind_hit_p2, lv_ind_moved_p2
  );

  // A jumper takes the jumper target and a guard predicted taken the guard target
  wire [LV_VA_W-1:0] lv_target0_p2 = lv_pred_jcand_p2[0] ? lv_pred_jtarget_p2 :
      (lv_pred_guard_dir_p2[0] ? lv_pred_guard_tgt_p2 : lv_table0_p2);
  wire [LV_VA_W-1:0] lv_target1_p2 = lv_pred_jcand_p2[1] ? lv_pred_jtarget_p2 :
      (lv_pred_guard_dir_p2[1] ? lv_pred_guard_tgt_p2 : lv_table1_p2);
  wire lv_moved0_p2 = lv_pred_jcand_p2[0] ? lv_pred_jmoved_p2 :
      (lv_pred_guard_dir_p2[0] ? lv_pred_gmoved_p2 : lv_table0_moved_p2);
  wire lv_moved1_p2 = lv_pred_jcand_p2[1] ? lv_pred_jmoved_p2 :
      (lv_pred_guard_dir_p2[1] ? lv_pred_gmoved_p2 : lv_table1_moved_p2);

  wire [LV_VA_W-1:0] lv_f_target_p2 = lv_f_tslot_p2 ? lv_target1_p2 : lv_target0_p2;

  wire [LV_FB_END_W-1:0] lv_f_end_p2 = !lv_f_taken_p2 ? lv_ft_end_p2 : (lv_f_end0_p2 ? slot_end(
      lv_first_p2
  ) : slot_end(
      lv_second_p2
  ));

  // The prediction differs from p1, worked out for each ending slot
  wire lv_diff0_p2 = !lv_q_taken_p2 || lv_q_tslot_p2 || lv_moved0_p2;
  wire lv_diff1_p2 = !lv_q_taken_p2 || !lv_q_tslot_p2 || lv_moved1_p2;
  wire lv_diff_p2 = lv_f_end0_p2 ? lv_diff0_p2 : (lv_f_end1_p2 ? lv_diff1_p2 : lv_q_taken_p2);

  // The aligner read the region fields of a block already fetched before
  // predication decided on it in p2, so a guard or jumper there refetches it.
  // So does a change that ends the block at a 32-bit slot in its last
  // halfword, which the aligner holds for the next block and can not end the
  // block with. Any other change of a fetched block is applied where it is.
  wire lv_steer_p2 = (|lv_force_p2) || (|lv_pred_jcand_p2);
  wire lv_past0_p2 = slot_end(lv_first_p2) > lv_ft_end_p2;
  wire lv_past1_p2 = slot_end(lv_second_p2) > lv_ft_end_p2;
  wire lv_past_p2 = (lv_f_end0_p2 ? lv_past0_p2 : (lv_f_end1_p2 && lv_past1_p2)) ||
      (lv_q_taken_p2 && (lv_q_end_p2 > lv_ft_end_p2));
  wire lv_inplace_p2 = lv_sent_p2 && !lv_steer_p2 && !lv_past_p2;

  // The first block after a full flush keeps its p1 prediction rather than be
  // fetched again, which would break the redirect-latency bound
  wire lv_keep_p2 = lv_hold_p2 && lv_past_p2;

  // A fetched block that p2 no longer ends at its p1 taken slot ends there
  // not taken. Its bytes past that slot are dropped in fetch and come again
  // as the next block.
  wire lv_split_p2 = lv_inplace_p2 && lv_q_taken_p2 &&
      (!lv_f_taken_p2 || (lv_f_tslot_p2 && !lv_q_tslot_p2));

  assign lv_p2_taken  = lv_keep_p2 ? lv_q_taken_p2 : (lv_f_taken_p2 && !lv_split_p2);
  assign lv_p2_tslot  = (lv_split_p2 || lv_keep_p2) ? lv_q_tslot_p2 : lv_f_tslot_p2;
  assign lv_p2_target = lv_keep_p2 ? lv_q_target_p2 : lv_split_p2 ? lv_q_ft_pc_p2 : lv_f_target_p2;
  assign lv_p2_end    = (lv_split_p2 || lv_keep_p2) ? lv_q_end_p2 : lv_f_end_p2;

  // Conditional slots up to and including the ending slot shift, except a
  // predicated guard
  wire lv_cond0_p2 = lv_first_p2[LV_SI_VALID] && (lv_cfi0_p2 == LV_CFI_BR);
  wire lv_cond1_p2 = lv_second_p2[LV_SI_VALID] && (lv_cfi1_p2 == LV_CFI_BR);
  wire lv_end_slot0_p2 = (lv_p2_taken || lv_split_p2) && !lv_p2_tslot;

  assign lv_p2_shift = {lv_cond1_p2 && !lv_end_slot0_p2, lv_cond0_p2} & ~lv_pred_noshift_p2;

  wire lv_upd_p2 = lv_live_p2 && !lv_ext_valid;
  wire [1:0] lv_shift_count_p2 = {1'b0, lv_p2_shift[0]} + {1'b0, lv_p2_shift[1]};
  wire lv_dir0_p2 = lv_p2_taken && !lv_p2_tslot;
  wire lv_dir1_p2 = lv_p2_taken && lv_p2_tslot;
  wire lv_one_bit_p2 = (lv_p2_shift[0] && lv_dir0_p2) || (lv_p2_shift[1] && lv_dir1_p2);
  wire lv_end_quiet_p2 = lv_pred_noshift_p2[lv_p2_tslot];

  assign lv_hist_shift_p2 = lv_upd_p2 ? lv_shift_count_p2 : 2'd0;
  assign lv_hist_bits_p2 = (&lv_p2_shift) ? {lv_dir1_p2, 1'b0} : {1'b0, lv_one_bit_p2};
  assign lv_hist_path_valid_p2 = lv_upd_p2 && lv_p2_taken && !lv_end_quiet_p2;
  assign lv_hist_path_tgt_p2 = lv_p2_target;

  wire [ LV_SI_W-1:0] lv_tslot_desc_p2 = lv_p2_tslot ? lv_second_p2 : lv_first_p2;
  wire [LV_CFI_W-1:0] lv_tcfi_p2 = lv_tslot_desc_p2[LV_SI_CFI_HI:LV_SI_CFI_LO];

  // A swap pops, then pushes its own return address
  assign lv_ras_push_p2 = lv_upd_p2 && lv_p2_taken &&
      ((lv_tcfi_p2 == LV_CFI_CALL) || (lv_tcfi_p2 == LV_CFI_ICALL) || (lv_tcfi_p2 == LV_CFI_SWAP));
  assign lv_ras_pop_p2 = lv_upd_p2 && lv_p2_taken && ((lv_tcfi_p2 == LV_CFI_RET) || (lv_tcfi_p2 == LV_CFI_SWAP));
  assign lv_ras_addr_p2 = lv_pc_p2 + {{(LV_VA_W - LV_FB_END_W - 1) {1'b0}}, slot_end(
      lv_tslot_desc_p2
  ), 1'b0};

  assign lv_meta_p2 = {lv_btb_hit_p2, lv_path_p2, lv_tgts_p2, lv_btb_meta_p2};

  assign lv_blk_upd_p2 = lv_upd_p2;
  assign lv_blk_final_p2 = !lv_hold_p2;
  assign lv_blk_slot_p1 = lv_p1_slot;
  assign lv_blk_tgts_p1 = lv_tgts_p1;

  // ===========================================================================
  // Overrides
  // ===========================================================================

  assign lv_over_p2 = lv_live_p2 && !lv_ext_valid && !lv_keep_p2 &&
      (lv_diff_p2 || (lv_sent_p2 && lv_steer_p2));
  assign lv_refetch_p2 = lv_over_p2 && lv_sent_p2 && !lv_inplace_p2;
  assign lv_over_p1 = lv_live_p1 && !lv_ext_valid && !lv_over_p2 && lv_diff_p1;

  wire [LV_VA_W-1:0] lv_next_p2 = (lv_p2_taken || lv_split_p2) ? lv_p2_target : lv_ft_pc_p2;

  assign lv_fix_valid_p2  = lv_over_p2 && lv_inplace_p2;
  assign lv_fix_end_p2    = lv_p2_end;
  assign lv_fix_taken_p2  = lv_p2_taken;
  assign lv_fix_target_p2 = lv_p2_target;

  // ===========================================================================
  // Next PC
  // ===========================================================================

  // The L0 direction settles last, so it selects its target against a next PC
  // chosen from everything else
  wire lv_jump_p0 = lv_issue_p0 && lv_p0_taken && !lv_ext_valid && !lv_over_p2 && !lv_over_p1;
  reg [LV_VA_W-1:0] lv_pc_other_p0;

  always @(*) begin
    if (lv_ext_valid) begin
      lv_pc_other_p0 = lv_ext_target;
    end else if (lv_over_p2) begin
      lv_pc_other_p0 = lv_next_p2;
    end else if (lv_over_p1) begin
      lv_pc_other_p0 = lv_next_p1;
    end else if (lv_issue_p0) begin
      lv_pc_other_p0 = lv_ft_pc_p0;
    end else begin
      lv_pc_other_p0 = lv_pc_q;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_run_q   <= 1'b0;
      lv_pc_q    <= {LV_VA_W{1'b0}};
      lv_live_p1 <= 1'b0;
      lv_live_p2 <= 1'b0;
      lv_idx_p1  <= {LV_FTQ_IDX_W{1'b0}};
      lv_idx_p2  <= {LV_FTQ_IDX_W{1'b0}};
    end else begin
      if (lv_bred_valid) begin
        lv_run_q <= 1'b1;
      end

      if (lv_jump_p0) begin
        lv_pc_q <= lv_p0_target;
      end else begin
        lv_pc_q <= lv_pc_other_p0;
      end

      lv_live_p1 <= lv_issue_p0 && !lv_ext_valid && !lv_over_p2 && !lv_over_p1;
      lv_live_p2 <= lv_live_p1 && !lv_ext_valid && !lv_over_p2;
      lv_idx_p1  <= lv_alloc_idx_p0;
      lv_idx_p2  <= lv_idx_p1;
    end
  end

  // L0 fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fill_p2 <= 1'b0;
    end else begin
      lv_fill_p2 <= lv_live_p1 && lv_diff_p1;
    end
  end

  always @(posedge clk) begin
    lv_fill_pc_p2     <= lv_pc_p1;
    lv_fill_slot_p2   <= lv_btb_clean_p1;
    lv_fill_taken_p2  <= {lv_b_end1_p1, lv_b_end0_p1};
    lv_fill_target_p2 <= lv_b_target_p1;
  end

  // Issues since the last full flush, up to two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_since_q  <= 2'd0;
      lv_edge_q   <= 1'b0;
      lv_fresh_p1 <= 1'b0;
      lv_fresh_p2 <= 1'b0;
    end else begin
      if (lv_flush_all) begin
        lv_since_q <= 2'd0;
      end else if (lv_issue_p0 && (lv_since_q != 2'd2)) begin
        lv_since_q <= lv_since_q + 2'd1;
      end
      if (lv_issue_p0 && (lv_since_q == 2'd0)) begin
        lv_edge_q <= &lv_page_hw_p0;
      end
      lv_fresh_p1 <= lv_fresh_p0;
      lv_fresh_p2 <= lv_fresh_p1;
    end
  end

  // Pipeline data, qualified by the live bits
  always @(posedge clk) begin
    lv_pc_p1       <= lv_pc_q;
    lv_ft_pc_p1    <= lv_ft_pc_p0;
    lv_ft_end_p1   <= lv_ft_end_p0;
    lv_q_end_p1    <= lv_p0_end;
    lv_q_taken_p1  <= lv_p0_taken;
    lv_q_tslot_p1  <= lv_p0_tslot;
    lv_q_target_p1 <= lv_p0_target;
    lv_q_slot_p1   <= lv_p0_slot;
    lv_path_p1     <= lv_bp_path_p0;

    lv_pc_p2       <= lv_pc_p1;
    lv_ft_pc_p2    <= lv_ft_pc_p1;
    lv_ft_end_p2   <= lv_ft_end_p1;
    lv_q_end_p2    <= lv_p1_end;
    lv_q_taken_p2  <= lv_p1_taken;
    lv_q_tslot_p2  <= lv_p1_tslot;
    lv_q_target_p2 <= lv_p1_target;
    lv_q_slot_p2   <= lv_p1_slot;
    lv_tgts_p2     <= lv_tgts_p1;
    lv_btb_meta_p2 <= lv_btb_meta_p1;
    lv_path_p2     <= lv_path_p1;
    lv_btb_hit_p2  <= lv_btb_hit_p1;
  end

endmodule
