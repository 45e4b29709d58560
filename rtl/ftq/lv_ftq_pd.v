// =============================================================================
// lv_ftq_pd.v : entry rewrite and repair for a predecode redirect
// =============================================================================

module lv_ftq_pd (
    lv_pd_slot_old,
    lv_pd_noshift_old,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_cfi_f2,
    lv_pd_end,
    lv_pd_taken,
    lv_pd_tslot,
    lv_pd_slot,
    lv_pd_shift,
    lv_pd_noshift,
    lv_pd_fix_cond,
    lv_pd_fix_own,
    lv_pd_fix_path_valid,
    lv_pd_ras_push,
    lv_pd_ras_pop
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

  input wire [SLOTS_W-1:0] lv_pd_slot_old;
  input wire [LV_FB_SLOTS-1:0] lv_pd_noshift_old;
  input wire [LV_FB_HW_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire [LV_CFI_W-1:0] lv_pd_cfi_f2;

  output wire [LV_FB_END_W-1:0] lv_pd_end;
  output wire lv_pd_taken;
  output wire lv_pd_tslot;
  output wire [SLOTS_W-1:0] lv_pd_slot;
  output wire [LV_FB_SLOTS-1:0] lv_pd_shift;
  output wire [LV_FB_SLOTS-1:0] lv_pd_noshift;
  output wire [LV_FB_SLOTS-1:0] lv_pd_fix_cond;
  output wire lv_pd_fix_own;
  output wire lv_pd_fix_path_valid;
  output wire lv_pd_ras_push;
  output wire lv_pd_ras_pop;

  // ===========================================================================
  // Old slots against the last kept instruction
  // ===========================================================================

  wire [LV_SI_W-1:0] lv_old0 = lv_pd_slot_old[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_old1 = lv_pd_slot_old[LV_SI_W+:LV_SI_W];

  wire lv_before0 = lv_old0[LV_SI_VALID] && (lv_old0[LV_SI_OFF_HI:LV_SI_OFF_LO] < lv_pd_off_f2);
  wire lv_before1 = lv_old1[LV_SI_VALID] && (lv_old1[LV_SI_OFF_HI:LV_SI_OFF_LO] < lv_pd_off_f2);
  wire lv_at0 = lv_old0[LV_SI_VALID] && (lv_old0[LV_SI_OFF_HI:LV_SI_OFF_LO] == lv_pd_off_f2);
  wire lv_at1 = lv_old1[LV_SI_VALID] && (lv_old1[LV_SI_OFF_HI:LV_SI_OFF_LO] == lv_pd_off_f2);

  wire lv_ending = (lv_pd_cfi_f2 != LV_CFI_NONE);
  wire lv_own_bit = (lv_pd_cfi_f2 == LV_CFI_BR);
  wire [LV_SI_W-1:0] lv_new_slot = {1'b1, lv_pd_off_f2, lv_pd_cfi_f2, lv_pd_rvc_f2};

  // ===========================================================================
  // New slots, ordered by offset
  // ===========================================================================

  // The ending instruction takes the slot at its offset, else the first free
  // slot that keeps the order. With no such slot it stays slotless.
  reg [SLOTS_W-1:0] lv_new_slot_all;
  reg lv_in_slot;
  reg lv_tslot_sel;

  always @(*) begin
    lv_new_slot_all[0+:LV_SI_W] = lv_before0 ? lv_old0 : {LV_SI_W{1'b0}};
    lv_new_slot_all[LV_SI_W+:LV_SI_W] = lv_before1 ? lv_old1 : {LV_SI_W{1'b0}};
    lv_in_slot = 1'b0;
    lv_tslot_sel = 1'b0;
    if (lv_ending) begin
      if (lv_at0 || (!lv_before0 && !lv_before1)) begin
        lv_new_slot_all[0+:LV_SI_W] = lv_new_slot;
        lv_new_slot_all[LV_SI_W+:LV_SI_W] = {LV_SI_W{1'b0}};
        lv_in_slot = 1'b1;
      end else if (lv_at1 || (lv_before0 && !lv_before1)) begin
        lv_new_slot_all[LV_SI_W+:LV_SI_W] = lv_new_slot;
        lv_in_slot = 1'b1;
        lv_tslot_sel = 1'b1;
      end
    end
  end

  // A predicated guard kept before the redirect stays out of the history
  wire lv_cond0 = lv_before0 && (lv_old0[LV_SI_CFI_HI:LV_SI_CFI_LO] == LV_CFI_BR) && !lv_pd_noshift_old[0];
  wire lv_cond1 = lv_before1 && (lv_old1[LV_SI_CFI_HI:LV_SI_CFI_LO] == LV_CFI_BR) && !lv_pd_noshift_old[1];

  assign lv_pd_slot = lv_new_slot_all;
  assign lv_pd_end = {1'b0, lv_pd_off_f2} + (lv_pd_rvc_f2 ? 5'd1 : 5'd2);
  assign lv_pd_taken = lv_ending && lv_in_slot;
  assign lv_pd_tslot = lv_tslot_sel;
  assign lv_pd_noshift = lv_pd_noshift_old & {lv_before1, lv_before0};
  assign lv_pd_shift = {
    lv_cond1 || (lv_own_bit && lv_in_slot && lv_tslot_sel),
    lv_cond0 || (lv_own_bit && lv_in_slot && !lv_tslot_sel)
  };

  // ===========================================================================
  // Repair from the entry checkpoint
  // ===========================================================================

  // Older slots replay as zeros and a taken branch appends its one last. The
  // count, the bits and the return address are formed after the repair
  // register.
  assign lv_pd_fix_cond = {lv_cond1, lv_cond0};
  assign lv_pd_fix_own = lv_own_bit;
  assign lv_pd_fix_path_valid = lv_ending;
  assign lv_pd_ras_push = (lv_pd_cfi_f2 == LV_CFI_CALL) || (lv_pd_cfi_f2 == LV_CFI_ICALL) ||
      (lv_pd_cfi_f2 == LV_CFI_SWAP);
  assign lv_pd_ras_pop = (lv_pd_cfi_f2 == LV_CFI_RET) || (lv_pd_cfi_f2 == LV_CFI_SWAP);

endmodule
