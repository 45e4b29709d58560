// =============================================================================
// lv_align.v : aligner, predecode check and instruction buffer
// =============================================================================

module lv_align (
    clk,
    rst_n,
    lv_flush_all,
    lv_flush_mask,
    lv_ic_valid_f1,
    lv_ic_ready_f1,
    lv_ic_pc_f1,
    lv_ic_idx_f1,
    lv_ic_data_f1,
    lv_ic_flt_f1,
    lv_ic_flt_hw_f1,
    lv_al_take_f1,
    lv_al_idx_f1,
    lv_fbi_end_f1,
    lv_fbi_taken_f1,
    lv_fbi_tslot_f1,
    lv_fbi_target_f1,
    lv_fbi_slot_f1,
    lv_drop_f2,
    lv_fix_valid_p2,
    lv_fix_idx_p2,
    lv_fix_end_p2,
    lv_fix_taken_p2,
    lv_fix_target_p2,
    lv_rgn_valid_f1,
    lv_rgn_entry_f1,
    lv_rgn_guard_f1,
    lv_rgn_goff_f1,
    lv_rgn_jumper_f1,
    lv_rgn_joff_f1,
    lv_rgn_adopt_f1,
    lv_rgn_adopt_lo_f1,
    lv_rgn_adopt_hi_f1,
    lv_rgn_reconv_f1,
    lv_rgn_target_f1,
    lv_rgn_gpc_f1,
    lv_rgn_type3_f1,
    lv_rgn_grvc_f1,
    lv_pd_valid_f2,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_cfi_f2,
    lv_pd_target_f2,
    lv_pd_jumper_f2,
    lv_ib_valid,
    lv_ib_ready,
    lv_ib_pc,
    lv_ib_insn,
    lv_ib_rvc,
    lv_ib_ftq_idx,
    lv_ib_blk_end,
    lv_ib_pred_taken,
    lv_ib_pred_target,
    lv_ib_br_slot,
    lv_ib_flt,
    lv_ib_tval,
    lv_ib_rgn_valid,
    lv_ib_rgn_entry,
    lv_ib_rgn_guard,
    lv_ib_rgn_jumper,
    lv_pred_rd_entry_ib
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"

  localparam WR_RGN_W = LV_FB_HW * LV_PRED_RGN_W;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_flush_mask;

  // Cache block in f1
  input wire lv_ic_valid_f1;
  output wire lv_ic_ready_f1;
  input wire [LV_VA_W-1:0] lv_ic_pc_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_ic_idx_f1;
  input wire [8*LV_FB_BYTES-1:0] lv_ic_data_f1;
  input wire [LV_FLT_W-1:0] lv_ic_flt_f1;
  input wire [LV_FB_HW_W-1:0] lv_ic_flt_hw_f1;

  // Block information from the FTQ
  output wire lv_al_take_f1;
  output wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  input wire [LV_FB_END_W-1:0] lv_fbi_end_f1;
  input wire lv_fbi_taken_f1;
  input wire lv_fbi_tslot_f1;
  input wire [LV_VA_W-1:0] lv_fbi_target_f1;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_fbi_slot_f1;
  input wire lv_drop_f2;

  // p2 change of a block already taken from the cache
  input wire lv_fix_valid_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_fix_idx_p2;
  input wire [LV_FB_END_W-1:0] lv_fix_end_p2;
  input wire lv_fix_taken_p2;
  input wire [LV_VA_W-1:0] lv_fix_target_p2;

  // Region fields from lv_pred
  input wire lv_rgn_valid_f1;
  input wire [LV_PRED_IDX_W-1:0] lv_rgn_entry_f1;
  input wire lv_rgn_guard_f1;
  input wire [LV_FB_HW_W-1:0] lv_rgn_goff_f1;
  input wire lv_rgn_jumper_f1;
  input wire [LV_FB_HW_W-1:0] lv_rgn_joff_f1;
  input wire lv_rgn_adopt_f1;
  input wire [LV_FB_END_W-1:0] lv_rgn_adopt_lo_f1;
  input wire [LV_FB_END_W-1:0] lv_rgn_adopt_hi_f1;
  input wire [LV_VA_W-1:0] lv_rgn_reconv_f1;
  input wire [LV_VA_W-1:0] lv_rgn_target_f1;
  input wire [LV_VA_W-1:0] lv_rgn_gpc_f1;
  input wire lv_rgn_type3_f1;
  input wire lv_rgn_grvc_f1;

  // Predecode redirect
  output wire lv_pd_valid_f2;
  output wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  output wire [LV_FB_HW_W-1:0] lv_pd_off_f2;
  output wire lv_pd_rvc_f2;
  output wire [LV_CFI_W-1:0] lv_pd_cfi_f2;
  output wire [LV_VA_W-1:0] lv_pd_target_f2;
  output wire lv_pd_jumper_f2;

  // Decode group
  output wire [LV_DISP_N-1:0] lv_ib_valid;
  input wire lv_ib_ready;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_pc;
  output wire [LV_DISP_N*LV_INSN_W-1:0] lv_ib_insn;
  output wire [LV_DISP_N-1:0] lv_ib_rvc;
  output wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_ib_ftq_idx;
  output wire [LV_DISP_N-1:0] lv_ib_blk_end;
  output wire [LV_DISP_N-1:0] lv_ib_pred_taken;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_pred_target;
  output wire [LV_DISP_N*LV_SLOT_W-1:0] lv_ib_br_slot;
  output wire [LV_DISP_N*LV_FLT_W-1:0] lv_ib_flt;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_ib_tval;
  output wire [LV_DISP_N-1:0] lv_ib_rgn_valid;
  output wire [LV_DISP_N*LV_PRED_IDX_W-1:0] lv_ib_rgn_entry;
  output wire [LV_DISP_N-1:0] lv_ib_rgn_guard;
  output wire [LV_DISP_N-1:0] lv_ib_rgn_jumper;

  // Descriptor read for the next guard
  output wire [LV_PRED_IDX_W-1:0] lv_pred_rd_entry_ib;

  // =========================================================================
  // f1 to f2 handshake
  // =========================================================================

  wire lv_room_f1;
  reg  lv_run_f1;

  // No block is accepted while the unit is in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_run_f1 <= 1'b0;
    end else begin
      lv_run_f1 <= 1'b1;
    end
  end

  assign lv_ic_ready_f1 = lv_run_f1 && lv_room_f1;
  assign lv_al_take_f1  = lv_ic_valid_f1 && lv_ic_ready_f1 && !lv_flush_all;
  assign lv_al_idx_f1   = lv_ic_idx_f1;

  // =========================================================================
  // f2 block register
  // =========================================================================

  reg                            lv_valid_f2;
  reg                            lv_join_f2;
  reg                            lv_stop_f2;
  reg  [            LV_VA_W-1:0] lv_pc_f2;
  reg  [       LV_FTQ_IDX_W-1:0] lv_idx_f2;
  reg  [      8*LV_FB_BYTES-1:0] lv_data_f2;
  reg  [           LV_FLT_W-1:0] lv_flt_f2;
  reg  [         LV_FB_HW_W-1:0] lv_flt_hw_f2;
  reg  [        LV_FB_END_W-1:0] lv_end_f2;
  reg                            lv_taken_f2;
  reg                            lv_tslot_f2;
  reg  [            LV_VA_W-1:0] lv_target_f2;
  reg  [LV_FB_SLOTS*LV_SI_W-1:0] lv_slot_f2;

  // Load the payload whenever f2 has room. A take waits for the squash by the
  // f2 redirect, too late for about 640 enables, and a payload loaded without a
  // take is never read.
  wire                           lv_load_f1 = lv_ic_ready_f1;

  always @(posedge clk) begin
    if (lv_al_take_f1) begin
      lv_idx_f2 <= lv_ic_idx_f1;
    end
  end

  // The rest of a block whose taken slot straddles is fetched again under the
  // block's own FTQ index. It keeps only the joined straddler, and the block
  // information it reads is that of the older block, so its slots are dropped.
  wire lv_tail_f1;

  // A block taken in its own p2 cycle still reads its p1 end. It is checked
  // against the p2 end instead, so that the instructions which the p2 change
  // drops raise no predecode redirect.
  wire lv_fix_f1 = lv_fix_valid_p2 && (lv_fix_idx_p2 == lv_ic_idx_f1);

  always @(posedge clk) begin
    if (lv_load_f1) begin
      lv_pc_f2     <= lv_ic_pc_f1;
      lv_data_f2   <= lv_ic_data_f1;
      lv_flt_f2    <= lv_ic_flt_f1;
      lv_flt_hw_f2 <= lv_ic_flt_hw_f1;
      lv_end_f2    <= lv_tail_f1 ? 5'd1 : lv_fix_f1 ? lv_fix_end_p2 : lv_fbi_end_f1;
      lv_taken_f2  <= lv_fbi_taken_f1 && !lv_tail_f1;
      lv_tslot_f2  <= lv_fbi_tslot_f1;
      lv_target_f2 <= lv_fbi_target_f1;
      lv_slot_f2   <= lv_tail_f1 ? {(LV_FB_SLOTS * LV_SI_W) {1'b0}} : lv_fbi_slot_f1;
    end
  end

  wire lv_active_f2 = lv_valid_f2 && !lv_stop_f2;

  // Address after the last halfword of the f2 block that lies on its page
  wire [LV_VA_W-1:0] lv_split_next_f2 = (&lv_pc_f2[11:5]) ?
      {lv_pc_f2[LV_VA_W-1:12] + 1'b1, 12'h000} : lv_pc_f2 + 64'd32;

  // Upper bound on the instructions the f2 block writes
  wire [LV_FB_END_W-1:0] lv_bound_f2 = !lv_active_f2 ? {LV_FB_END_W{1'b0}} :
      (lv_end_f2 > LV_FB_HW[LV_FB_END_W-1:0]) ? LV_FB_HW[LV_FB_END_W-1:0] : lv_end_f2;

  // =========================================================================
  // p2 change of a block already written
  // =========================================================================

  // The FTQ changes a block in p2 that the aligner may already have taken
  // with its p1 prediction. The change is applied one cycle after the block's
  // buffer write: instructions past the new end are dropped, and the last
  // kept one takes the new end flag, direction and target. A block taken in
  // its own p2 cycle is still in f2 when the change arrives, so the change
  // waits one more cycle for it. The younger blocks are squashed in the p2
  // cycle, so f2 never writes in the cycle of the change.
  reg lv_fix_q;
  reg [LV_FTQ_IDX_W-1:0] lv_fix_idx_q;
  reg [LV_FB_END_W-1:0] lv_fix_end_q;
  reg lv_fix_taken_q;
  reg [LV_VA_W-1:0] lv_fix_target_q;
  reg lv_last_q;
  reg [LV_FTQ_IDX_W-1:0] lv_last_idx_q;
  reg [LV_FB_HW-1:0] lv_last_wr_q;

  wire [LV_FB_HW-1:0] lv_wr_valid_f2;
  wire lv_report_valid_f2;
  wire lv_fix_wait = lv_fix_q && lv_valid_f2 && !lv_report_valid_f2 && (lv_idx_f2 == lv_fix_idx_q);
  // A predecode report that reaches the FTQ with the change wins, because the
  // FTQ rewrites the block again, and the change is dropped
  wire lv_fix_now = lv_fix_q && lv_last_q && (lv_last_idx_q == lv_fix_idx_q) && !lv_flush_all &&
      !lv_pd_valid_f2;
  wire [LV_FB_HW-1:0] lv_fix_below = (lv_fix_end_q >= LV_FB_HW[LV_FB_END_W-1:0]) ? {LV_FB_HW{1'b1}} :
      (({{(LV_FB_HW - 1) {1'b0}}, 1'b1} << lv_fix_end_q) - 1'b1);
  wire [LV_FB_HW-1:0] lv_fix_kept = lv_last_wr_q & lv_fix_below;
  wire lv_fix_cut = (lv_fix_kept != lv_last_wr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fix_q  <= 1'b0;
      lv_last_q <= 1'b0;
    end else begin
      lv_fix_q  <= !lv_flush_all && (lv_fix_valid_p2 || lv_fix_wait);
      lv_last_q <= lv_active_f2 && !lv_flush_all && (lv_wr_valid_f2 != {LV_FB_HW{1'b0}});
    end
  end

  // The change is loaded in every cycle in which none waits, to keep the late
  // valid off the enables. A new change never meets a waiting one, because the
  // change that waits squashed every younger block in the cycle before.
  always @(posedge clk) begin
    if (!lv_fix_wait) begin
      lv_fix_idx_q    <= lv_fix_idx_p2;
      lv_fix_end_q    <= lv_fix_end_p2;
      lv_fix_taken_q  <= lv_fix_taken_p2;
      lv_fix_target_q <= lv_fix_target_p2;
    end
    lv_last_idx_q <= lv_idx_f2;
    lv_last_wr_q  <= lv_wr_valid_f2;
  end

  // =========================================================================
  // Straddle and fault state
  // =========================================================================

  reg lv_pend_valid_f2;
  reg [LV_VA_W-1:0] lv_pend_pc_f2;
  reg [LV_VA_W-1:0] lv_pend_next_f2;
  reg [LV_FTQ_IDX_W-1:0] lv_pend_idx_f2;
  reg [LV_FB_HW_W-1:0] lv_pend_off_f2;
  reg [15:0] lv_pend_half_f2;
  reg lv_pend_slot_valid_f2;
  reg lv_pend_slot_f2;
  reg [LV_CFI_W-1:0] lv_pend_slot_cfi_f2;
  reg lv_pend_taken_f2;
  reg lv_pend_guard_f2;
  reg lv_miss_f2;

  wire lv_stop_set_f2;
  wire lv_pend_set_f2;
  wire [LV_VA_W-1:0] lv_pend_pc_set_f2;
  wire [LV_FB_HW_W-1:0] lv_pend_off_set_f2;
  wire [15:0] lv_pend_half_set_f2;
  wire lv_pend_slot_valid_set_f2;
  wire lv_pend_slot_set_f2;
  wire [LV_CFI_W-1:0] lv_pend_slot_cfi_set_f2;
  wire lv_pend_taken_set_f2;
  wire [LV_FB_HW-1:0] lv_guard_at_f2;

  // =========================================================================
  // Withdrawn f2 block
  // =========================================================================

  // The FTQ withdraws the f2 block one cycle later when p2 changed its
  // prediction. Its buffer entries are dropped and the straddle and stop
  // state return to their values from before the block.
  reg lv_drop_q;
  reg lv_stop_old_q;
  reg lv_pend_valid_old_q;
  reg lv_pend_moved_q;
  reg [LV_VA_W-1:0] lv_pend_pc_old;
  reg [LV_VA_W-1:0] lv_pend_next_old;
  reg [LV_FTQ_IDX_W-1:0] lv_pend_idx_old;
  reg [LV_FB_HW_W-1:0] lv_pend_off_old;
  reg [15:0] lv_pend_half_old;
  reg lv_pend_slot_valid_old;
  reg lv_pend_slot_old;
  reg [LV_CFI_W-1:0] lv_pend_slot_cfi_old;
  reg lv_pend_taken_old;
  reg lv_pend_guard_old;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_drop_q           <= 1'b0;
      lv_stop_old_q       <= 1'b0;
      lv_pend_valid_old_q <= 1'b0;
      lv_pend_moved_q     <= 1'b0;
    end else begin
      lv_drop_q           <= lv_drop_f2 && !lv_flush_all;
      lv_stop_old_q       <= lv_stop_f2;
      lv_pend_valid_old_q <= lv_pend_valid_f2;
      lv_pend_moved_q     <= lv_pend_set_f2;
    end
  end

  always @(posedge clk) begin
    if (lv_pend_set_f2) begin
      lv_pend_pc_old         <= lv_pend_pc_f2;
      lv_pend_next_old       <= lv_pend_next_f2;
      lv_pend_idx_old        <= lv_pend_idx_f2;
      lv_pend_off_old        <= lv_pend_off_f2;
      lv_pend_half_old       <= lv_pend_half_f2;
      lv_pend_slot_valid_old <= lv_pend_slot_valid_f2;
      lv_pend_slot_old       <= lv_pend_slot_f2;
      lv_pend_slot_cfi_old   <= lv_pend_slot_cfi_f2;
      lv_pend_taken_old      <= lv_pend_taken_f2;
      lv_pend_guard_old      <= lv_pend_guard_f2;
    end
  end

  // Every processed block consumes or replaces the pending straddler
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_stop_f2       <= 1'b0;
      lv_pend_valid_f2 <= 1'b0;
    end else if (lv_flush_all) begin
      lv_stop_f2       <= 1'b0;
      lv_pend_valid_f2 <= 1'b0;
    end else if (lv_drop_q) begin
      lv_stop_f2       <= lv_stop_old_q;
      lv_pend_valid_f2 <= lv_pend_valid_old_q;
    end else if (lv_fix_now) begin
      lv_stop_f2       <= lv_fix_cut ? lv_stop_old_q : lv_stop_f2;
      lv_pend_valid_f2 <= 1'b0;
    end else if (lv_active_f2) begin
      lv_stop_f2       <= lv_stop_set_f2;
      lv_pend_valid_f2 <= lv_pend_set_f2 || lv_miss_f2;
    end
  end

  always @(posedge clk) begin
    if (lv_drop_q && lv_pend_moved_q) begin
      lv_pend_pc_f2         <= lv_pend_pc_old;
      lv_pend_next_f2       <= lv_pend_next_old;
      lv_pend_idx_f2        <= lv_pend_idx_old;
      lv_pend_off_f2        <= lv_pend_off_old;
      lv_pend_half_f2       <= lv_pend_half_old;
      lv_pend_slot_valid_f2 <= lv_pend_slot_valid_old;
      lv_pend_slot_f2       <= lv_pend_slot_old;
      lv_pend_slot_cfi_f2   <= lv_pend_slot_cfi_old;
      lv_pend_taken_f2      <= lv_pend_taken_old;
      lv_pend_guard_f2      <= lv_pend_guard_old;
    end else if (lv_active_f2 && lv_miss_f2) begin
      lv_pend_slot_valid_f2 <= 1'b0;
      lv_pend_taken_f2      <= 1'b0;
      lv_pend_guard_f2      <= 1'b0;
    end else if (lv_pend_set_f2) begin
      lv_pend_pc_f2         <= lv_pend_pc_set_f2;
      lv_pend_next_f2       <= lv_split_next_f2;
      lv_pend_idx_f2        <= lv_idx_f2;
      lv_pend_off_f2        <= lv_pend_off_set_f2;
      lv_pend_half_f2       <= lv_pend_half_set_f2;
      lv_pend_slot_valid_f2 <= lv_pend_slot_valid_set_f2;
      lv_pend_slot_f2       <= lv_pend_slot_set_f2;
      lv_pend_slot_cfi_f2   <= lv_pend_slot_cfi_set_f2;
      lv_pend_taken_f2      <= lv_pend_taken_set_f2;
      lv_pend_guard_f2      <= lv_guard_at_f2[lv_pend_off_set_f2];
    end
  end

  // A block that repeats the FTQ index of the block before it and starts at
  // that block's end is the rest of a taken straddler's block. The second part
  // of a block that a cache miss split at a line end has the same index and
  // starts where the first part ends, so a rest is also told by the part
  // before it being a whole block of 16 halfwords or ending at the page end,
  // where no block is split. The FTQ decides
  // on the rest when it fetches the block, from a prediction that p1 may still
  // change. A rest that the held straddler does not expect is dropped, and a
  // held taken straddler that meets any other block is cut with a redirect.
  // The record is left invalid by an f2 block that a partial flush drops and
  // is cleared by a flush that drops its index, because the index is reused.
  reg lv_prev_valid_q;
  reg [LV_FTQ_IDX_W-1:0] lv_prev_idx_q;
  reg [LV_VA_W-1:0] lv_prev_next_q;
  reg [4:1] lv_prev_low_q;
  reg lv_tail_f2;

  wire [LV_VA_W-1:0] lv_next_ref_f2 = lv_tail_f2 ? lv_pc_f2 : lv_split_next_f2;
  wire [4:1] lv_rest_low_f2 = (!lv_tail_f2 && (&lv_pc_f2[11:5])) ? 4'd0 : lv_pc_f2[4:1];

  wire lv_join_f1 = lv_active_f2 ? (lv_pend_set_f2 && (lv_ic_pc_f1 == lv_split_next_f2)) :
      (lv_pend_valid_f2 && !lv_fix_now && (lv_ic_pc_f1 == lv_pend_next_f2));
  wire lv_held_taken_f1 = lv_active_f2 ? (lv_pend_set_f2 && lv_pend_taken_set_f2) :
      (lv_pend_valid_f2 && !lv_fix_now && lv_pend_taken_f2);
  wire lv_rest_f1 = (lv_active_f2 ?
      ((lv_ic_idx_f1 == lv_idx_f2) && (lv_ic_pc_f1 == lv_next_ref_f2) &&
       (lv_ic_pc_f1[4:1] == lv_rest_low_f2)) :
      (lv_prev_valid_q && (lv_ic_idx_f1 == lv_prev_idx_q) && (lv_ic_pc_f1 == lv_prev_next_q) &&
       (lv_ic_pc_f1[4:1] == lv_prev_low_q)));
  assign lv_tail_f1 = lv_rest_f1 && lv_held_taken_f1 && lv_join_f1;
  wire lv_stray_f1 = lv_rest_f1 && !lv_tail_f1;
  wire lv_miss_f1 = lv_held_taken_f1 && !lv_rest_f1;

  // A redirect from the f2 block squashes the block now in f1. The join with
  // a held straddler is decided on entry to f2, against the straddler that
  // the f2 block is about to leave, to keep the 64-bit compare off f2.
  // The cache drops the entries of a partial flush one cycle late, so a block
  // that the flush mask names can still be taken and is dropped here.
  wire [(1<<LV_FTQ_IDX_W)-1:0] lv_flush_mask_full = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_flush_mask
  };
  wire lv_flushed_f1 = lv_flush_mask_full[lv_ic_idx_f1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_f2     <= 1'b0;
      lv_join_f2      <= 1'b0;
      lv_tail_f2      <= 1'b0;
      lv_miss_f2      <= 1'b0;
      lv_prev_valid_q <= 1'b0;
    end else begin
      lv_valid_f2 <= lv_al_take_f1 && !lv_report_valid_f2 && !lv_stray_f1 && !lv_flushed_f1;
      if (lv_al_take_f1) begin
        lv_join_f2 <= lv_join_f1 && !lv_miss_f1;
        lv_tail_f2 <= lv_tail_f1;
        lv_miss_f2 <= lv_miss_f1;
      end
      if (lv_flush_all) begin
        lv_prev_valid_q <= 1'b0;
      end else if (lv_active_f2) begin
        lv_prev_valid_q <= !lv_flush_mask_full[lv_idx_f2];
      end else if (lv_flush_mask_full[lv_prev_idx_q]) begin
        lv_prev_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_active_f2) begin
      lv_prev_idx_q  <= lv_idx_f2;
      lv_prev_next_q <= lv_next_ref_f2;
      lv_prev_low_q  <= lv_rest_low_f2;
    end
  end

  // =========================================================================
  // f2 predecode and check
  // =========================================================================

  wire [             LV_FB_HW-1:0] lv_wr_order_f2;
  wire [     LV_FB_HW*LV_VA_W-1:0] lv_wr_pc_f2;
  wire [   LV_FB_HW*LV_INSN_W-1:0] lv_wr_insn_f2;
  wire [             LV_FB_HW-1:0] lv_wr_rvc_f2;
  wire [LV_FB_HW*LV_FTQ_IDX_W-1:0] lv_wr_ftq_idx_f2;
  wire [             LV_FB_HW-1:0] lv_wr_blk_end_f2;
  wire [             LV_FB_HW-1:0] lv_wr_pred_taken_f2;
  wire [     LV_FB_HW*LV_VA_W-1:0] lv_wr_pred_target_f2;
  wire [   LV_FB_HW*LV_SLOT_W-1:0] lv_wr_br_slot_f2;
  wire [    LV_FB_HW*LV_FLT_W-1:0] lv_wr_flt_f2;
  wire [             LV_FB_HW-1:0] lv_wr_ckpt_f2;

  // Region fields and the adopted jumper
  wire [     LV_FB_HW*LV_VA_W-1:0] lv_wr_raw_target_f2;
  wire [             WR_RGN_W-1:0] lv_wr_rgn_f2;
  wire [              LV_VA_W-1:0] lv_pd_raw_target_f2;
  wire                             lv_rgn_jumper_f2;
  wire [             LV_FB_HW-1:0] lv_pos_cause_f2;
  wire [             LV_FB_HW-1:0] lv_pos_jal_f2;
  wire [             LV_FB_HW-1:0] lv_pos_br_f2;
  wire [     LV_FB_HW*LV_VA_W-1:0] lv_pos_target_f2;

  // A block that cuts a held taken straddler writes nothing of its own
  wire                             lv_run_f2 = lv_active_f2 && !lv_miss_f2;
  wire                             lv_cut_f2 = lv_active_f2 && lv_miss_f2;
  wire                             lv_f2_pd_valid_f2;
  wire [         LV_FTQ_IDX_W-1:0] lv_f2_pd_idx_f2;
  wire [           LV_FB_HW_W-1:0] lv_f2_pd_off_f2;
  wire                             lv_f2_pd_rvc_f2;
  wire [             LV_CFI_W-1:0] lv_f2_pd_cfi_f2;
  wire [              LV_VA_W-1:0] lv_f2_pd_target_f2;
  wire [         LV_FTQ_IDX_W-1:0] lv_report_idx_f2;
  wire [           LV_FB_HW_W-1:0] lv_report_off_f2;
  wire                             lv_report_rvc_f2;
  wire [             LV_CFI_W-1:0] lv_report_cfi_f2;
  wire [              LV_VA_W-1:0] lv_report_target_f2;
  wire                             lv_report_jumper_f2;

  assign lv_report_valid_f2 = lv_f2_pd_valid_f2 || lv_cut_f2;
  assign lv_report_idx_f2 = lv_cut_f2 ? lv_pend_idx_f2 : lv_f2_pd_idx_f2;
  assign lv_report_off_f2 = lv_cut_f2 ? lv_pend_off_f2 : lv_f2_pd_off_f2;
  assign lv_report_rvc_f2 = lv_cut_f2 || lv_f2_pd_rvc_f2;
  assign lv_report_cfi_f2 = lv_cut_f2 ? LV_CFI_NONE : lv_f2_pd_cfi_f2;
  assign lv_pd_raw_target_f2 = lv_cut_f2 ? lv_pend_next_f2 : lv_f2_pd_target_f2;

  lv_align_f2 u_f2 (
      .lv_active_f2             (lv_run_f2),
      .lv_pc_f2                 (lv_pc_f2),
      .lv_idx_f2                (lv_idx_f2),
      .lv_data_f2               (lv_data_f2),
      .lv_flt_f2                (lv_flt_f2),
      .lv_flt_hw_f2             (lv_flt_hw_f2),
      .lv_end_f2                (lv_end_f2),
      .lv_taken_f2              (lv_taken_f2),
      .lv_tslot_f2              (lv_tslot_f2),
      .lv_target_f2             (lv_target_f2),
      .lv_slot_f2               (lv_slot_f2),
      .lv_rgn_jumper_f2         (lv_rgn_jumper_f2),
      .lv_join_f2               (lv_join_f2),
      .lv_pend_pc_f2            (lv_pend_pc_f2),
      .lv_pend_idx_f2           (lv_pend_idx_f2),
      .lv_pend_off_f2           (lv_pend_off_f2),
      .lv_pend_half_f2          (lv_pend_half_f2),
      .lv_pend_slot_valid_f2    (lv_pend_slot_valid_f2),
      .lv_pend_slot_f2          (lv_pend_slot_f2),
      .lv_pend_slot_cfi_f2      (lv_pend_slot_cfi_f2),
      .lv_pend_taken_f2         (lv_pend_taken_f2),
      .lv_pd_valid_f2           (lv_f2_pd_valid_f2),
      .lv_pd_idx_f2             (lv_f2_pd_idx_f2),
      .lv_pd_off_f2             (lv_f2_pd_off_f2),
      .lv_pd_rvc_f2             (lv_f2_pd_rvc_f2),
      .lv_pd_cfi_f2             (lv_f2_pd_cfi_f2),
      .lv_pd_target_f2          (lv_f2_pd_target_f2),
      .lv_wr_valid_f2           (lv_wr_valid_f2),
      .lv_wr_order_f2           (lv_wr_order_f2),
      .lv_wr_pc_f2              (lv_wr_pc_f2),
      .lv_wr_insn_f2            (lv_wr_insn_f2),
      .lv_wr_rvc_f2             (lv_wr_rvc_f2),
      .lv_wr_ftq_idx_f2         (lv_wr_ftq_idx_f2),
      .lv_wr_blk_end_f2         (lv_wr_blk_end_f2),
      .lv_wr_pred_taken_f2      (lv_wr_pred_taken_f2),
      .lv_wr_pred_target_f2     (lv_wr_raw_target_f2),
      .lv_wr_br_slot_f2         (lv_wr_br_slot_f2),
      .lv_wr_flt_f2             (lv_wr_flt_f2),
      .lv_wr_ckpt_f2            (lv_wr_ckpt_f2),
      .lv_pos_cause_f2          (lv_pos_cause_f2),
      .lv_pos_jal_f2            (lv_pos_jal_f2),
      .lv_pos_br_f2             (lv_pos_br_f2),
      .lv_pos_target_f2         (lv_pos_target_f2),
      .lv_stop_set_f2           (lv_stop_set_f2),
      .lv_pend_set_f2           (lv_pend_set_f2),
      .lv_pend_pc_set_f2        (lv_pend_pc_set_f2),
      .lv_pend_off_set_f2       (lv_pend_off_set_f2),
      .lv_pend_half_set_f2      (lv_pend_half_set_f2),
      .lv_pend_slot_valid_set_f2(lv_pend_slot_valid_set_f2),
      .lv_pend_slot_set_f2      (lv_pend_slot_set_f2),
      .lv_pend_slot_cfi_set_f2  (lv_pend_slot_cfi_set_f2),
      .lv_pend_taken_set_f2     (lv_pend_taken_set_f2)
  );

  // =========================================================================
  // Region fields and jumper adoption
  // =========================================================================

  wire [LV_DISP_N*LV_PRED_RGN_W-1:0] lv_ib_rgn;

  lv_align_rgn u_rgn (
      .clk                 (clk),
      .lv_load_f1          (lv_load_f1),
      .lv_rgn_valid_f1     (lv_rgn_valid_f1),
      .lv_rgn_entry_f1     (lv_rgn_entry_f1),
      .lv_rgn_guard_f1     (lv_rgn_guard_f1),
      .lv_rgn_goff_f1      (lv_rgn_goff_f1),
      .lv_rgn_jumper_f1    (lv_rgn_jumper_f1 && !lv_tail_f1),
      .lv_rgn_joff_f1      (lv_rgn_joff_f1),
      .lv_rgn_adopt_f1     (lv_rgn_adopt_f1),
      .lv_rgn_adopt_lo_f1  (lv_rgn_adopt_lo_f1),
      .lv_rgn_adopt_hi_f1  (lv_rgn_adopt_hi_f1),
      .lv_rgn_reconv_f1    (lv_rgn_reconv_f1),
      .lv_rgn_target_f1    (lv_rgn_target_f1),
      .lv_rgn_gpc_f1       (lv_rgn_gpc_f1),
      .lv_rgn_type3_f1     (lv_rgn_type3_f1),
      .lv_rgn_grvc_f1      (lv_rgn_grvc_f1),
      .lv_join_f2          (lv_join_f2),
      .lv_join_guard_f2    (lv_pend_guard_f2),
      .lv_guard_at_f2      (lv_guard_at_f2),
      .lv_rgn_jumper_f2    (lv_rgn_jumper_f2),
      .lv_pos_cause_f2     (lv_pos_cause_f2),
      .lv_pos_jal_f2       (lv_pos_jal_f2),
      .lv_pos_br_f2        (lv_pos_br_f2),
      .lv_pos_target_f2    (lv_pos_target_f2),
      .lv_pd_raw_target_f2 (lv_pd_raw_target_f2),
      .lv_pd_target_f2     (lv_report_target_f2),
      .lv_pd_jumper_f2     (lv_report_jumper_f2),
      .lv_wr_raw_target_f2 (lv_wr_raw_target_f2),
      .lv_wr_pred_target_f2(lv_wr_pred_target_f2),
      .lv_wr_rgn_f2        (lv_wr_rgn_f2)
  );

  // =========================================================================
  // Registered predecode report
  // =========================================================================

  reg                    lv_report_q;
  reg [LV_FTQ_IDX_W-1:0] lv_report_idx_q;
  reg [  LV_FB_HW_W-1:0] lv_report_off_q;
  reg                    lv_report_rvc_q;
  reg [    LV_CFI_W-1:0] lv_report_cfi_q;
  reg [     LV_VA_W-1:0] lv_report_target_q;
  reg                    lv_report_jumper_q;
  reg [    LV_FTQ_N-1:0] lv_report_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_report_q <= 1'b0;
    end else begin
      lv_report_q <= lv_report_valid_f2 && !lv_flush_all;
    end
  end

  always @(posedge clk) begin
    lv_report_idx_q    <= lv_report_idx_f2;
    lv_report_off_q    <= lv_report_off_f2;
    lv_report_rvc_q    <= lv_report_rvc_f2;
    lv_report_cfi_q    <= lv_report_cfi_f2;
    lv_report_target_q <= lv_report_target_f2;
    lv_report_jumper_q <= lv_report_jumper_f2;
    lv_report_mask_q   <= lv_flush_mask;
  end

  // The FTQ acts on the report one cycle after the check, so the FTQ may
  // have changed the block in between. A partial flush in the check cycle
  // that dropped the block drops the report too. A p2 change of the block in
  // that cycle that ends it before the reported instruction keeps its
  // prediction, and the report is dropped in favour of the change.
  // A report on a joined or cut straddler names the block before the checked
  // one, which the mask does not name. When the FTQ withdrew the checked block
  // in the check cycle, the straddle state returns to its value from before
  // the block, so the report is dropped and the block is checked again when
  // it is fetched again.
  wire [(1<<LV_FTQ_IDX_W)-1:0] lv_report_mask_full = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_report_mask_q
  };
  wire lv_report_keep = lv_fix_q && (lv_fix_idx_q == lv_report_idx_q) && lv_fix_taken_q &&
      (lv_fix_end_q <= {1'b0, lv_report_off_q});
  wire lv_report_drop = lv_report_mask_full[lv_report_idx_q] || lv_report_keep || lv_drop_q;

  assign lv_pd_valid_f2  = lv_report_q && !lv_report_drop;
  assign lv_pd_idx_f2    = lv_report_idx_q;
  assign lv_pd_off_f2    = lv_report_off_q;
  assign lv_pd_rvc_f2    = lv_report_rvc_q;
  assign lv_pd_cfi_f2    = lv_report_cfi_q;
  assign lv_pd_target_f2 = lv_report_target_q;
  assign lv_pd_jumper_f2 = lv_report_jumper_q;

  // =========================================================================
  // Instruction buffer
  // =========================================================================

  lv_align_ib u_ib (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_flush_all        (lv_flush_all),
      .lv_drop_ib          (lv_drop_q),
      .lv_fix_ib           (lv_fix_now),
      .lv_fix_kept_ib      (lv_fix_kept),
      .lv_fix_taken_ib     (lv_fix_taken_q),
      .lv_fix_target_ib    (lv_fix_target_q),
      .lv_wr_valid_f2      (lv_wr_valid_f2),
      .lv_wr_order_f2      (lv_wr_order_f2),
      .lv_wr_pc_f2         (lv_wr_pc_f2),
      .lv_wr_insn_f2       (lv_wr_insn_f2),
      .lv_wr_rvc_f2        (lv_wr_rvc_f2),
      .lv_wr_ftq_idx_f2    (lv_wr_ftq_idx_f2),
      .lv_wr_blk_end_f2    (lv_wr_blk_end_f2),
      .lv_wr_pred_taken_f2 (lv_wr_pred_taken_f2),
      .lv_wr_pred_target_f2(lv_wr_pred_target_f2),
      .lv_wr_br_slot_f2    (lv_wr_br_slot_f2),
      .lv_wr_flt_f2        (lv_wr_flt_f2),
      .lv_wr_ckpt_f2       (lv_wr_ckpt_f2),
      .lv_wr_rgn_f2        (lv_wr_rgn_f2),
      .lv_wr_bound_f2      (lv_bound_f2),
      .lv_ib_room          (lv_room_f1),
      .lv_ib_valid         (lv_ib_valid),
      .lv_ib_ready         (lv_ib_ready),
      .lv_ib_pc            (lv_ib_pc),
      .lv_ib_insn          (lv_ib_insn),
      .lv_ib_rvc           (lv_ib_rvc),
      .lv_ib_ftq_idx       (lv_ib_ftq_idx),
      .lv_ib_blk_end       (lv_ib_blk_end),
      .lv_ib_pred_taken    (lv_ib_pred_taken),
      .lv_ib_pred_target   (lv_ib_pred_target),
      .lv_ib_br_slot       (lv_ib_br_slot),
      .lv_ib_flt           (lv_ib_flt),
      .lv_ib_tval          (lv_ib_tval),
      .lv_ib_rgn           (lv_ib_rgn),
      .lv_pred_rd_entry_ib (lv_pred_rd_entry_ib)
  );

  genvar gs;
  generate
    for (gs = 0; gs < LV_DISP_N; gs = gs + 1) begin : g_rgn
      wire [LV_PRED_RGN_W-1:0] lv_fields = lv_ib_rgn[gs*LV_PRED_RGN_W+:LV_PRED_RGN_W];
      assign lv_ib_rgn_valid[gs] = lv_fields[LV_PRED_RGN_VALID];
      assign lv_ib_rgn_entry[gs*LV_PRED_IDX_W+:LV_PRED_IDX_W] =
          lv_fields[LV_PRED_RGN_ENTRY_HI:LV_PRED_RGN_ENTRY_LO];
      assign lv_ib_rgn_guard[gs] = lv_fields[LV_PRED_RGN_GUARD];
      assign lv_ib_rgn_jumper[gs] = lv_fields[LV_PRED_RGN_JUMPER];
    end
  endgenerate

endmodule
