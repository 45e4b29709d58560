// =============================================================================
// lv_pd_check.v : predecode check of one fetch block
// =============================================================================

module lv_pd_check (
    lv_pdc_pc,
    lv_pdc_start,
    lv_pdc_open,
    lv_pdc_rvc,
    lv_pdc_cfi,
    lv_pdc_enc,
    lv_pdc_end,
    lv_pdc_taken,
    lv_pdc_tslot,
    lv_pdc_target,
    lv_pdc_slot,
    lv_pdc_subst,
    lv_pdc_adopt,
    lv_pdc_adopt_lo,
    lv_pdc_adopt_hi,
    lv_pdc_reconv,
    lv_pdc_other,
    lv_pdc_valid,
    lv_pdc_report,
    lv_pdc_keep,
    lv_pdc_off,
    lv_pdc_rep_rvc,
    lv_pdc_rep_cfi,
    lv_pdc_rep_target,
    lv_pdc_jumper,
    lv_pdc_br_slot,
    lv_pdc_pred_taken,
    lv_pdc_redirect_taken,
    lv_pdc_redirect_target,
    lv_pdc_bad_target
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam HW = LV_FB_HW;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam OFS_W = 22;
  localparam HI_W = LV_VA_W - OFS_W;

  // Block and its instructions
  input wire [LV_VA_W-1:0] lv_pdc_pc;
  input wire [HW-1:0] lv_pdc_start;
  input wire [HW-1:0] lv_pdc_open;
  input wire [HW-1:0] lv_pdc_rvc;
  input wire [HW*LV_CFI_W-1:0] lv_pdc_cfi;
  input wire [HW*LV_VA_W-1:0] lv_pdc_enc;

  // Prediction of the block
  input wire [END_W-1:0] lv_pdc_end;
  input wire lv_pdc_taken;
  input wire lv_pdc_tslot;
  input wire [LV_VA_W-1:0] lv_pdc_target;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_pdc_slot;
  input wire lv_pdc_subst;

  // Jumper adoption
  input wire lv_pdc_adopt;
  input wire [END_W-1:0] lv_pdc_adopt_lo;
  input wire [END_W-1:0] lv_pdc_adopt_hi;
  input wire [LV_VA_W-1:0] lv_pdc_reconv;
  input wire [LV_VA_W-1:0] lv_pdc_other;

  // First problem
  output wire lv_pdc_valid;
  output wire [HW-1:0] lv_pdc_report;
  output reg [HW-1:0] lv_pdc_keep;
  output reg [OFF_W-1:0] lv_pdc_off;
  output reg lv_pdc_rep_rvc;
  output reg [LV_CFI_W-1:0] lv_pdc_rep_cfi;
  output wire [LV_VA_W-1:0] lv_pdc_rep_target;
  output wire [HW-1:0] lv_pdc_jumper;

  // Prediction of each instruction
  output wire [HW*LV_SLOT_W-1:0] lv_pdc_br_slot;
  output wire [HW-1:0] lv_pdc_pred_taken;
  output wire [HW-1:0] lv_pdc_redirect_taken;
  output wire [HW*LV_VA_W-1:0] lv_pdc_redirect_target;
  output wire lv_pdc_bad_target;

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

  wire [HI_W-1:0] lv_pc_hi_inc = lv_pdc_pc[LV_VA_W-1:OFS_W] + 1'b1;
  wire [HI_W-1:0] lv_pc_hi_dec = lv_pdc_pc[LV_VA_W-1:OFS_W] - 1'b1;

  // ===========================================================================
  // Instruction classes
  // ===========================================================================

  wire [  HW-1:0] lv_whole;
  wire [  HW-1:0] lv_direct;
  wire [  HW-1:0] lv_branch;
  wire [  HW-1:0] lv_jump;

  genvar gi;
  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_class
      wire [LV_CFI_W-1:0] lv_type = lv_pdc_cfi[gi*LV_CFI_W+:LV_CFI_W];

      assign lv_whole[gi]  = lv_pdc_start[gi] && lv_pdc_open[gi] && (gi < lv_pdc_end);
      assign lv_direct[gi] = (lv_type == LV_CFI_JAL) || (lv_type == LV_CFI_CALL);
      assign lv_branch[gi] = (lv_type == LV_CFI_BR);
      assign lv_jump[gi]   = lv_pdc_start[gi] && (lv_type == LV_CFI_JAL);
    end
  endgenerate

  // ===========================================================================
  // Slot match
  // ===========================================================================

  reg [HW-1:0] lv_match[0:LV_FB_SLOTS-1];
  reg [HW-1:0] lv_slot_prob;
  integer i;
  integer j;

  always @(*) begin
    lv_slot_prob = {HW{1'b0}};
    for (j = 0; j < LV_FB_SLOTS; j = j + 1) begin : slot_check
      reg                lv_chk_valid;
      reg [   OFF_W-1:0] lv_chk_off;
      reg [LV_CFI_W-1:0] lv_chk_cfi;
      reg                lv_chk_rvc;
      reg                lv_checked;
      reg [   OFF_W-1:0] lv_cover;

      lv_chk_valid = lv_pdc_slot[j*LV_SI_W+LV_SI_VALID];
      lv_chk_off   = lv_pdc_slot[j*LV_SI_W+LV_SI_OFF_LO+:OFF_W];
      lv_chk_cfi   = lv_pdc_slot[j*LV_SI_W+LV_SI_CFI_LO+:LV_CFI_W];
      lv_chk_rvc   = lv_pdc_slot[j*LV_SI_W+LV_SI_RVC];

      for (i = 0; i < HW; i = i + 1) begin
        lv_match[j][i] = lv_chk_valid && (lv_chk_off == i[OFF_W-1:0]) && lv_pdc_start[i] &&
            (lv_pdc_cfi[i*LV_CFI_W+:LV_CFI_W] == lv_chk_cfi) && (lv_pdc_rvc[i] == lv_chk_rvc);
      end

      // A slot inside a 32-bit instruction is reported at that instruction
      lv_checked = lv_chk_valid && ({1'b0, lv_chk_off} < lv_pdc_end) && lv_pdc_open[lv_chk_off];
      lv_cover = (lv_pdc_start[lv_chk_off] || (lv_chk_off == {OFF_W{1'b0}})) ? lv_chk_off :
          lv_chk_off - 1'b1;
      if (lv_checked && !(|lv_match[j])) begin
        lv_slot_prob[lv_cover] = 1'b1;
      end
    end
  end

  // The ending slot's instruction and its encoded target. A flagged jumper's
  // slot carries its substituted target, so that target is not compared.
  wire [OFF_W-1:0] lv_toff = lv_pdc_tslot ? lv_pdc_slot[LV_SI_W+LV_SI_OFF_LO+:OFF_W] :
      lv_pdc_slot[LV_SI_OFF_LO+:OFF_W];
  wire [HW-1:0] lv_taken_at = !lv_pdc_taken ? {HW{1'b0}} : lv_pdc_tslot ? lv_match[1] : lv_match[0];

  assign lv_pdc_bad_target = !lv_pdc_subst &&
      (lv_pdc_enc[lv_toff*LV_VA_W+:LV_VA_W] != lv_pdc_target);

  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_slot
      assign lv_pdc_br_slot[gi*LV_SLOT_W+:LV_SLOT_W] = lv_match[0][gi] ? LV_SLOT_0 :
          lv_match[1][gi] ? LV_SLOT_1 : LV_SLOT_NONE;
    end
  endgenerate

  // ===========================================================================
  // Problems and the first one
  // ===========================================================================

  reg [         HW-1:0] lv_prob;
  reg [         HW-1:0] lv_fit;
  reg [HW*LV_CFI_W-1:0] lv_rep_cfi;
  reg [ HW*LV_VA_W-1:0] lv_rep_tgt;

  always @(*) begin
    for (i = 0; i < HW; i = i + 1) begin : position
      reg               lv_use_enc;
      reg [  OFS_W-1:0] lv_fall_step;
      reg [LV_VA_W-1:0] lv_fall;

      lv_prob[i] = lv_slot_prob[i] ||
          (lv_whole[i] && lv_direct[i] && !lv_taken_at[i]) ||
          (lv_whole[i] && lv_taken_at[i] && (lv_direct[i] || lv_branch[i]) && lv_pdc_bad_target) ||
          (lv_whole[i] && !lv_pdc_rvc[i] && (i + 2 > lv_pdc_end));

      // Report fields of the instruction at this position
      lv_fall_step = {{(OFS_W - OFF_W - 1) {1'b0}}, i[OFF_W-1:0], 1'b0} +
          (lv_pdc_rvc[i] ? 22'd2 : 22'd4);
      lv_fall = add_short(lv_pdc_pc, lv_pc_hi_inc, lv_pc_hi_dec, lv_fall_step);
      lv_use_enc = lv_direct[i] || (lv_taken_at[i] && lv_branch[i]);
      if (lv_direct[i] || lv_taken_at[i]) begin
        lv_rep_cfi[i*LV_CFI_W+:LV_CFI_W] = lv_pdc_cfi[i*LV_CFI_W+:LV_CFI_W];
      end else begin
        lv_rep_cfi[i*LV_CFI_W+:LV_CFI_W] = LV_CFI_NONE;
      end
      if (lv_use_enc) begin
        lv_rep_tgt[i*LV_VA_W+:LV_VA_W] = lv_pdc_enc[i*LV_VA_W+:LV_VA_W];
      end else if (lv_taken_at[i]) begin
        lv_rep_tgt[i*LV_VA_W+:LV_VA_W] = lv_pdc_target;
      end else begin
        lv_rep_tgt[i*LV_VA_W+:LV_VA_W] = lv_fall;
      end

      // Each position compares its own encoded target with the reconvergence
      // point, so only the first problem remains behind the check.
      lv_fit[i] = lv_pdc_adopt && lv_jump[i] && ({1'b0, i[OFF_W-1:0]} >= lv_pdc_adopt_lo) &&
          ({1'b0, i[OFF_W-1:0]} < lv_pdc_adopt_hi) &&
          (lv_pdc_enc[i*LV_VA_W+:LV_VA_W] == lv_pdc_reconv);
    end

    // Positions before the first problem, as an OR over the positions below
    for (i = 0; i < HW; i = i + 1) begin
      lv_pdc_keep[i] = !(|(lv_prob & ((1 << i) - 1)));
    end
  end

  assign lv_pdc_valid = |lv_prob;
  assign lv_pdc_report = lv_prob & lv_pdc_keep;
  assign lv_pdc_jumper = lv_fit & lv_pdc_report;

  // Fields of each position as if it were reported, so that the buffer write
  // selects them by position and not from the OR over the positions
  assign lv_pdc_pred_taken = lv_taken_at;
  generate
    for (gi = 0; gi < HW; gi = gi + 1) begin : g_redirect
      assign lv_pdc_redirect_taken[gi] = (lv_rep_cfi[gi*LV_CFI_W+:LV_CFI_W] != LV_CFI_NONE);
      assign lv_pdc_redirect_target[gi*LV_VA_W+:LV_VA_W] = lv_fit[gi] ? lv_pdc_other :
          lv_rep_tgt[gi*LV_VA_W+:LV_VA_W];
    end
  endgenerate

  // ===========================================================================
  // Reported fields
  // ===========================================================================

  // At most one position is reported, so its fields are ORed in rather than
  // chained through priority selects
  reg [LV_VA_W-1:0] lv_raw_target;

  always @(*) begin
    lv_pdc_off     = {OFF_W{1'b0}};
    lv_pdc_rep_rvc = 1'b0;
    lv_pdc_rep_cfi = LV_CFI_NONE;
    lv_raw_target  = {LV_VA_W{1'b0}};
    for (i = 0; i < HW; i = i + 1) begin
      lv_pdc_off = lv_pdc_off | ({OFF_W{lv_pdc_report[i]}} & i[OFF_W-1:0]);
      lv_pdc_rep_rvc = lv_pdc_rep_rvc | (lv_pdc_report[i] && lv_pdc_rvc[i]);
      lv_pdc_rep_cfi = lv_pdc_rep_cfi |
          ({LV_CFI_W{lv_pdc_report[i]}} & lv_rep_cfi[i*LV_CFI_W+:LV_CFI_W]);
      lv_raw_target = lv_raw_target |
          ({LV_VA_W{lv_pdc_report[i]}} & lv_rep_tgt[i*LV_VA_W+:LV_VA_W]);
    end
  end

  // An adopted jumper redirects to the start of the other path
  assign lv_pdc_rep_target = (|lv_pdc_jumper) ? lv_pdc_other : lv_raw_target;

endmodule
