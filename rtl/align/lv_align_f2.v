// =============================================================================
// lv_align_f2.v : f2 predecode, straddle join and predecode check
// =============================================================================

module lv_align_f2 (
    lv_active_f2,
    lv_pc_f2,
    lv_idx_f2,
    lv_data_f2,
    lv_flt_f2,
    lv_flt_hw_f2,
    lv_end_f2,
    lv_taken_f2,
    lv_tslot_f2,
    lv_target_f2,
    lv_slot_f2,
    lv_rgn_jumper_f2,
    lv_join_f2,
    lv_pend_pc_f2,
    lv_pend_idx_f2,
    lv_pend_off_f2,
    lv_pend_half_f2,
    lv_pend_slot_valid_f2,
    lv_pend_slot_f2,
    lv_pend_slot_cfi_f2,
    lv_pend_taken_f2,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_cfi_f2,
    lv_pd_target_f2,
    lv_wr_valid_f2,
    lv_wr_order_f2,
    lv_wr_pc_f2,
    lv_wr_insn_f2,
    lv_wr_rvc_f2,
    lv_wr_ftq_idx_f2,
    lv_wr_blk_end_f2,
    lv_wr_pred_taken_f2,
    lv_wr_pred_target_f2,
    lv_wr_br_slot_f2,
    lv_wr_flt_f2,
    lv_wr_ckpt_f2,
    lv_pos_cause_f2,
    lv_pos_jal_f2,
    lv_pos_br_f2,
    lv_pos_target_f2,
    lv_stop_set_f2,
    lv_pend_set_f2,
    lv_pend_pc_set_f2,
    lv_pend_off_set_f2,
    lv_pend_half_set_f2,
    lv_pend_slot_valid_set_f2,
    lv_pend_slot_set_f2,
    lv_pend_slot_cfi_set_f2,
    lv_pend_taken_set_f2
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam HW = LV_FB_HW;
  localparam GROUP = 4;
  localparam GROUPS = HW / GROUP;
  localparam OFS_W = 22;
  localparam HI_W = LV_VA_W - OFS_W;

  // Registered f2 block
  input wire lv_active_f2;
  input wire [LV_VA_W-1:0] lv_pc_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_f2;
  input wire [8*LV_FB_BYTES-1:0] lv_data_f2;
  input wire [LV_FLT_W-1:0] lv_flt_f2;
  input wire [LV_FB_HW_W-1:0] lv_flt_hw_f2;
  input wire [LV_FB_END_W-1:0] lv_end_f2;
  input wire lv_taken_f2;
  input wire lv_tslot_f2;
  input wire [LV_VA_W-1:0] lv_target_f2;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_slot_f2;
  input wire lv_rgn_jumper_f2;

  // Straddling instruction left over from the previous block
  input wire lv_join_f2;
  input wire [LV_VA_W-1:0] lv_pend_pc_f2;
  input wire [LV_FTQ_IDX_W-1:0] lv_pend_idx_f2;
  input wire [LV_FB_HW_W-1:0] lv_pend_off_f2;
  input wire [LV_HALF_W-1:0] lv_pend_half_f2;
  input wire lv_pend_slot_valid_f2;
  input wire lv_pend_slot_f2;
  input wire [LV_CFI_W-1:0] lv_pend_slot_cfi_f2;
  input wire lv_pend_taken_f2;

  // Predecode redirect
  output wire lv_pd_valid_f2;
  output wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  output reg [LV_FB_HW_W-1:0] lv_pd_off_f2;
  output reg lv_pd_rvc_f2;
  output reg [LV_CFI_W-1:0] lv_pd_cfi_f2;
  output reg [LV_VA_W-1:0] lv_pd_target_f2;

  // Buffer write, one entry for each halfword position
  output wire [LV_FB_HW-1:0] lv_wr_valid_f2;
  output wire [LV_FB_HW-1:0] lv_wr_order_f2;
  output wire [LV_FB_HW*LV_VA_W-1:0] lv_wr_pc_f2;
  output wire [LV_FB_HW*LV_INSN_W-1:0] lv_wr_insn_f2;
  output wire [LV_FB_HW-1:0] lv_wr_rvc_f2;
  output wire [LV_FB_HW*LV_FTQ_IDX_W-1:0] lv_wr_ftq_idx_f2;
  output wire [LV_FB_HW-1:0] lv_wr_blk_end_f2;
  output wire [LV_FB_HW-1:0] lv_wr_pred_taken_f2;
  output wire [LV_FB_HW*LV_VA_W-1:0] lv_wr_pred_target_f2;
  output wire [LV_FB_HW*LV_SLOT_W-1:0] lv_wr_br_slot_f2;
  output wire [LV_FB_HW*LV_FLT_W-1:0] lv_wr_flt_f2;
  output wire [LV_FB_HW-1:0] lv_wr_ckpt_f2;

  // Redirect cause, direct jumps and encoded targets by position
  output wire [LV_FB_HW-1:0] lv_pos_cause_f2;
  output wire [LV_FB_HW-1:0] lv_pos_jal_f2;
  output wire [LV_FB_HW-1:0] lv_pos_br_f2;
  output wire [LV_FB_HW*LV_VA_W-1:0] lv_pos_target_f2;

  // State for the next block
  output wire lv_stop_set_f2;
  output wire lv_pend_set_f2;
  output reg [LV_VA_W-1:0] lv_pend_pc_set_f2;
  output reg [LV_FB_HW_W-1:0] lv_pend_off_set_f2;
  output reg [LV_HALF_W-1:0] lv_pend_half_set_f2;
  output wire lv_pend_slot_valid_set_f2;
  output wire lv_pend_slot_set_f2;
  output wire [LV_CFI_W-1:0] lv_pend_slot_cfi_set_f2;
  output wire lv_pend_taken_set_f2;

  // Base plus a short signed offset, upper part by carry select
  function [LV_VA_W-1:0] add_short;
    input [LV_VA_W-1:0] base;
    input [HI_W-1:0] base_hi_inc;
    input [HI_W-1:0] base_hi_dec;
    input [OFS_W-1:0] offset;
    reg [OFS_W:0] low;
    begin
      low = {1'b0, base[OFS_W-1:0]} + {1'b0, offset};
      case ({
        offset[OFS_W-1], low[OFS_W]
      })
        2'b01:   add_short = {base_hi_inc, low[OFS_W-1:0]};
        2'b10:   add_short = {base_hi_dec, low[OFS_W-1:0]};
        default: add_short = {base[LV_VA_W-1:OFS_W], low[OFS_W-1:0]};
      endcase
    end
  endfunction

  // =========================================================================
  // Straddle join
  // =========================================================================

  wire [ HI_W-1:0] lv_pc_hi_inc_f2 = lv_pc_f2[LV_VA_W-1:OFS_W] + 1'b1;
  wire [ HI_W-1:0] lv_pc_hi_dec_f2 = lv_pc_f2[LV_VA_W-1:OFS_W] - 1'b1;
  wire [ HI_W-1:0] lv_pend_hi_inc_f2 = lv_pend_pc_f2[LV_VA_W-1:OFS_W] + 1'b1;
  wire [ HI_W-1:0] lv_pend_hi_dec_f2 = lv_pend_pc_f2[LV_VA_W-1:OFS_W] - 1'b1;

  // Halfwords left before the page ends
  wire [      4:0] lv_lim_f2 = (&lv_pc_f2[11:5]) ? (5'd16 - {1'b0, lv_pc_f2[4:1]}) : 5'd16;

  // =========================================================================
  // Predecode of every halfword position
  // =========================================================================

  wire [   HW-1:0] lv_is16_f2;
  wire [   HW-1:0] lv_one_f2;
  wire [HW*32-1:0] lv_insn_f2;
  wire [ HW*3-1:0] lv_cfi_f2;
  wire [   HW-1:0] lv_direct_f2;
  wire [   HW-1:0] lv_branch_f2;
  wire [   HW-1:0] lv_ckpt_f2;
  wire [HW*64-1:0] lv_ipc_f2;
  wire [HW*64-1:0] lv_enc_f2;
  wire [HW*16-1:0] lv_half_f2;

  genvar gi;
  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_pd
      wire        lv_joined_f2 = (gi == 0) && lv_join_f2;
      wire [15:0] lv_lo_f2 = lv_data_f2[16*gi+:16];
      wire [15:0] lv_hi_f2;
      wire [31:0] lv_exp_f2;
      wire [20:0] lv_offset_f2;
      wire [31:0] lv_word_f2;

      if (gi < HW - 1) begin : g_mid
        assign lv_hi_f2 = lv_data_f2[16*(gi+1)+:16];
      end else begin : g_last
        assign lv_hi_f2 = 16'd0;
      end

      assign lv_half_f2[16*gi+:16] = lv_lo_f2;
      assign lv_word_f2 = lv_joined_f2 ? {lv_lo_f2, lv_pend_half_f2} : {lv_hi_f2, lv_lo_f2};
      assign lv_is16_f2[gi] = !lv_joined_f2 && (lv_lo_f2[1:0] != 2'b11);

      // A joined instruction takes one halfword of this block
      assign lv_one_f2[gi] = lv_is16_f2[gi] || lv_joined_f2;

      lv_align_rvc u_rvc (
          .lv_half(lv_lo_f2),
          .lv_insn(lv_exp_f2)
      );

      assign lv_insn_f2[32*gi+:32] = lv_is16_f2[gi] ? lv_exp_f2 : lv_word_f2;

      lv_align_pd u_pd (
          .lv_insn  (lv_insn_f2[32*gi+:32]),
          .lv_cfi   (lv_cfi_f2[3*gi+:3]),
          .lv_direct(lv_direct_f2[gi]),
          .lv_offset(lv_offset_f2)
      );

      assign lv_branch_f2[gi] = (lv_cfi_f2[3*gi+:3] == LV_CFI_BR);
      assign lv_ckpt_f2[gi] = lv_branch_f2[gi] || (lv_cfi_f2[3*gi+:3] == LV_CFI_JALR) ||
          (lv_cfi_f2[3*gi+:3] == LV_CFI_ICALL) || (lv_cfi_f2[3*gi+:3] == LV_CFI_RET) ||
          (lv_cfi_f2[3*gi+:3] == LV_CFI_SWAP);

      // Instruction address and encoded target
      wire [OFS_W-1:0] lv_step_f2 = gi * 2;
      wire [OFS_W-1:0] lv_jump_f2 = lv_step_f2 + {lv_offset_f2[20], lv_offset_f2};

      assign lv_ipc_f2[64*gi+:64] = lv_joined_f2 ? lv_pend_pc_f2 : add_short(
          lv_pc_f2, lv_pc_hi_inc_f2, lv_pc_hi_dec_f2, lv_step_f2
      );
      assign lv_enc_f2[64*gi+:64] = lv_joined_f2 ? add_short(
          lv_pend_pc_f2, lv_pend_hi_inc_f2, lv_pend_hi_dec_f2, {lv_offset_f2[20], lv_offset_f2}
      ) : add_short(
          lv_pc_f2, lv_pc_hi_inc_f2, lv_pc_hi_dec_f2, lv_jump_f2
      );
    end
  endgenerate

  // =========================================================================
  // Instruction starts, kept range and faults
  // =========================================================================

  reg [HW-1:0] lv_start_f2;
  reg [HW-1:0] lv_kept_f2;
  reg [HW-1:0] lv_kept_fault_f2;
  reg [HW-1:0] lv_split_f2;
  reg [HW-1:0] lv_fault_f2;
  reg [HW-1:0] lv_tval_next_f2;
  reg [HW-1:0] lv_clean_f2;
  reg [HW-1:0] lv_cut_f2;
  integer i;

  wire lv_flt_any_f2 = (lv_flt_f2 != LV_FLT_NONE);

  // The starts follow from the lengths one position after another, which is
  // too long a chain for f2. Each group of four positions works out its starts
  // for both states of its first position, and the group entries then select
  // among them, so the chain is four positions plus one select per group.
  reg [GROUP-1:0] lv_grp_on_f2[0:GROUPS-1];
  reg [GROUP-1:0] lv_grp_off_f2[0:GROUPS-1];
  reg [GROUPS-1:0] lv_grp_next_on_f2;
  reg [GROUPS-1:0] lv_grp_next_off_f2;
  reg [GROUPS-1:0] lv_grp_entry_f2;
  integer g;
  integer k;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (k = 0; k < GROUP; k = k + 1) begin
        if (k == 0) begin
          lv_grp_on_f2[g][k]  = 1'b1;
          lv_grp_off_f2[g][k] = 1'b0;
        end else begin
          lv_grp_on_f2[g][k]  = !lv_grp_on_f2[g][k-1] || lv_one_f2[g*GROUP+k-1];
          lv_grp_off_f2[g][k] = !lv_grp_off_f2[g][k-1] || lv_one_f2[g*GROUP+k-1];
        end
      end
      lv_grp_next_on_f2[g]  = !lv_grp_on_f2[g][GROUP-1] || lv_one_f2[g*GROUP+GROUP-1];
      lv_grp_next_off_f2[g] = !lv_grp_off_f2[g][GROUP-1] || lv_one_f2[g*GROUP+GROUP-1];
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      if (g == 0) begin
        lv_grp_entry_f2[g] = 1'b1;
      end else begin
        lv_grp_entry_f2[g] = lv_grp_entry_f2[g-1] ? lv_grp_next_on_f2[g-1] : lv_grp_next_off_f2[g-1];
      end
      for (k = 0; k < GROUP; k = k + 1) begin
        lv_start_f2[g*GROUP+k] = lv_grp_entry_f2[g] ? lv_grp_on_f2[g][k] : lv_grp_off_f2[g][k];
      end
    end
  end

  always @(*) begin
    for (i = 0; i < HW; i = i + 1) begin
      lv_kept_f2[i]  = lv_start_f2[i] && (i < lv_end_f2) && (i < lv_lim_f2);

      // Second half lies in the next block
      lv_split_f2[i] = lv_start_f2[i] && !lv_one_f2[i] && (i + 1 >= lv_lim_f2);

      if ((i == 0) && lv_join_f2) begin
        lv_fault_f2[i] = lv_flt_any_f2 && (lv_flt_hw_f2 == 4'd0);
        lv_tval_next_f2[i] = 1'b1;
      end else begin
        lv_fault_f2[i] = lv_flt_any_f2 && ((i >= lv_flt_hw_f2) ||
            (!lv_one_f2[i] && !lv_split_f2[i] && ({1'b0, lv_flt_hw_f2} == i[4:0] + 5'd1)));
        lv_tval_next_f2[i] = (i < lv_flt_hw_f2);
      end

      lv_kept_fault_f2[i] = lv_kept_f2[i] && lv_fault_f2[i];
    end

    // Clean up to the first faulting instruction, as one OR over the
    // positions below rather than a chain
    for (i = 0; i < HW; i = i + 1) begin
      lv_clean_f2[i] = !(|(lv_kept_fault_f2 & ((1 << i) - 1)));
      lv_cut_f2[i]   = lv_kept_f2[i] && lv_clean_f2[i];
    end
  end

  wire [HW-1:0] lv_good_f2 = lv_cut_f2 & ~lv_fault_f2;
  wire [HW-1:0] lv_region_f2 = lv_clean_f2 & ~(lv_kept_f2 & lv_fault_f2);
  wire [HW-1:0] lv_own_f2 = {{(HW - 1) {1'b1}}, !lv_join_f2};
  wire [HW-1:0] lv_own_start_f2 = lv_start_f2 & lv_own_f2;

  // =========================================================================
  // Branch slot check
  // =========================================================================

  reg [HW-1:0] lv_match_f2[0:LV_FB_SLOTS-1];
  reg [HW-1:0] lv_slot_prob_f2;
  reg [LV_FB_SLOTS-1:0] lv_defer_f2;
  reg [LV_FB_SLOTS-1:0] lv_defer_taken_f2;
  reg [LV_FB_SLOTS-1:0] lv_special_f2;
  integer j;

  // The FTQ fetches the rest of a block whose taken slot straddles its last
  // halfword, also where the page cuts the block short, so such a slot is
  // held like a not-taken one
  wire lv_tail_next_f2 = (lv_end_f2 == lv_lim_f2 + 5'd1);

  always @(*) begin
    lv_slot_prob_f2 = {HW{1'b0}};
    for (j = 0; j < LV_FB_SLOTS; j = j + 1) begin : slot_check
      reg       lv_chk_valid_f2;
      reg [3:0] lv_chk_off_f2;
      reg [2:0] lv_chk_cfi_f2;
      reg       lv_chk_rvc_f2;
      reg       lv_checked_f2;
      reg       lv_at_split_f2;
      reg       lv_at_start_f2;
      reg       lv_ends_f2;
      reg       lv_bad_f2;
      reg [3:0] lv_cover_f2;

      lv_chk_valid_f2 = lv_slot_f2[j*LV_SI_W+LV_SI_VALID];
      lv_chk_off_f2   = lv_slot_f2[j*LV_SI_W+LV_SI_OFF_LO+:4];
      lv_chk_cfi_f2   = lv_slot_f2[j*LV_SI_W+LV_SI_CFI_LO+:3];
      lv_chk_rvc_f2   = lv_slot_f2[j*LV_SI_W+LV_SI_RVC];

      for (i = 0; i < HW; i = i + 1) begin
        lv_match_f2[j][i] = lv_chk_valid_f2 && (lv_chk_off_f2 == i[3:0]) &&
            lv_own_start_f2[i] && !lv_split_f2[i] && (lv_cfi_f2[3*i+:3] == lv_chk_cfi_f2) &&
            (lv_is16_f2[i] == lv_chk_rvc_f2);
      end

      lv_checked_f2 = lv_chk_valid_f2 && ({1'b0, lv_chk_off_f2} < lv_end_f2) &&
          ({1'b0, lv_chk_off_f2} < lv_lim_f2) && lv_region_f2[lv_chk_off_f2];
      lv_at_split_f2 = lv_split_f2[lv_chk_off_f2];
      lv_at_start_f2 = lv_own_start_f2[lv_chk_off_f2];
      lv_ends_f2 = lv_taken_f2 && (lv_tslot_f2 == j[0]);

      // A short slot on a straddling instruction, or a taken one whose rest
      // is not fetched, can not be checked until the next block, so the block
      // is cut at the straddle instead.
      lv_special_f2[j] = lv_checked_f2 && lv_at_split_f2 &&
          ((lv_ends_f2 && !lv_tail_next_f2) || lv_chk_rvc_f2);
      lv_defer_f2[j] = lv_checked_f2 && lv_at_split_f2 && !lv_chk_rvc_f2 &&
          (!lv_ends_f2 || lv_tail_next_f2);
      lv_defer_taken_f2[j] = lv_defer_f2[j] && lv_ends_f2;
      lv_bad_f2 = lv_checked_f2 && !lv_at_split_f2 && !(|lv_match_f2[j]);

      lv_cover_f2 = (lv_at_start_f2 || (lv_chk_off_f2 == 4'd0)) ? lv_chk_off_f2 :
          lv_chk_off_f2 - 4'd1;
      if (lv_bad_f2 || lv_special_f2[j]) begin
        lv_slot_prob_f2[lv_cover_f2] = 1'b1;
      end
    end
  end

  // Predicted-taken instruction and its target. A joined straddler that
  // ended its own block is taken when it still has the held slot's type.
  wire lv_pt_join_f2 = lv_join_f2 && lv_pend_taken_f2 && lv_pend_slot_valid_f2 &&
      (lv_cfi_f2[2:0] == lv_pend_slot_cfi_f2);
  wire [HW-1:0] lv_pt_f2 = (lv_taken_f2 ? (lv_tslot_f2 ? lv_match_f2[1] : lv_match_f2[0]) :
      {HW{1'b0}}) | {{(HW - 1) {1'b0}}, lv_pt_join_f2};
  wire [3:0] lv_toff_f2 = lv_tslot_f2 ? lv_slot_f2[LV_SI_W+LV_SI_OFF_LO+:4] :
      lv_slot_f2[LV_SI_OFF_LO+:4];
  // The taken slot of a flagged jumper carries its substituted target
  wire lv_tgt_bad_f2 = !lv_rgn_jumper_f2 && (lv_enc_f2[64*lv_toff_f2+:64] != lv_target_f2);

  // =========================================================================
  // First problem of the block
  // =========================================================================

  reg [HW-1:0] lv_prob_f2;
  reg [HW-1:0] lv_upto_f2;
  reg [HW-1:0] lv_later_f2;
  reg [HW*3-1:0] lv_rep_cfi_f2;
  reg [HW*64-1:0] lv_rep_tgt_f2;
  reg [HW-1:0] lv_rep_rvc_f2;

  // The rest of a taken straddler's block keeps nothing of its own
  wire lv_first_extra_f2 = lv_join_f2 && lv_good_f2[0] &&
      ((lv_pend_slot_valid_f2 && (lv_cfi_f2[2:0] != lv_pend_slot_cfi_f2)) ||
       (!(|lv_kept_f2[HW-1:1]) && !lv_pend_taken_f2));

  always @(*) begin
    for (i = 0; i < HW; i = i + 1) begin : position
      reg             lv_whole_f2;
      reg             lv_use_enc_f2;
      reg [     63:0] lv_fall_f2;
      reg [OFS_W-1:0] lv_fall_step_f2;

      lv_whole_f2 = lv_good_f2[i] && !lv_split_f2[i];
      lv_prob_f2[i] = lv_slot_prob_f2[i] ||
          (lv_good_f2[i] && lv_split_f2[i] && lv_taken_f2 && !(|lv_defer_taken_f2)) ||
          (lv_whole_f2 && lv_direct_f2[i] && !lv_pt_f2[i]) ||
          (lv_whole_f2 && lv_pt_f2[i] && (lv_direct_f2[i] || lv_branch_f2[i]) && lv_tgt_bad_f2) ||
          (lv_whole_f2 && !lv_one_f2[i] && (i + 2 > lv_end_f2)) ||
          ((i == 0) && lv_first_extra_f2);


      // Report fields of the instruction at this position
      lv_fall_step_f2 = {{(OFS_W - 5) {1'b0}}, i[3:0], 1'b0} +
          ((lv_one_f2[i] || lv_split_f2[i]) ? 22'd2 : 22'd4);
      lv_fall_f2 = add_short(lv_pc_f2, lv_pc_hi_inc_f2, lv_pc_hi_dec_f2, lv_fall_step_f2);
      lv_use_enc_f2 = !lv_split_f2[i] && (lv_direct_f2[i] || (lv_pt_f2[i] && lv_branch_f2[i]));
      if (!lv_split_f2[i] && (lv_direct_f2[i] || lv_pt_f2[i])) begin
        lv_rep_cfi_f2[3*i+:3] = lv_cfi_f2[3*i+:3];
      end else begin
        lv_rep_cfi_f2[3*i+:3] = LV_CFI_NONE;
      end
      if (lv_use_enc_f2) begin
        lv_rep_tgt_f2[64*i+:64] = lv_enc_f2[64*i+:64];
      end else if (!lv_split_f2[i] && lv_pt_f2[i]) begin
        lv_rep_tgt_f2[64*i+:64] = lv_target_f2;
      end else begin
        lv_rep_tgt_f2[64*i+:64] = lv_fall_f2;
      end

      // A straddler cut at the block end is reported one halfword long
      lv_rep_rvc_f2[i] = lv_own_f2[i] && (lv_is16_f2[i] || lv_split_f2[i]);
    end

    // Positions before the first problem, and kept instructions after each
    // position, as ORs over the other positions
    for (i = 0; i < HW; i = i + 1) begin
      lv_upto_f2[i] = !(|(lv_prob_f2 & ((1 << i) - 1)));
    end
    for (i = 0; i < HW; i = i + 1) begin
      lv_later_f2[i] = |(lv_cut_f2 & lv_upto_f2 & ~((2 << i) - 1));
    end
  end

  // Reported fields are zero without a live block, whose payload may be stale
  wire [HW-1:0] lv_cause_f2 = lv_active_f2 ? (lv_prob_f2 & lv_upto_f2) : {HW{1'b0}};
  wire          lv_any_prob_f2 = |lv_prob_f2;
  wire [HW-1:0] lv_final_f2 = lv_cut_f2 & lv_upto_f2;
  wire [HW-1:0] lv_hold_f2 = lv_final_f2 & lv_split_f2 & ~lv_fault_f2;
  wire [HW-1:0] lv_emit_f2 = lv_active_f2 ? (lv_final_f2 & ~lv_hold_f2) : {HW{1'b0}};

  assign lv_pd_valid_f2   = lv_active_f2 && lv_any_prob_f2;

  // Jumper adoption is decided by position, next to the predecode
  assign lv_pos_cause_f2  = lv_cause_f2;
  assign lv_pos_target_f2 = lv_enc_f2;
  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_jal
      assign lv_pos_jal_f2[gi] = lv_own_f2[gi] && !lv_split_f2[gi] &&
          (lv_cfi_f2[3*gi+:3] == LV_CFI_JAL);
      assign lv_pos_br_f2[gi] = lv_own_f2[gi] && !lv_split_f2[gi] && lv_branch_f2[gi];
    end
  endgenerate

  // The emitted instructions are the first ones of the cut vector, because
  // the first problem and a held straddler only ever remove its tail
  assign lv_wr_order_f2 = lv_cut_f2;
  assign lv_pd_idx_f2   = (lv_cause_f2[0] && lv_join_f2) ? lv_pend_idx_f2 : lv_idx_f2;

  // At most one position causes the redirect, so its fields are ORed in
  // rather than chained through priority selects
  always @(*) begin
    lv_pd_off_f2 = 4'd0;
    lv_pd_rvc_f2 = 1'b0;
    lv_pd_cfi_f2 = LV_CFI_NONE;
    lv_pd_target_f2 = 64'd0;
    for (i = 0; i < HW; i = i + 1) begin
      lv_pd_off_f2 = lv_pd_off_f2 |
          ({4{lv_cause_f2[i]}} & (((i == 0) && lv_join_f2) ? lv_pend_off_f2 : i[3:0]));
      lv_pd_rvc_f2 = lv_pd_rvc_f2 | (lv_cause_f2[i] && lv_rep_rvc_f2[i]);
      lv_pd_cfi_f2 = lv_pd_cfi_f2 | ({3{lv_cause_f2[i]}} & lv_rep_cfi_f2[3*i+:3]);
      lv_pd_target_f2 = lv_pd_target_f2 | ({64{lv_cause_f2[i]}} & lv_rep_tgt_f2[64*i+:64]);
    end
  end

  // =========================================================================
  // Buffer write
  // =========================================================================

  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_wr
      wire lv_joined_f2 = (gi == 0) && lv_join_f2;
      wire lv_pend_hit_f2 = lv_pend_slot_valid_f2 && (lv_cfi_f2[2:0] == lv_pend_slot_cfi_f2);
      wire lv_taken_out_f2 = !lv_fault_f2[gi] && (lv_cause_f2[gi] ?
          (lv_rep_cfi_f2[3*gi+:3] != LV_CFI_NONE) : lv_pt_f2[gi]);

      assign lv_wr_valid_f2[gi] = lv_emit_f2[gi];
      assign lv_wr_pc_f2[64*gi+:64] = lv_ipc_f2[64*gi+:64];
      assign lv_wr_insn_f2[32*gi+:32] = lv_insn_f2[32*gi+:32];
      assign lv_wr_rvc_f2[gi] = lv_is16_f2[gi];
      assign lv_wr_ftq_idx_f2[6*gi+:6] = lv_joined_f2 ? lv_pend_idx_f2 : lv_idx_f2;
      assign lv_wr_blk_end_f2[gi] = lv_joined_f2 || !lv_later_f2[gi];
      assign lv_wr_pred_taken_f2[gi] = lv_taken_out_f2;
      // A faulting instruction carries its tval in the target field
      wire [OFS_W-1:0] lv_tval_step_f2 = {{(OFS_W - 5) {1'b0}}, gi[3:0], 1'b0} +
          {{(OFS_W - 2) {1'b0}}, lv_tval_next_f2[gi], 1'b0};
      wire [63:0] lv_tval_f2 = lv_joined_f2 ? lv_pc_f2 : add_short(
          lv_pc_f2, lv_pc_hi_inc_f2, lv_pc_hi_dec_f2, lv_tval_step_f2
      );

      assign lv_wr_pred_target_f2[64*gi+:64] = lv_fault_f2[gi] ? lv_tval_f2 :
          !lv_taken_out_f2 ? 64'd0 :
          lv_cause_f2[gi] ? lv_rep_tgt_f2[64*gi+:64] : lv_target_f2;
      assign lv_wr_br_slot_f2[2*gi+:2] = lv_fault_f2[gi] ? LV_SLOT_NONE : lv_joined_f2 ?
          (lv_pend_hit_f2 ? {1'b0, lv_pend_slot_f2} : LV_SLOT_NONE) :
          lv_match_f2[0][gi] ? LV_SLOT_0 : lv_match_f2[1][gi] ? LV_SLOT_1 : LV_SLOT_NONE;
      assign lv_wr_flt_f2[2*gi+:2] = lv_fault_f2[gi] ? lv_flt_f2 : LV_FLT_NONE;
      assign lv_wr_ckpt_f2[gi] = lv_ckpt_f2[gi] && !lv_fault_f2[gi];
    end
  endgenerate

  // =========================================================================
  // State for the next block
  // =========================================================================

  assign lv_stop_set_f2 = |(lv_emit_f2 & lv_fault_f2);
  assign lv_pend_set_f2 = lv_active_f2 && (|lv_hold_f2);

  always @(*) begin
    lv_pend_pc_set_f2   = 64'd0;
    lv_pend_off_set_f2  = 4'd0;
    lv_pend_half_set_f2 = 16'd0;
    for (i = 0; i < HW; i = i + 1) begin
      if (lv_hold_f2[i]) begin
        lv_pend_pc_set_f2   = lv_ipc_f2[64*i+:64];
        lv_pend_off_set_f2  = i[3:0];
        lv_pend_half_set_f2 = lv_half_f2[16*i+:16];
      end
    end
  end

  assign lv_pend_slot_valid_set_f2 = (|lv_defer_f2) && !(|lv_special_f2);
  assign lv_pend_slot_set_f2 = !lv_defer_f2[0];
  assign lv_pend_slot_cfi_set_f2 = lv_defer_f2[0] ? lv_slot_f2[LV_SI_CFI_LO+:3] :
      lv_slot_f2[LV_SI_W+LV_SI_CFI_LO+:3];
  assign lv_pend_taken_set_f2 = (|lv_defer_taken_f2) && !(|lv_special_f2);

endmodule
