// =============================================================================
// lv_uopc_u2.v : u2 block check, PCs and p2 fix registers
// =============================================================================

module lv_uopc_u2 (
    clk,
    rst_n,
    lv_flush_all,
    lv_mask_q,
    lv_load_u1,
    lv_idx_u1,
    lv_read_u1,
    lv_pc_u1,
    lv_end_u1,
    lv_strad_u1,
    lv_two_u1,
    lv_ubi_end_u1,
    lv_ubi_taken_u1,
    lv_ubi_tslot_u1,
    lv_ubi_target_u1,
    lv_ubi_slot_u1,
    lv_urgn_valid_u1,
    lv_urgn_entry_u1,
    lv_urgn_guard_u1,
    lv_urgn_goff_u1,
    lv_urgn_jumper_u1,
    lv_urgn_joff_u1,
    lv_urgn_adopt_u1,
    lv_urgn_adopt_lo_u1,
    lv_urgn_adopt_hi_u1,
    lv_urgn_reconv_u1,
    lv_urgn_target_u1,
    lv_urgn_gpc_u1,
    lv_urgn_type3_u1,
    lv_urgn_grvc_u1,
    lv_rdata_u2,
    lv_lines_u2,
    lv_idx_u2,
    lv_upd_valid_u2,
    lv_upd_idx_u2,
    lv_upd_off_u2,
    lv_upd_rvc_u2,
    lv_upd_cfi_u2,
    lv_upd_target_u2,
    lv_upd_jumper_u2,
    lv_uc_done_u2,
    lv_uc_done_idx_u2,
    lv_uop_valid_u2,
    lv_uop_rec_u2,
    lv_uop_pc_u2,
    lv_uop_blk_end_u2,
    lv_uop_seg_end_u2,
    lv_uop_taken_u2,
    lv_uop_target_u2,
    lv_uop_br_slot_u2,
    lv_uop_rgn_u2,
    lv_ufix_valid_p2,
    lv_ufix_idx_p2,
    lv_ufix_end_p2,
    lv_ufix_taken_p2,
    lv_ufix_target_p2,
    lv_rgn_valid_p2,
    lv_rgn_entry_p2,
    lv_rgn_guard_p2,
    lv_rgn_goff_p2,
    lv_rgn_jumper_p2,
    lv_rgn_joff_p2,
    lv_fix_apply,
    lv_fix_idx,
    lv_fix_end,
    lv_fix_taken,
    lv_fix_target,
    lv_fix_rgn_valid,
    lv_fix_rgn_entry,
    lv_fix_rgn_guard,
    lv_fix_rgn_goff,
    lv_fix_rgn_jumper,
    lv_fix_rgn_joff
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  `include "lv_uopc.vh"

  localparam HW = LV_FB_HW;
  localparam UOPS = LV_UC_BLK_UOPS;
  localparam LINE = LV_UC_LINE_UOPS;
  localparam REC_W = LV_UC_REC_W;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam LOW_W = 6;
  localparam OFS_W = 34;
  localparam HI_W = LV_VA_W - OFS_W;
  localparam FIX_W = LV_FTQ_IDX_W + END_W + 1 + LV_VA_W + 1 + LV_PRED_IDX_W + 1 + OFF_W + 1 + OFF_W;

  // u2 states
  localparam U2_W = 2;
  localparam U2_IDLE = 2'd0;
  localparam U2_HOLD = 2'd1;
  localparam U2_EMIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_mask_q;

  // Block leaving its first u1 cycle
  input wire lv_load_u1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_u1;
  input wire lv_read_u1;
  input wire [LV_VA_W-1:0] lv_pc_u1;
  input wire [END_W-1:0] lv_end_u1;
  input wire lv_strad_u1;
  input wire lv_two_u1;
  input wire [END_W-1:0] lv_ubi_end_u1;
  input wire lv_ubi_taken_u1;
  input wire lv_ubi_tslot_u1;
  input wire [LV_VA_W-1:0] lv_ubi_target_u1;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_ubi_slot_u1;
  input wire lv_urgn_valid_u1;
  input wire [LV_PRED_IDX_W-1:0] lv_urgn_entry_u1;
  input wire lv_urgn_guard_u1;
  input wire [OFF_W-1:0] lv_urgn_goff_u1;
  input wire lv_urgn_jumper_u1;
  input wire [OFF_W-1:0] lv_urgn_joff_u1;
  input wire lv_urgn_adopt_u1;
  input wire [END_W-1:0] lv_urgn_adopt_lo_u1;
  input wire [END_W-1:0] lv_urgn_adopt_hi_u1;
  input wire [LV_VA_W-1:0] lv_urgn_reconv_u1;
  input wire [LV_VA_W-1:0] lv_urgn_target_u1;
  input wire [LV_VA_W-1:0] lv_urgn_gpc_u1;
  input wire lv_urgn_type3_u1;
  input wire lv_urgn_grvc_u1;
  input wire [LV_UC_ROW_W-1:0] lv_rdata_u2;

  // u2 occupancy
  output wire [1:0] lv_lines_u2;
  output reg [LV_FTQ_IDX_W-1:0] lv_idx_u2;

  // Predecode redirect and hand-off
  output wire lv_upd_valid_u2;
  output wire [LV_FTQ_IDX_W-1:0] lv_upd_idx_u2;
  output wire [OFF_W-1:0] lv_upd_off_u2;
  output wire lv_upd_rvc_u2;
  output wire [LV_CFI_W-1:0] lv_upd_cfi_u2;
  output wire [LV_VA_W-1:0] lv_upd_target_u2;
  output wire lv_upd_jumper_u2;
  output wire lv_uc_done_u2;
  output wire [LV_FTQ_IDX_W-1:0] lv_uc_done_idx_u2;

  // Micro-ops for the queue, a prefix of the 16 record positions
  output wire [UOPS-1:0] lv_uop_valid_u2;
  output wire [UOPS*REC_W-1:0] lv_uop_rec_u2;
  output wire [UOPS*LV_VA_W-1:0] lv_uop_pc_u2;
  output wire [UOPS-1:0] lv_uop_blk_end_u2;
  output wire [UOPS-1:0] lv_uop_seg_end_u2;
  output wire [UOPS-1:0] lv_uop_taken_u2;
  output wire [UOPS*LV_VA_W-1:0] lv_uop_target_u2;
  output wire [UOPS*LV_SLOT_W-1:0] lv_uop_br_slot_u2;
  output wire [UOPS*LV_PRED_RGN_W-1:0] lv_uop_rgn_u2;

  // p2 change of a cache-path block
  input wire lv_ufix_valid_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_ufix_idx_p2;
  input wire [END_W-1:0] lv_ufix_end_p2;
  input wire lv_ufix_taken_p2;
  input wire [LV_VA_W-1:0] lv_ufix_target_p2;
  input wire lv_rgn_valid_p2;
  input wire [LV_PRED_IDX_W-1:0] lv_rgn_entry_p2;
  input wire lv_rgn_guard_p2;
  input wire [OFF_W-1:0] lv_rgn_goff_p2;
  input wire lv_rgn_jumper_p2;
  input wire [OFF_W-1:0] lv_rgn_joff_p2;

  // Change applied in this cycle
  output wire lv_fix_apply;
  output wire [LV_FTQ_IDX_W-1:0] lv_fix_idx;
  output wire [END_W-1:0] lv_fix_end;
  output wire lv_fix_taken;
  output wire [LV_VA_W-1:0] lv_fix_target;
  output wire lv_fix_rgn_valid;
  output wire [LV_PRED_IDX_W-1:0] lv_fix_rgn_entry;
  output wire lv_fix_rgn_guard;
  output wire [OFF_W-1:0] lv_fix_rgn_goff;
  output wire lv_fix_rgn_jumper;
  output wire [OFF_W-1:0] lv_fix_rgn_joff;

  // Mask padded to every index value
  wire [(1 << LV_FTQ_IDX_W)-1:0] lv_mask_wide = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_mask_q
  };

  // ===========================================================================
  // u2 register
  // ===========================================================================

  reg [U2_W-1:0] lv_state_u2;
  reg [LV_VA_W-1:0] lv_pc_u2;
  reg [END_W-1:0] lv_end_u2;
  reg lv_strad_u2;
  reg lv_two_u2;
  reg [END_W-1:0] lv_bend_u2;
  reg [END_W-1:0] lv_kept_u2;
  reg lv_btaken_u2;
  reg lv_btslot_u2;
  reg [LV_VA_W-1:0] lv_btarget_u2;
  reg [LV_FB_SLOTS*LV_SI_W-1:0] lv_bslot_u2;
  reg lv_rvalid_u2;
  reg [LV_PRED_IDX_W-1:0] lv_rentry_u2;
  reg lv_rguard_u2;
  reg [OFF_W-1:0] lv_rgoff_u2;
  reg lv_rjumper_u2;
  reg [OFF_W-1:0] lv_rjoff_u2;
  reg lv_radopt_u2;
  reg [END_W-1:0] lv_radopt_lo_u2;
  reg [END_W-1:0] lv_radopt_hi_u2;
  reg [LV_VA_W-1:0] lv_rreconv_u2;
  reg [LV_VA_W-1:0] lv_rtarget_u2;
  reg [LV_VA_W-1:0] lv_rgpc_u2;
  reg lv_rtype3_u2;
  reg lv_rgrvc_u2;
  reg [LV_UC_ROW_W-1:0] lv_hold_u2;
  wire lv_busy_u2;

  // Limit the kept range by the line as f0 looked it up. A hit between the part 1 and part 0
  // writes of a longer line reads the new part 1, and its records past the old end come from
  // the fetch path as the rest of the block.
  wire [END_W-1:0] lv_cover_u1 = lv_end_u1 + {{(END_W - 1) {1'b0}}, lv_strad_u1};
  wire [END_W-1:0] lv_kept_u1 = (lv_ubi_end_u1 < lv_cover_u1) ? lv_ubi_end_u1 : lv_cover_u1;

  wire lv_drop_u2 = (lv_state_u2 != U2_IDLE) && lv_mask_wide[lv_idx_u2];
  wire lv_emit_u2 = (lv_state_u2 == U2_EMIT) && !lv_drop_u2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_state_u2 <= U2_IDLE;
    end else if (lv_flush_all) begin
      lv_state_u2 <= U2_IDLE;
    end else if (lv_load_u1) begin
      lv_state_u2 <= lv_two_u1 ? U2_HOLD : U2_EMIT;
    end else if ((lv_state_u2 == U2_HOLD) && !lv_drop_u2) begin
      lv_state_u2 <= U2_EMIT;
    end else begin
      lv_state_u2 <= U2_IDLE;
    end
  end

  always @(posedge clk) begin
    if (lv_load_u1) begin
      lv_idx_u2       <= lv_idx_u1;
      lv_pc_u2        <= lv_pc_u1;
      lv_end_u2       <= lv_end_u1;
      lv_strad_u2     <= lv_strad_u1;
      lv_two_u2       <= lv_two_u1;
      lv_bend_u2      <= lv_ubi_end_u1;
      lv_kept_u2      <= lv_kept_u1;
      lv_btaken_u2    <= lv_ubi_taken_u1;
      lv_btslot_u2    <= lv_ubi_tslot_u1;
      lv_btarget_u2   <= lv_ubi_target_u1;
      lv_bslot_u2     <= lv_ubi_slot_u1;
      lv_rvalid_u2    <= lv_urgn_valid_u1;
      lv_rentry_u2    <= lv_urgn_entry_u1;
      lv_rguard_u2    <= lv_urgn_guard_u1;
      lv_rgoff_u2     <= lv_urgn_goff_u1;
      lv_rjumper_u2   <= lv_urgn_jumper_u1;
      lv_rjoff_u2     <= lv_urgn_joff_u1;
      lv_radopt_u2    <= lv_urgn_adopt_u1;
      lv_radopt_lo_u2 <= lv_urgn_adopt_lo_u1;
      lv_radopt_hi_u2 <= lv_urgn_adopt_hi_u1;
      lv_rreconv_u2   <= lv_urgn_reconv_u1;
      lv_rtarget_u2   <= lv_urgn_target_u1;
      lv_rgpc_u2      <= lv_urgn_gpc_u1;
      lv_rtype3_u2    <= lv_urgn_type3_u1;
      lv_rgrvc_u2     <= lv_urgn_grvc_u1;
    end
    if (lv_state_u2 == U2_HOLD) begin
      lv_hold_u2 <= lv_rdata_u2;
    end
  end

  assign lv_busy_u2 = (lv_state_u2 != U2_IDLE);
  assign lv_lines_u2 = (lv_state_u2 == U2_IDLE) ? 2'd0 :
      ((lv_state_u2 == U2_EMIT) && lv_two_u2) ? 2'd2 : 2'd1;

  // ===========================================================================
  // Records in program order
  // ===========================================================================

  wire [LV_UC_CNT_W-1:0] lv_cnt0 = lv_two_u2 ? lv_hold_u2[LV_UC_ROW_CNT_LO+:LV_UC_CNT_W] :
      lv_rdata_u2[LV_UC_ROW_CNT_LO+:LV_UC_CNT_W];
  wire [LV_UC_CNT_W-1:0] lv_cnt1 = lv_two_u2 ? lv_rdata_u2[LV_UC_ROW_CNT_LO+:LV_UC_CNT_W] :
      {LV_UC_CNT_W{1'b0}};

  wire [REC_W-1:0] lv_rec[0:UOPS-1];
  wire [UOPS-1:0] lv_exist;
  wire [OFF_W-1:0] lv_off[0:UOPS-1];
  wire [UOPS-1:0] lv_in_end;

  genvar gi;
  generate
    for (gi = 0; gi < UOPS; gi = gi + 1) begin : g_rec
      if (gi < LINE) begin : g_part0
        assign lv_rec[gi] = lv_two_u2 ? lv_hold_u2[gi*REC_W+:REC_W] : lv_rdata_u2[gi*REC_W+:REC_W];
        assign lv_exist[gi] = (lv_cnt0 > gi);
      end else begin : g_part1
        assign lv_rec[gi]   = lv_rdata_u2[(gi-LINE)*REC_W+:REC_W];
        assign lv_exist[gi] = (lv_cnt1 > gi - LINE);
      end
      assign lv_off[gi] = lv_rec[gi][LV_UC_REC_OFF_LO+:OFF_W];
      assign lv_in_end[gi] = lv_exist[gi] && ({1'b0, lv_off[gi]} < lv_kept_u2);
    end
  endgenerate

  // ===========================================================================
  // Predecode check inputs by halfword
  // ===========================================================================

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

  wire [HI_W-1:0] lv_hi_inc = lv_pc_u2[LV_VA_W-1:OFS_W] + 1'b1;
  wire [HI_W-1:0] lv_hi_dec = lv_pc_u2[LV_VA_W-1:OFS_W] - 1'b1;

  // Encoded target of each record
  wire [LV_VA_W-1:0] lv_enc_rec[0:UOPS-1];
  generate
    for (gi = 0; gi < UOPS; gi = gi + 1) begin : g_enc
      wire [LV_IMM_W-1:0] lv_dofs = lv_rec[gi][LV_UC_REC_IMM_LO+:LV_IMM_W];
      wire [OFS_W-1:0] lv_step = {{(OFS_W - OFF_W - 1) {1'b0}}, lv_off[gi], 1'b0} +
          {{(OFS_W - LV_IMM_W) {lv_dofs[LV_IMM_W-1]}}, lv_dofs};
      assign lv_enc_rec[gi] = add_short(lv_pc_u2, lv_hi_inc, lv_hi_dec, lv_step);
    end
  endgenerate

  // A straddler held at the line end does not lie wholly in the block, and its
  // halfword is left unchecked as at a page end on the fetch path
  wire [OFF_W-1:0] lv_last_hw = lv_end_u2[OFF_W-1:0] - 1'b1;

  reg [HW-1:0] lv_start;
  reg [HW-1:0] lv_open;
  reg [HW-1:0] lv_rvc;
  reg [HW*LV_CFI_W-1:0] lv_cfi;
  reg [HW*LV_VA_W-1:0] lv_enc;
  integer h;
  integer r;
  always @(*) begin
    lv_start = {HW{1'b0}};
    lv_rvc   = {HW{1'b0}};
    lv_cfi   = {HW * LV_CFI_W{1'b0}};
    lv_enc   = {HW * LV_VA_W{1'b0}};
    for (h = 0; h < HW; h = h + 1) begin
      lv_open[h] = (h < lv_end_u2) && !(lv_strad_u2 && (h[OFF_W-1:0] == lv_last_hw));
      for (r = 0; r < UOPS; r = r + 1) begin
        if (lv_in_end[r] && (lv_off[r] == h[OFF_W-1:0])) begin
          lv_start[h] = lv_open[h];
          lv_rvc[h] = lv_rec[r][LV_UC_REC_RVC];
          lv_cfi[h*LV_CFI_W+:LV_CFI_W] = lv_rec[r][LV_UC_REC_CFI_LO+:LV_CFI_W];
          lv_enc[h*LV_VA_W+:LV_VA_W] = lv_enc_rec[r];
        end
      end
    end
  end

  // Start of the other path, the guard's fall-through for type 3
  wire [LV_VA_W-1:0] lv_gfall = lv_rgpc_u2 + (lv_rgrvc_u2 ? 64'd2 : 64'd4);
  wire [LV_VA_W-1:0] lv_other = lv_rtype3_u2 ? lv_gfall : lv_rtarget_u2;

  wire lv_pd_valid;
  wire [HW-1:0] lv_pd_report;
  wire [HW-1:0] lv_pd_keep;
  wire [OFF_W-1:0] lv_pd_off;
  wire lv_pd_rvc;
  wire [LV_CFI_W-1:0] lv_pd_cfi;
  wire [LV_VA_W-1:0] lv_pd_target;
  wire [HW-1:0] lv_pd_jumper;
  wire [HW*LV_SLOT_W-1:0] lv_pd_br_slot;
  wire [HW-1:0] lv_pd_pred_taken;
  wire [HW-1:0] lv_pd_redir_taken;
  wire [HW*LV_VA_W-1:0] lv_pd_redir_target;

  // The aligner alone checks a joined instruction against its target
  /* verilator lint_off UNUSEDSIGNAL */
  wire lv_pd_bad_target;
  /* verilator lint_on UNUSEDSIGNAL */

  lv_pd_check u_pd_check (
      .lv_pdc_pc             (lv_pc_u2),
      .lv_pdc_start          (lv_start),
      .lv_pdc_open           (lv_open),
      .lv_pdc_rvc            (lv_rvc),
      .lv_pdc_cfi            (lv_cfi),
      .lv_pdc_enc            (lv_enc),
      .lv_pdc_end            (lv_bend_u2),
      .lv_pdc_taken          (lv_btaken_u2),
      .lv_pdc_tslot          (lv_btslot_u2),
      .lv_pdc_target         (lv_btarget_u2),
      .lv_pdc_slot           (lv_bslot_u2),
      .lv_pdc_subst          (lv_rvalid_u2 && lv_rjumper_u2),
      .lv_pdc_adopt          (lv_rvalid_u2 && lv_radopt_u2),
      .lv_pdc_adopt_lo       (lv_radopt_lo_u2),
      .lv_pdc_adopt_hi       (lv_radopt_hi_u2),
      .lv_pdc_reconv         (lv_rreconv_u2),
      .lv_pdc_other          (lv_other),
      .lv_pdc_valid          (lv_pd_valid),
      .lv_pdc_report         (lv_pd_report),
      .lv_pdc_keep           (lv_pd_keep),
      .lv_pdc_off            (lv_pd_off),
      .lv_pdc_rep_rvc        (lv_pd_rvc),
      .lv_pdc_rep_cfi        (lv_pd_cfi),
      .lv_pdc_rep_target     (lv_pd_target),
      .lv_pdc_jumper         (lv_pd_jumper),
      .lv_pdc_br_slot        (lv_pd_br_slot),
      .lv_pdc_pred_taken     (lv_pd_pred_taken),
      .lv_pdc_redirect_taken (lv_pd_redir_taken),
      .lv_pdc_redirect_target(lv_pd_redir_target),
      .lv_pdc_bad_target     (lv_pd_bad_target)
  );

  // ===========================================================================
  // Micro-op fields
  // ===========================================================================

  // The micro-ops from the line end on are the rest of the block
  wire [END_W-1:0] lv_cover = lv_end_u2 + {{(END_W - 1) {1'b0}}, lv_strad_u2};
  wire lv_rest = !lv_pd_valid && (lv_bend_u2 > lv_cover);

  // A straddler held whole at the line end takes the slot that matches it,
  // and ends the block taken when that slot ends it
  wire [LV_SI_W-1:0] lv_sdesc0 = lv_bslot_u2[0+:LV_SI_W];
  wire [LV_SI_W-1:0] lv_sdesc1 = lv_bslot_u2[LV_SI_W+:LV_SI_W];
  reg [LV_CFI_W-1:0] lv_scfi;
  always @(*) begin
    lv_scfi = {LV_CFI_W{1'b0}};
    for (r = 0; r < UOPS; r = r + 1) begin
      if (lv_in_end[r] && (lv_off[r] == lv_last_hw)) begin
        lv_scfi = lv_rec[r][LV_UC_REC_CFI_LO+:LV_CFI_W];
      end
    end
  end
  wire lv_smatch0 = lv_strad_u2 && lv_sdesc0[LV_SI_VALID] && !lv_sdesc0[LV_SI_RVC] &&
      (lv_sdesc0[LV_SI_OFF_LO+:OFF_W] == lv_last_hw) && (lv_sdesc0[LV_SI_CFI_LO+:LV_CFI_W] == lv_scfi);
  wire lv_smatch1 = lv_strad_u2 && lv_sdesc1[LV_SI_VALID] && !lv_sdesc1[LV_SI_RVC] &&
      (lv_sdesc1[LV_SI_OFF_LO+:OFF_W] == lv_last_hw) && (lv_sdesc1[LV_SI_CFI_LO+:LV_CFI_W] == lv_scfi);
  wire [LV_SLOT_W-1:0] lv_sslot = lv_smatch0 ? LV_SLOT_0 : lv_smatch1 ? LV_SLOT_1 : LV_SLOT_NONE;
  wire lv_strad_taken = lv_btaken_u2 && (lv_btslot_u2 ? lv_smatch1 : lv_smatch0);

  wire [LV_VA_W-LOW_W-1:0] lv_pc_hi_inc = lv_pc_u2[LV_VA_W-1:LOW_W] + 1'b1;
  wire [UOPS-1:0] lv_keep_rec;
  wire [UOPS-1:0] lv_valid = lv_emit_u2 ? (lv_in_end & lv_keep_rec) : {UOPS{1'b0}};

  generate
    for (gi = 0; gi < UOPS; gi = gi + 1) begin : g_uop
      wire [OFF_W-1:0] lv_h = lv_off[gi];
      wire lv_rep = lv_pd_valid && lv_pd_report[lv_h];
      wire lv_at_strad = lv_strad_u2 && !lv_rec[gi][LV_UC_REC_RVC] && (lv_h == lv_last_hw);
      wire lv_st = lv_strad_taken && lv_at_strad;
      wire lv_pt = lv_pd_pred_taken[lv_h] || lv_st;
      wire lv_taken = lv_rep ? lv_pd_redir_taken[lv_h] : lv_pt;
      wire lv_last;
      wire [LOW_W:0] lv_low = {1'b0, lv_pc_u2[LOW_W-1:0]} + {{(LOW_W - OFF_W) {1'b0}}, lv_h, 1'b0};
      wire lv_at_guard = lv_rguard_u2 && (lv_rgoff_u2 == lv_h);
      wire lv_flag_guard = lv_at_guard && !lv_rep &&
          (lv_rec[gi][LV_UC_REC_CFI_LO+:LV_CFI_W] == LV_CFI_BR);

      assign lv_keep_rec[gi] = lv_pd_keep[lv_h];
      if (gi < UOPS - 1) begin : g_mid
        assign lv_last = lv_valid[gi] && !lv_valid[gi+1];
      end else begin : g_end
        assign lv_last = lv_valid[gi];
      end

      assign lv_uop_rec_u2[gi*REC_W+:REC_W] = lv_rec[gi];
      assign lv_uop_pc_u2[gi*LV_VA_W+:LV_VA_W] = {
        lv_low[LOW_W] ? lv_pc_hi_inc : lv_pc_u2[LV_VA_W-1:LOW_W], lv_low[LOW_W-1:0]
      };
      assign lv_uop_seg_end_u2[gi] = lv_last;
      assign lv_uop_blk_end_u2[gi] = lv_last && !lv_rest;
      assign lv_uop_taken_u2[gi] = lv_taken;
      assign lv_uop_target_u2[gi*LV_VA_W+:LV_VA_W] = !lv_taken ? {LV_VA_W{1'b0}} :
          lv_rep ? lv_pd_redir_target[lv_h*LV_VA_W+:LV_VA_W] : lv_btarget_u2;
      assign lv_uop_br_slot_u2[gi*LV_SLOT_W+:LV_SLOT_W] = lv_at_strad ? lv_sslot :
          lv_pd_br_slot[lv_h*LV_SLOT_W+:LV_SLOT_W];
      assign lv_uop_rgn_u2[gi*LV_PRED_RGN_W+LV_PRED_RGN_VALID] =
          lv_rvalid_u2 && !(lv_at_guard && !lv_flag_guard);
      assign lv_uop_rgn_u2[gi*LV_PRED_RGN_W+LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W] = lv_rentry_u2;
      assign lv_uop_rgn_u2[gi*LV_PRED_RGN_W+LV_PRED_RGN_GUARD] = lv_rvalid_u2 && lv_flag_guard;
      assign lv_uop_rgn_u2[gi*LV_PRED_RGN_W+LV_PRED_RGN_JUMPER] = lv_rvalid_u2 &&
          ((lv_rjumper_u2 && (lv_rjoff_u2 == lv_h) && !lv_rep) || (lv_rep && lv_pd_jumper[lv_h]));
    end
  endgenerate

  assign lv_uop_valid_u2   = lv_valid;

  // ===========================================================================
  // Redirect and hand-off
  // ===========================================================================

  assign lv_upd_valid_u2   = lv_emit_u2 && lv_pd_valid;
  assign lv_upd_idx_u2     = lv_idx_u2;
  assign lv_upd_off_u2     = lv_pd_off;
  assign lv_upd_rvc_u2     = lv_pd_rvc;
  assign lv_upd_cfi_u2     = lv_pd_cfi;
  assign lv_upd_target_u2  = lv_pd_target;
  assign lv_upd_jumper_u2  = |lv_pd_jumper;
  assign lv_uc_done_u2     = lv_emit_u2;
  assign lv_uc_done_idx_u2 = lv_idx_u2;

  // ===========================================================================
  // p2 fix registers
  // ===========================================================================

  reg [1:0] lv_fv_q;
  reg [FIX_W-1:0] lv_fd_q[0:LV_UC_FIX_N-1];

  wire [FIX_W-1:0] lv_fix_in = {
    lv_ufix_idx_p2,
    lv_ufix_end_p2,
    lv_ufix_taken_p2,
    lv_ufix_target_p2,
    lv_rgn_valid_p2,
    lv_rgn_entry_p2,
    lv_rgn_guard_p2,
    lv_rgn_goff_p2,
    lv_rgn_jumper_p2,
    lv_rgn_joff_p2
  };

  wire [LV_FTQ_IDX_W-1:0] lv_fi0 = lv_fd_q[0][FIX_W-1-:LV_FTQ_IDX_W];
  wire [LV_FTQ_IDX_W-1:0] lv_fi1 = lv_fd_q[1][FIX_W-1-:LV_FTQ_IDX_W];
  wire lv_redir_u2 = lv_upd_valid_u2;

  // A change waits while its block is still in u1 or u2
  wire lv_wait0 = (lv_read_u1 && (lv_idx_u1 == lv_fi0)) || (lv_busy_u2 && (lv_idx_u2 == lv_fi0));
  wire lv_kill0 = lv_mask_wide[lv_fi0] || (lv_redir_u2 && (lv_idx_u2 == lv_fi0));
  wire lv_kill1 = lv_mask_wide[lv_fi1] || (lv_redir_u2 && (lv_idx_u2 == lv_fi1));
  wire lv_take_in = lv_ufix_valid_p2 && !(lv_redir_u2 && (lv_idx_u2 == lv_ufix_idx_p2));

  assign lv_fix_apply = lv_fv_q[0] && !lv_wait0 && !lv_kill0 && !lv_flush_all;
  wire lv_keep0 = lv_fv_q[0] && !lv_kill0 && !lv_fix_apply;
  wire lv_keep1 = lv_fv_q[1] && !lv_kill1;

  assign {lv_fix_idx, lv_fix_end, lv_fix_taken, lv_fix_target, lv_fix_rgn_valid,
          lv_fix_rgn_entry, lv_fix_rgn_guard, lv_fix_rgn_goff, lv_fix_rgn_jumper,
          lv_fix_rgn_joff} = lv_fd_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fv_q <= 2'b00;
    end else if (lv_flush_all) begin
      lv_fv_q <= 2'b00;
    end else begin
      lv_fv_q[0] <= lv_keep0 || lv_keep1 || lv_take_in;
      lv_fv_q[1] <= (lv_keep0 && lv_keep1) || ((lv_keep0 || lv_keep1) && lv_take_in);
    end
  end

  always @(posedge clk) begin
    if (!lv_keep0) begin
      lv_fd_q[0] <= lv_keep1 ? lv_fd_q[1] : lv_fix_in;
    end
    if (lv_keep0 != lv_keep1) begin
      lv_fd_q[1] <= lv_fix_in;
    end
  end

endmodule
