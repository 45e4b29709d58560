// =============================================================================
// lv_dec_rgn.v : predicated region marking and checks
// =============================================================================

module lv_dec_rgn (
    clk,
    rst_n,
    lv_flush_all,
    lv_ctl_body_max,
    lv_load_de,
    lv_ib_pc,
    lv_ib_insn,
    lv_ib_rvc,
    lv_ib_pred_taken,
    lv_ib_pred_target,
    lv_ib_flt,
    lv_ib_rgn_valid,
    lv_ib_rgn_entry,
    lv_ib_rgn_guard,
    lv_ib_rgn_jumper,
    lv_valid_de,
    lv_leave_de,
    lv_pc_de,
    lv_insn_de,
    lv_pred_taken_de,
    lv_pred_target_de,
    lv_cfi_de,
    lv_flt_de,
    lv_ckpt_need_de,
    lv_ck_idx_de,
    lv_pred_rd_entry_ib,
    lv_pred_rd_type_ib,
    lv_pred_rd_back_ib,
    lv_pred_rd_target_ib,
    lv_pred_rd_reconv_ib,
    lv_tag_full,
    lv_tag_next,
    lv_hold_de,
    lv_cut_de,
    lv_tag_wait_de,
    lv_alloc_de,
    lv_role_de,
    lv_gtag_de,
    lv_path_de,
    lv_end_valid_de,
    lv_end_tag_de,
    lv_end_div_de,
    lv_end_size_de,
    lv_ck_in_de,
    lv_ck_pos_de,
    lv_div_end_de,
    lv_div_ckpt_de
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_ctl.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam CNT_W = LV_RGN_SIZE_W;
  localparam BR_W = 4;
  localparam SLOT_W = 3;
  localparam [6:0] OPC_BRANCH = 7'b1100011;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;

  // Group offered by the instruction buffer, loaded with the decode register
  input wire lv_load_de;
  input wire [N*LV_VA_W-1:0] lv_ib_pc;
  // Only the opcode and funct3 fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [N*32-1:0] lv_ib_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [N-1:0] lv_ib_rvc;
  input wire [N-1:0] lv_ib_pred_taken;
  input wire [N*LV_VA_W-1:0] lv_ib_pred_target;
  input wire [N*LV_FLT_W-1:0] lv_ib_flt;
  input wire [N-1:0] lv_ib_rgn_valid;
  input wire [N*LV_PRED_IDX_W-1:0] lv_ib_rgn_entry;
  input wire [N-1:0] lv_ib_rgn_guard;
  input wire [N-1:0] lv_ib_rgn_jumper;

  // Decode register and decoded fields
  input wire [N-1:0] lv_valid_de;
  input wire lv_leave_de;
  input wire [N*LV_VA_W-1:0] lv_pc_de;
  // Only the immediate fields and opcode bit 2 are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [N*32-1:0] lv_insn_de;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [N-1:0] lv_pred_taken_de;
  input wire [N*LV_VA_W-1:0] lv_pred_target_de;
  input wire [N*LV_CFI_W-1:0] lv_cfi_de;
  input wire [N*LV_FLT_W-1:0] lv_flt_de;
  input wire [N-1:0] lv_ckpt_need_de;
  input wire [LV_CKPT_IDX_W-1:0] lv_ck_idx_de;

  // Descriptor read
  input wire [LV_PRED_IDX_W-1:0] lv_pred_rd_entry_ib;
  input wire [LV_CONV_W-1:0] lv_pred_rd_type_ib;
  input wire lv_pred_rd_back_ib;
  input wire [LV_VA_W-1:0] lv_pred_rd_target_ib;
  input wire [LV_VA_W-1:0] lv_pred_rd_reconv_ib;

  // Guard-tag pool
  input wire lv_tag_full;
  input wire [LV_GTAG_W-1:0] lv_tag_next;

  // Group control and marking
  output wire lv_hold_de;
  output wire lv_cut_de;
  output wire lv_tag_wait_de;
  output wire lv_alloc_de;
  output reg [N*LV_ROLE_W-1:0] lv_role_de;
  output reg [N*LV_GTAG_W-1:0] lv_gtag_de;
  output reg [N-1:0] lv_path_de;

  // Region ends, slot 0 for the region open before the guard, 1 for the new one
  output reg [LV_RGN_END_N-1:0] lv_end_valid_de;
  output reg [LV_RGN_END_N*LV_GTAG_W-1:0] lv_end_tag_de;
  output reg [LV_RGN_END_N-1:0] lv_end_div_de;
  output reg [LV_RGN_END_N*CNT_W-1:0] lv_end_size_de;

  // Region position of the group's checkpointed micro-op
  output reg lv_ck_in_de;
  output reg [CNT_W-1:0] lv_ck_pos_de;

  // First diverged end of the group and the checkpoint of its guard
  output reg lv_div_end_de;
  output reg [LV_CKPT_IDX_W-1:0] lv_div_ckpt_de;

  // ===========================================================================
  // Region flags in the decode register
  // ===========================================================================

  reg [N-1:0] lv_rvalid_de_q;
  reg [N*LV_PRED_IDX_W-1:0] lv_rentry_de_q;
  reg [N-1:0] lv_rguard_de_q;
  reg [N-1:0] lv_rjumper_de_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_rvalid_de_q  <= {N{1'b0}};
      lv_rentry_de_q  <= {(N * LV_PRED_IDX_W) {1'b0}};
      lv_rguard_de_q  <= {N{1'b0}};
      lv_rjumper_de_q <= {N{1'b0}};
    end else if (lv_load_de && !lv_flush_all) begin
      lv_rvalid_de_q  <= lv_ib_rgn_valid;
      lv_rentry_de_q  <= lv_ib_rgn_entry;
      lv_rguard_de_q  <= lv_ib_rgn_guard;
      lv_rjumper_de_q <= lv_ib_rgn_jumper;
    end
  end

  // ===========================================================================
  // Slot fields
  // ===========================================================================

  wire [N-1:0] lv_guard_de;
  wire [N-1:0] lv_after_de;
  wire [N-1:0] lv_fault_de;
  wire [N-1:0] lv_jkind_de;
  wire [N*LV_VA_W-1:0] lv_enc_target_de;

  genvar slot;
  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_field
      wire [24:0] lv_hi = lv_insn_de[slot*32+7+:25];
      wire lv_jal = lv_insn_de[slot*32+2];
      wire [LV_CFI_W-1:0] lv_cfi = lv_cfi_de[slot*LV_CFI_W+:LV_CFI_W];
      wire [LV_FLT_W-1:0] lv_flt = lv_flt_de[slot*LV_FLT_W+:LV_FLT_W];
      wire [LV_VA_W-1:0] lv_imm_b = {
        {(LV_VA_W - 12) {lv_hi[24]}}, lv_hi[0], lv_hi[23:18], lv_hi[4:1], 1'b0
      };
      wire [LV_VA_W-1:0] lv_imm_j = {
        {(LV_VA_W - 20) {lv_hi[24]}}, lv_hi[12:5], lv_hi[13], lv_hi[23:14], 1'b0
      };

      assign lv_guard_de[slot] = lv_valid_de[slot] && lv_rguard_de_q[slot] && (lv_cfi == LV_CFI_BR);
      assign lv_fault_de[slot] = (lv_flt == LV_FLT_IAF) || (lv_flt == LV_FLT_IPF);
      assign lv_jkind_de[slot] = (lv_cfi == LV_CFI_BR) || (lv_cfi == LV_CFI_JAL);

      // JAL has opcode bit 2 set, a conditional branch has it clear
      assign lv_enc_target_de[slot*LV_VA_W+:LV_VA_W] = lv_pc_de[slot*LV_VA_W+:LV_VA_W] +
          (lv_jal ? lv_imm_j : lv_imm_b);

      if (slot == 0) begin : g_first
        assign lv_after_de[slot] = 1'b0;
      end else begin : g_next
        assign lv_after_de[slot] = |lv_guard_de[slot-1:0];
      end
    end
  endgenerate

  wire lv_guard_any_de = |lv_guard_de;

  // ===========================================================================
  // Descriptor, read in ib for the group that decode takes
  // ===========================================================================

  // ib picks the guard by the slot decoder's rule for BR (opcode BRANCH, a
  // defined funct3, no fetch fault), so the entry found here is the one of the
  // guard that de finds
  wire [N-1:0] lv_gflag_ib;
  wire [N*LV_VA_W-1:0] lv_fall_ib;

  function [LV_VA_W-3:0] inc_up;
    input [LV_VA_W-3:0] x;
    reg [LV_VA_W-3:0] below;
    integer k;
    begin
      for (k = 0; k < LV_VA_W - 2; k = k + 1) begin
        below = ({{(LV_VA_W - 3) {1'b0}}, 1'b1} << k) - 1'b1;
        inc_up[k] = x[k] ^ (&(x | ~below));
      end
    end
  endfunction

  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_ib
      wire [6:0] lv_opc = lv_ib_insn[slot*32+:7];
      wire [1:0] lv_f3_hi = lv_ib_insn[slot*32+13+:2];
      wire lv_br = (lv_opc == OPC_BRANCH) && (lv_f3_hi != 2'b01) &&
          (lv_ib_flt[slot*LV_FLT_W+:LV_FLT_W] == LV_FLT_NONE);

      assign lv_gflag_ib[slot] = lv_br && lv_ib_rgn_guard[slot];

      // Fall-through of every slot, so the guard select is the last step. The
      // incrementer is plain logic so that synthesis cannot share one adder
      // behind the select.
      wire [LV_VA_W-2:0] lv_hw = lv_ib_pc[slot*LV_VA_W+1+:LV_VA_W-1];
      wire lv_carry = !lv_ib_rvc[slot] || lv_hw[0];
      wire [LV_VA_W-3:0] lv_up = lv_carry ? inc_up(lv_hw[LV_VA_W-2:1]) : lv_hw[LV_VA_W-2:1];

      assign lv_fall_ib[slot*LV_VA_W+:LV_VA_W] = {
        lv_up, lv_ib_rvc[slot] ^ lv_hw[0], lv_ib_pc[slot*LV_VA_W]
      };
    end
  endgenerate

  reg [SLOT_W-1:0] lv_gslot_ib;
  integer idx;

  always @* begin
    lv_gslot_ib = {SLOT_W{1'b0}};
    for (idx = N - 1; idx >= 0; idx = idx - 1) begin
      if (lv_gflag_ib[idx]) begin
        lv_gslot_ib = idx[SLOT_W-1:0];
      end
    end
  end

  wire [LV_VA_W-1:0] lv_gfall_ib = lv_fall_ib[lv_gslot_ib*LV_VA_W+:LV_VA_W];
  wire lv_rd_type3_ib = (lv_pred_rd_type_ib == LV_CONV_TYPE3);
  wire [CNT_W-1:0] lv_body_max_ib;

  // The aligner reads the descriptor of the first guard in the buffer from a
  // register. A different entry in the group makes the descriptor type none,
  // so the region fails K4.
  wire [LV_PRED_IDX_W-1:0] lv_gentry_ib = lv_ib_rgn_entry[lv_gslot_ib*LV_PRED_IDX_W+:LV_PRED_IDX_W];
  wire lv_rd_miss_ib = (lv_gentry_ib != lv_pred_rd_entry_ib);

  // Clamp the programmed body to its legal range
  assign lv_body_max_ib =
      (lv_ctl_body_max < LV_CTL_BODY_MAX_MIN[LV_CTL_BODY_MAX_W-1:0]) ? LV_CTL_BODY_MAX_MIN[CNT_W-1:0] :
      (lv_ctl_body_max > LV_CTL_BODY_MAX_MAX[LV_CTL_BODY_MAX_W-1:0]) ? LV_CTL_BODY_MAX_MAX[CNT_W-1:0] :
      lv_ctl_body_max[CNT_W-1:0];

  reg                     lv_desc_first_q;
  reg                     lv_desc_type23_q;
  reg                     lv_desc_type1_q;
  reg                     lv_desc_back_q;
  reg                     lv_desc_none_q;
  reg [      LV_VA_W-1:0] lv_desc_target_q;
  reg [      LV_VA_W-1:0] lv_desc_reconv_q;
  reg                     lv_desc_type3_q;
  reg [LV_PRED_IDX_W-1:0] lv_desc_entry_q;
  reg [        CNT_W-1:0] lv_desc_limit_q;
  reg [      LV_VA_W-1:0] lv_gfall_q;
  reg                     lv_gtaken_q;
  reg [      LV_VA_W-1:0] lv_gpred_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_desc_first_q  <= 1'b0;
      lv_desc_type23_q <= 1'b0;
      lv_desc_type1_q  <= 1'b0;
      lv_desc_back_q   <= 1'b0;
      lv_desc_none_q   <= 1'b0;
      lv_desc_target_q <= {LV_VA_W{1'b0}};
      lv_desc_reconv_q <= {LV_VA_W{1'b0}};
      lv_desc_type3_q  <= 1'b0;
      lv_desc_entry_q  <= {LV_PRED_IDX_W{1'b0}};
      lv_desc_limit_q  <= {CNT_W{1'b0}};
      lv_gfall_q       <= {LV_VA_W{1'b0}};
      lv_gtaken_q      <= 1'b0;
      lv_gpred_q       <= {LV_VA_W{1'b0}};
    end else if (lv_load_de && !lv_flush_all && (|lv_gflag_ib)) begin
      lv_desc_first_q <= lv_pred_rd_back_ib || lv_rd_type3_ib;
      lv_desc_type23_q <= !lv_pred_rd_back_ib &&
          ((lv_pred_rd_type_ib == LV_CONV_TYPE2) || lv_rd_type3_ib);
      lv_desc_type1_q <= !lv_pred_rd_back_ib && (lv_pred_rd_type_ib == LV_CONV_TYPE1);
      lv_desc_back_q <= lv_pred_rd_back_ib;
      lv_desc_none_q <= (lv_pred_rd_type_ib == LV_CONV_NONE) || lv_rd_miss_ib;
      lv_desc_target_q <= lv_pred_rd_target_ib;
      lv_desc_reconv_q <= lv_pred_rd_reconv_ib;
      lv_desc_type3_q <= lv_rd_type3_ib && !lv_pred_rd_back_ib;
      lv_desc_entry_q <= lv_gentry_ib;
      lv_desc_limit_q <= lv_body_max_ib + LV_BODY_SLACK[CNT_W-1:0];
      lv_gfall_q <= lv_gfall_ib;
      lv_gtaken_q <= lv_ib_pred_taken[lv_gslot_ib];
      lv_gpred_q <= lv_ib_pred_target[lv_gslot_ib*LV_VA_W+:LV_VA_W];
    end
  end

  // ===========================================================================
  // Guard checks
  // ===========================================================================

  assign lv_hold_de = (lv_guard_any_de && lv_tag_full) || lv_cut_de;
  assign lv_tag_wait_de = lv_guard_any_de && lv_tag_full;
  assign lv_alloc_de = lv_guard_any_de;

  // The other path of a type 3 region starts at the guard's fall-through
  wire [LV_VA_W-1:0] lv_desc_other = lv_desc_type3_q ? lv_gfall_q : lv_desc_target_q;

  // K1 is compared in every slot and picked at the guard's slot, which keeps
  // a 64-bit select off the adder. K2 compares the predicted target with the
  // descriptor's target, which equals the decoded one whenever K1 holds.
  wire [LV_VA_W-1:0] lv_k1_ref = lv_desc_type1_q ? lv_desc_reconv_q : lv_desc_target_q;
  wire lv_k2_de = lv_desc_first_q ? (lv_gtaken_q && (lv_gpred_q == lv_desc_target_q)) : !lv_gtaken_q;
  wire lv_k3_de = !lv_desc_back_q || (lv_desc_reconv_q == lv_gfall_q);
  wire lv_k4_de = !lv_desc_none_q;
  wire [N-1:0] lv_gfail_de;

  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_check
      wire lv_k1 = lv_enc_target_de[slot*LV_VA_W+:LV_VA_W] == lv_k1_ref;
      assign lv_gfail_de[slot] = !(lv_k1 && lv_k2_de && lv_k3_de && lv_k4_de);
    end
  endgenerate

  // ===========================================================================
  // Open region
  // ===========================================================================

  reg lv_open_q;
  reg [LV_GTAG_W-1:0] lv_tag_q;
  reg lv_phase_q;
  reg [CNT_W-1:0] lv_count_q;
  reg [BR_W-1:0] lv_br_q;
  reg lv_div_q;
  reg lv_first_q;
  reg lv_type23_q;
  reg [CNT_W-1:0] lv_limit_q;
  reg [CNT_W-1:0] lv_room_q;
  reg lv_br_full_q;
  reg [LV_VA_W-1:0] lv_reconv_q;
  reg [LV_VA_W-1:0] lv_other_q;
  reg [LV_PRED_IDX_W-1:0] lv_entry_q;
  reg [LV_CKPT_IDX_W-1:0] lv_gckpt_q;

  // Compares against the region in force at each slot, the new one after the
  // guard and the open one up to it
  wire [N-1:0] lv_reconv_hit_de;
  wire [N-1:0] lv_jumper_ok_de;
  wire [N-1:0] lv_fetch_ok_de;

  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_cmp
      wire [LV_VA_W-1:0] lv_reconv = lv_after_de[slot] ? lv_desc_reconv_q : lv_reconv_q;
      wire [LV_VA_W-1:0] lv_other = lv_after_de[slot] ? lv_desc_other : lv_other_q;
      wire [LV_PRED_IDX_W-1:0] lv_entry = lv_after_de[slot] ? lv_desc_entry_q : lv_entry_q;

      // Both reconvergence compares run in parallel and the guard position picks
      // one, which keeps the guard decode off the compare
      assign lv_reconv_hit_de[slot] = lv_after_de[slot] ?
          (lv_pc_de[slot*LV_VA_W+:LV_VA_W] == lv_desc_reconv_q) :
          (lv_pc_de[slot*LV_VA_W+:LV_VA_W] == lv_reconv_q);
      assign lv_jumper_ok_de[slot]  = lv_jkind_de[slot] && lv_pred_taken_de[slot] &&
          (lv_enc_target_de[slot*LV_VA_W+:LV_VA_W] == lv_reconv) &&
          (lv_pred_target_de[slot*LV_VA_W+:LV_VA_W] == lv_other);
      assign lv_fetch_ok_de[slot]   = lv_rvalid_de_q[slot] &&
          (lv_rentry_de_q[slot*LV_PRED_IDX_W+:LV_PRED_IDX_W] == lv_entry);
    end
  endgenerate

  // Slot-order marking
  reg                         lv_open_c;
  reg     [    LV_GTAG_W-1:0] lv_tag_c;
  reg                         lv_phase_c;
  reg     [        CNT_W-1:0] lv_count_c;
  reg     [         BR_W-1:0] lv_br_c;
  reg                         lv_div_c;
  reg                         lv_first_c;
  reg                         lv_type23_c;
  reg     [        CNT_W-1:0] lv_limit_c;
  reg     [LV_CKPT_IDX_W-1:0] lv_gckpt_c;
  reg                         lv_ends_c;
  reg                         lv_cut_c;
  reg                         lv_old_end_c;
  integer                     sel;
  integer                     lv_end_slot;

  always @* begin
    lv_ends_c       = 1'b0;
    lv_end_slot     = 0;
    lv_open_c       = lv_open_q;
    lv_tag_c        = lv_tag_q;
    lv_phase_c      = lv_phase_q;
    lv_count_c      = lv_count_q;
    lv_br_c         = lv_br_q;
    lv_div_c        = lv_div_q;
    lv_first_c      = lv_first_q;
    lv_type23_c     = lv_type23_q;
    lv_limit_c      = lv_limit_q;
    lv_gckpt_c      = lv_gckpt_q;
    lv_cut_c        = 1'b0;
    lv_old_end_c    = 1'b0;
    lv_div_end_de   = 1'b0;
    lv_div_ckpt_de  = lv_gckpt_q;
    lv_role_de      = {(N * LV_ROLE_W) {1'b0}};
    lv_gtag_de      = {(N * LV_GTAG_W) {1'b0}};
    lv_path_de      = {N{1'b0}};
    lv_end_valid_de = 2'b00;
    lv_end_tag_de   = {(2 * LV_GTAG_W) {1'b0}};
    lv_end_div_de   = 2'b00;
    lv_end_size_de  = {(2 * CNT_W) {1'b0}};
    lv_ck_in_de     = 1'b0;
    lv_ck_pos_de    = {CNT_W{1'b0}};

    for (sel = 0; sel < N; sel = sel + 1) begin
      if (lv_valid_de[sel]) begin

        // Region ends before this micro-op. A region opened in this group cannot
        // reach either limit within it, and an older one reaches the body limit
        // at the slot its room names.
        lv_ends_c = lv_reconv_hit_de[sel] || lv_guard_de[sel] || lv_fault_de[sel] ||
            (!lv_after_de[sel] && (lv_room_q == sel[CNT_W-1:0])) ||
            (!lv_after_de[sel] && lv_ckpt_need_de[sel] && lv_br_full_q);
        if (lv_open_c && lv_ends_c) begin
          lv_end_slot = lv_after_de[sel] ? 1 : 0;
          lv_end_valid_de[lv_end_slot] = 1'b1;
          lv_end_tag_de[lv_end_slot*LV_GTAG_W+:LV_GTAG_W] = lv_tag_c;
          lv_end_div_de[lv_end_slot] = lv_div_c ||
              (lv_reconv_hit_de[sel] ? (lv_type23_c && !lv_phase_c) : 1'b1);
          lv_end_size_de[lv_end_slot*CNT_W+:CNT_W] = lv_count_c + 1'b1;
          if (lv_end_div_de[lv_end_slot] && !lv_div_end_de) begin
            lv_div_end_de  = 1'b1;
            lv_div_ckpt_de = lv_gckpt_c;
          end

          // The body or checkpoint limit of the region open before the group
          if (!lv_after_de[sel] && !lv_old_end_c) begin
            lv_cut_c = !lv_reconv_hit_de[sel] && !lv_guard_de[sel] && !lv_fault_de[sel];
          end
          lv_old_end_c = lv_old_end_c || !lv_after_de[sel];
          lv_open_c = 1'b0;
        end

        // Body or jumper
        if (lv_open_c) begin
          lv_role_de[sel*LV_ROLE_W+:LV_ROLE_W] = lv_rjumper_de_q[sel] ? LV_ROLE_JUMPER : LV_ROLE_BODY;
          lv_gtag_de[sel*LV_GTAG_W+:LV_GTAG_W] = lv_tag_c;
          lv_path_de[sel] = lv_first_c ^ lv_phase_c;
          lv_count_c = lv_count_c + 1'b1;
          if (!lv_fetch_ok_de[sel]) begin
            lv_div_c = 1'b1;
          end
          if (lv_ckpt_need_de[sel]) begin
            lv_br_c      = lv_br_c + 1'b1;
            lv_ck_in_de  = 1'b1;
            lv_ck_pos_de = lv_count_c + 1'b1;
          end
          if (lv_rjumper_de_q[sel]) begin
            if (lv_phase_c || !lv_type23_c || !lv_jumper_ok_de[sel]) begin
              lv_div_c = 1'b1;
            end
            lv_phase_c = 1'b1;
          end

        end else if (lv_guard_de[sel]) begin
          // Guard opens a region
          lv_role_de[sel*LV_ROLE_W+:LV_ROLE_W] = LV_ROLE_GUARD;
          lv_gtag_de[sel*LV_GTAG_W+:LV_GTAG_W] = lv_tag_next;
          lv_open_c                            = 1'b1;
          lv_tag_c                             = lv_tag_next;
          lv_phase_c                           = 1'b0;
          lv_count_c                           = {CNT_W{1'b0}};
          lv_br_c                              = {BR_W{1'b0}};
          lv_div_c                             = lv_gfail_de[sel];
          lv_first_c                           = lv_desc_first_q;
          lv_type23_c                          = lv_desc_type23_q;
          lv_limit_c                           = lv_desc_limit_q;
          lv_gckpt_c                           = lv_ck_idx_de;
          lv_ck_in_de                          = 1'b1;
          lv_ck_pos_de                         = {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end

    // A body or checkpoint limit ends the region before the group, which
    // then waits in de
    if (lv_cut_c) begin
      lv_end_valid_de = 2'b01;
      lv_end_tag_de   = {{LV_GTAG_W{1'b0}}, lv_tag_q};
      lv_end_div_de   = 2'b01;
      lv_end_size_de  = {{CNT_W{1'b0}}, lv_count_q + 1'b1};
      lv_div_end_de   = 1'b1;
      lv_div_ckpt_de  = lv_gckpt_q;
    end
  end

  assign lv_cut_de = lv_cut_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_open_q    <= 1'b0;
      lv_tag_q     <= {LV_GTAG_W{1'b0}};
      lv_phase_q   <= 1'b0;
      lv_count_q   <= {CNT_W{1'b0}};
      lv_br_q      <= {BR_W{1'b0}};
      lv_div_q     <= 1'b0;
      lv_first_q   <= 1'b0;
      lv_type23_q  <= 1'b0;
      lv_limit_q   <= {CNT_W{1'b0}};
      lv_room_q    <= {CNT_W{1'b0}};
      lv_br_full_q <= 1'b0;
      lv_reconv_q  <= {LV_VA_W{1'b0}};
      lv_other_q   <= {LV_VA_W{1'b0}};
      lv_entry_q   <= {LV_PRED_IDX_W{1'b0}};
      lv_gckpt_q   <= {LV_CKPT_IDX_W{1'b0}};
    end else if (lv_flush_all || lv_cut_de) begin
      lv_open_q <= 1'b0;
    end else if (lv_leave_de) begin
      lv_open_q    <= lv_open_c;
      lv_tag_q     <= lv_tag_c;
      lv_phase_q   <= lv_phase_c;
      lv_count_q   <= lv_count_c;
      lv_br_q      <= lv_br_c;
      lv_div_q     <= lv_div_c;
      lv_first_q   <= lv_first_c;
      lv_type23_q  <= lv_type23_c;
      lv_limit_q   <= lv_limit_c;
      lv_room_q    <= lv_limit_c - lv_count_c;
      lv_br_full_q <= lv_br_c == LV_RGN_BR_MAX[BR_W-1:0];
      lv_gckpt_q   <= lv_gckpt_c;
      if (lv_guard_any_de) begin
        lv_reconv_q <= lv_desc_reconv_q;
        lv_other_q  <= lv_desc_other;
        lv_entry_q  <= lv_desc_entry_q;
      end
    end
  end

endmodule
