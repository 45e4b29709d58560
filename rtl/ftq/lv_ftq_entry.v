// =============================================================================
// lv_ftq_entry.v : FTQ entry flops, read ports and snapshot request
// =============================================================================

module lv_ftq_entry (
    clk,
    rst_n,
    lv_issue_p0,
    lv_alloc_idx_p0,
    lv_bp_pc_p0,
    lv_p0_end,
    lv_p0_taken,
    lv_p0_tslot,
    lv_p0_target,
    lv_p0_slot,
    lv_live_p1,
    lv_idx_p1,
    lv_p1_end,
    lv_p1_taken,
    lv_p1_tslot,
    lv_p1_target,
    lv_p1_slot,
    lv_live_p2,
    lv_idx_p2,
    lv_p2_end,
    lv_p2_taken,
    lv_p2_tslot,
    lv_p2_target,
    lv_p2_shift,
    lv_p2_noshift,
    lv_pd_win,
    lv_pd_idx_f2,
    lv_pd_end,
    lv_pd_taken,
    lv_pd_tslot,
    lv_pd_target_f2,
    lv_pd_slot,
    lv_pd_shift,
    lv_pd_noshift,
    lv_al_take_f1,
    lv_al_idx_f1,
    lv_fetch_idx,
    lv_pf_idx,
    lv_copy_idx,
    lv_fix_idx,
    lv_flush_all,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_ckpt_valid,
    lv_r2_ckpt,
    lv_r2_pc,
    lv_r2_rvc,
    lv_r2_cfi,
    lv_r2_role,
    lv_rd_pd_slot,
    lv_rd_pd_noshift,
    lv_rd_fetch_start,
    lv_rd_fetch_end,
    lv_rd_pf_start,
    lv_rd_pf_end,
    lv_rd_copy_start,
    lv_rd_copy_slot,
    lv_rd_copy_fixed,
    lv_rd_copy_tslot,
    lv_rd_copy_target,
    lv_rd_fix_start,
    lv_rd_info_p2,
    lv_fbi_end_f1,
    lv_fbi_taken_f1,
    lv_fbi_tslot_f1,
    lv_fbi_target_f1,
    lv_fbi_slot_f1,
    lv_snap_valid,
    lv_snap_ftq,
    lv_snap_ckpt,
    lv_snap_pc,
    lv_snap_rvc,
    lv_snap_cfi,
    lv_snap_older,
    lv_snap_guard
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

  input wire clk;
  input wire rst_n;

  // Writes from p0, p1, p2 and predecode
  input wire lv_issue_p0;
  input wire [LV_FTQ_IDX_W-1:0] lv_alloc_idx_p0;
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_FB_END_W-1:0] lv_p0_end;
  input wire lv_p0_taken;
  input wire lv_p0_tslot;
  input wire [LV_VA_W-1:0] lv_p0_target;
  input wire [SLOTS_W-1:0] lv_p0_slot;
  input wire lv_live_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire [LV_FB_END_W-1:0] lv_p1_end;
  input wire lv_p1_taken;
  input wire lv_p1_tslot;
  input wire [LV_VA_W-1:0] lv_p1_target;
  input wire [SLOTS_W-1:0] lv_p1_slot;
  input wire lv_live_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  input wire [LV_FB_END_W-1:0] lv_p2_end;
  input wire lv_p2_taken;
  input wire lv_p2_tslot;
  input wire [LV_VA_W-1:0] lv_p2_target;
  input wire [LV_FB_SLOTS-1:0] lv_p2_shift;
  input wire [LV_FB_SLOTS-1:0] lv_p2_noshift;
  input wire lv_pd_win;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_FB_END_W-1:0] lv_pd_end;
  input wire lv_pd_taken;
  input wire lv_pd_tslot;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;
  input wire [SLOTS_W-1:0] lv_pd_slot;
  input wire [LV_FB_SLOTS-1:0] lv_pd_shift;
  input wire [LV_FB_SLOTS-1:0] lv_pd_noshift;
  input wire lv_al_take_f1;

  // Read indices
  input wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx;
  input wire [LV_FTQ_IDX_W-1:0] lv_pf_idx;
  input wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  input wire [LV_FTQ_IDX_W-1:0] lv_fix_idx;

  // Rename
  input wire lv_flush_all;
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_r2_pc;
  input wire [LV_DISP_N-1:0] lv_r2_rvc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_r2_cfi;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_r2_role;

  // Read data
  output reg [SLOTS_W-1:0] lv_rd_pd_slot;
  output reg [LV_FB_SLOTS-1:0] lv_rd_pd_noshift;
  output reg [LV_VA_W-1:0] lv_rd_fetch_start;
  output reg [LV_FB_END_W-1:0] lv_rd_fetch_end;
  output reg [LV_VA_W-1:1] lv_rd_pf_start;
  output reg [LV_FB_END_W-1:0] lv_rd_pf_end;
  output reg [LV_VA_W-1:0] lv_rd_copy_start;
  output reg [SLOTS_W-1:0] lv_rd_copy_slot;
  output reg lv_rd_copy_fixed;
  output reg [LV_FB_SLOTS-1:0] lv_rd_copy_tslot;
  output reg [LV_VA_W-1:0] lv_rd_copy_target;
  output reg [LV_VA_W-1:0] lv_rd_fix_start;
  output reg lv_rd_info_p2;

  // Block information for the aligner
  output wire [LV_FB_END_W-1:0] lv_fbi_end_f1;
  output wire lv_fbi_taken_f1;
  output wire lv_fbi_tslot_f1;
  output wire [LV_VA_W-1:0] lv_fbi_target_f1;
  output wire [SLOTS_W-1:0] lv_fbi_slot_f1;

  // Snapshot request
  output wire lv_snap_valid;
  output reg [LV_FTQ_IDX_W-1:0] lv_snap_ftq;
  output reg [LV_CKPT_IDX_W-1:0] lv_snap_ckpt;
  output reg [LV_VA_W-1:0] lv_snap_pc;
  output reg lv_snap_rvc;
  output reg [LV_CFI_W-1:0] lv_snap_cfi;
  output reg [LV_HIST_SHIFT_W-1:0] lv_snap_older;
  output reg lv_snap_guard;

  integer entry;
  integer slot;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [LV_VA_W-1:0] lv_start_q[0:LV_FTQ_N-1];
  reg [LV_FB_END_W-1:0] lv_end_q[0:LV_FTQ_N-1];
  reg lv_taken_q[0:LV_FTQ_N-1];
  reg lv_tslot_q[0:LV_FTQ_N-1];
  reg [LV_VA_W-1:0] lv_target_q[0:LV_FTQ_N-1];
  reg [SLOTS_W-1:0] lv_slot_q[0:LV_FTQ_N-1];
  reg [LV_FB_SLOTS-1:0] lv_shift_q[0:LV_FTQ_N-1];
  reg [LV_FB_SLOTS-1:0] lv_noshift_q[0:LV_FTQ_N-1];
  reg [LV_FTQ_N-1:0] lv_info_q;
  reg [LV_FTQ_N-1:0] lv_fixed_q;

  // Writes in p0, p1, p2 and predecode, the later ones winning
  always @(posedge clk) begin
    if (lv_issue_p0) begin
      lv_start_q[lv_alloc_idx_p0]  <= lv_bp_pc_p0;
      lv_end_q[lv_alloc_idx_p0]    <= lv_p0_end;
      lv_taken_q[lv_alloc_idx_p0]  <= lv_p0_taken;
      lv_tslot_q[lv_alloc_idx_p0]  <= lv_p0_tslot;
      lv_target_q[lv_alloc_idx_p0] <= lv_p0_target;
      lv_slot_q[lv_alloc_idx_p0]   <= lv_p0_slot;
      lv_shift_q[lv_alloc_idx_p0]  <= {LV_FB_SLOTS{1'b0}};
      lv_noshift_q[lv_alloc_idx_p0] <= {LV_FB_SLOTS{1'b0}};
    end

    if (lv_live_p1) begin
      lv_end_q[lv_idx_p1]    <= lv_p1_end;
      lv_taken_q[lv_idx_p1]  <= lv_p1_taken;
      lv_tslot_q[lv_idx_p1]  <= lv_p1_tslot;
      lv_target_q[lv_idx_p1] <= lv_p1_target;
      lv_slot_q[lv_idx_p1]   <= lv_p1_slot;
    end

    if (lv_live_p2) begin
      lv_end_q[lv_idx_p2]    <= lv_p2_end;
      lv_taken_q[lv_idx_p2]  <= lv_p2_taken;
      lv_tslot_q[lv_idx_p2]  <= lv_p2_tslot;
      lv_target_q[lv_idx_p2] <= lv_p2_target;
      lv_shift_q[lv_idx_p2]  <= lv_p2_shift;
      lv_noshift_q[lv_idx_p2] <= lv_p2_noshift;
    end

    if (lv_pd_win) begin
      lv_end_q[lv_pd_idx_f2]    <= lv_pd_end;
      lv_taken_q[lv_pd_idx_f2]  <= lv_pd_taken;
      lv_tslot_q[lv_pd_idx_f2]  <= lv_pd_tslot;
      lv_target_q[lv_pd_idx_f2] <= lv_pd_target_f2;
      lv_slot_q[lv_pd_idx_f2]   <= lv_pd_slot;
      lv_shift_q[lv_pd_idx_f2]  <= lv_pd_shift;
      lv_noshift_q[lv_pd_idx_f2] <= lv_pd_noshift;
    end
  end

  // Block information taken by the aligner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_info_q <= {LV_FTQ_N{1'b0}};
    end else begin
      for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
        if (lv_issue_p0 && (lv_alloc_idx_p0 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_info_q[entry] <= 1'b0;
        end else if (lv_al_take_f1 && (lv_al_idx_f1 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_info_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Slots rewritten by predecode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fixed_q <= {LV_FTQ_N{1'b0}};
    end else begin
      for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
        if (lv_pd_win && (lv_pd_idx_f2 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_fixed_q[entry] <= 1'b1;
        end else if (lv_issue_p0 && (lv_alloc_idx_p0 == entry[LV_FTQ_IDX_W-1:0])) begin
          lv_fixed_q[entry] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Snapshot request from rename
  // ===========================================================================

  // Every slot works out its entry read, older shifted slots and return
  // address, and the slot that takes the snapshot only selects among them.
  // The slot valids come late from rename's flush gating, so they stay off
  // the entry read, the offset compare and the add.
  reg [LV_FB_END_W:1] lv_sl_start[0:LV_DISP_N-1];
  reg [LV_FB_HW_W-1:0] lv_sl_off0[0:LV_DISP_N-1];
  reg [LV_FB_HW_W-1:0] lv_sl_off1[0:LV_DISP_N-1];
  reg [LV_FB_SLOTS-1:0] lv_sl_flags[0:LV_DISP_N-1];
  reg [LV_FB_SLOTS-1:0] lv_sl_shift;
  reg [LV_FB_END_W-1:0] lv_sl_off;
  reg [1:0] lv_sl_older[0:LV_DISP_N-1];
  reg [LV_DISP_N-1:0] lv_sl_take;
  reg [LV_DISP_N-1:0] lv_sl_pick;

  always @(*) begin
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      lv_sl_start[slot] = {LV_FB_END_W{1'b0}};
      lv_sl_off0[slot]  = {LV_FB_HW_W{1'b0}};
      lv_sl_off1[slot]  = {LV_FB_HW_W{1'b0}};
      lv_sl_flags[slot] = {LV_FB_SLOTS{1'b0}};
      for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
        if (lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W] == entry[LV_FTQ_IDX_W-1:0]) begin
          lv_sl_start[slot] = lv_start_q[entry][LV_FB_END_W:1];
          lv_sl_off0[slot]  = lv_slot_q[entry][LV_SI_OFF_HI:LV_SI_OFF_LO];
          lv_sl_off1[slot]  = lv_slot_q[entry][LV_SI_W+LV_SI_OFF_LO+:LV_FB_HW_W];
          lv_sl_flags[slot] = lv_shift_q[entry];
        end
      end

      // Older slots of the same block that shifted, found by offset. Flags
      // written by p2 in the same cycle are taken from p2.
      lv_sl_shift = (lv_live_p2 && (lv_idx_p2 == lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W])) ?
          lv_p2_shift : lv_sl_flags[slot];
      lv_sl_off = lv_r2_pc[slot*LV_VA_W+1+:LV_FB_END_W] - lv_sl_start[slot];
      lv_sl_older[slot] = {1'b0, lv_sl_shift[0] && ({1'b0, lv_sl_off0[slot]} < lv_sl_off)} +
          {1'b0, lv_sl_shift[1] && ({1'b0, lv_sl_off1[slot]} < lv_sl_off)};
    end
  end

  // The lowest slot that holds a checkpoint takes the snapshot
  always @(*) begin
    lv_sl_take = lv_r2_valid & lv_r2_ckpt_valid;
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      lv_sl_pick[slot] = lv_sl_take[slot] && !(|(lv_sl_take & ((1 << slot) - 1)));
    end

    lv_snap_ftq   = {LV_FTQ_IDX_W{1'b0}};
    lv_snap_ckpt  = {LV_CKPT_IDX_W{1'b0}};
    lv_snap_pc    = {LV_VA_W{1'b0}};
    lv_snap_rvc   = 1'b0;
    lv_snap_cfi   = {LV_CFI_W{1'b0}};
    lv_snap_older = 2'd0;
    lv_snap_guard = 1'b0;
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      lv_snap_ftq = lv_snap_ftq |
          ({LV_FTQ_IDX_W{lv_sl_pick[slot]}} & lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W]);
      lv_snap_ckpt = lv_snap_ckpt |
          ({LV_CKPT_IDX_W{lv_sl_pick[slot]}} & lv_r2_ckpt[slot*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]);
      lv_snap_pc = lv_snap_pc | ({LV_VA_W{lv_sl_pick[slot]}} & lv_r2_pc[slot*LV_VA_W+:LV_VA_W]);
      lv_snap_rvc = lv_snap_rvc || (lv_sl_pick[slot] && lv_r2_rvc[slot]);
      lv_snap_cfi = lv_snap_cfi | ({LV_CFI_W{lv_sl_pick[slot]}} & lv_r2_cfi[slot*LV_CFI_W+:LV_CFI_W]);
      lv_snap_older = lv_snap_older | ({2{lv_sl_pick[slot]}} & lv_sl_older[slot]);
      lv_snap_guard = lv_snap_guard ||
          (lv_sl_pick[slot] && (lv_r2_role[slot*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_GUARD));
    end
  end

  assign lv_snap_valid = (|lv_sl_take) && !lv_flush_all;

  // ===========================================================================
  // Read ports
  // ===========================================================================

  reg [LV_FB_END_W-1:0] lv_rd_al_end;
  reg lv_rd_al_taken;
  reg lv_rd_al_tslot;
  reg [LV_VA_W-1:0] lv_rd_al_target;
  reg [SLOTS_W-1:0] lv_rd_al_slot;

  // Reads are decodes over the 48 entries, so an index above 47 reads zero
  // instead of an undefined value.
  always @(*) begin
    lv_rd_pd_slot     = {SLOTS_W{1'b0}};
    lv_rd_pd_noshift  = {LV_FB_SLOTS{1'b0}};
    lv_rd_al_end      = {LV_FB_END_W{1'b0}};
    lv_rd_al_taken    = 1'b0;
    lv_rd_al_tslot    = 1'b0;
    lv_rd_al_target   = {LV_VA_W{1'b0}};
    lv_rd_al_slot     = {SLOTS_W{1'b0}};
    lv_rd_fetch_start = {LV_VA_W{1'b0}};
    lv_rd_fetch_end   = {LV_FB_END_W{1'b0}};
    lv_rd_pf_start    = {(LV_VA_W - 1) {1'b0}};
    lv_rd_pf_end      = {LV_FB_END_W{1'b0}};
    lv_rd_copy_start  = {LV_VA_W{1'b0}};
    lv_rd_copy_slot   = {SLOTS_W{1'b0}};
    lv_rd_copy_fixed  = 1'b0;
    lv_rd_copy_tslot  = {LV_FB_SLOTS{1'b0}};
    lv_rd_copy_target = {LV_VA_W{1'b0}};
    lv_rd_fix_start   = {LV_VA_W{1'b0}};
    lv_rd_info_p2     = 1'b0;
    for (entry = 0; entry < LV_FTQ_N; entry = entry + 1) begin
      if (lv_pd_idx_f2 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_pd_slot    = lv_slot_q[entry];
        lv_rd_pd_noshift = lv_noshift_q[entry];
      end
      if (lv_al_idx_f1 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_al_end    = lv_end_q[entry];
        lv_rd_al_taken  = lv_taken_q[entry];
        lv_rd_al_tslot  = lv_tslot_q[entry];
        lv_rd_al_target = lv_target_q[entry];
        lv_rd_al_slot   = lv_slot_q[entry];
      end
      if (lv_fetch_idx == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_fetch_start = lv_start_q[entry];
        lv_rd_fetch_end   = lv_end_q[entry];
      end
      if (lv_pf_idx == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_pf_start = lv_start_q[entry][LV_VA_W-1:1];
        lv_rd_pf_end   = lv_end_q[entry];
      end
      if (lv_copy_idx == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_copy_start = lv_start_q[entry];
        lv_rd_copy_slot = lv_slot_q[entry];
        lv_rd_copy_fixed = lv_fixed_q[entry];
        lv_rd_copy_tslot = {
          lv_taken_q[entry] && lv_tslot_q[entry], lv_taken_q[entry] && !lv_tslot_q[entry]
        };
        lv_rd_copy_target = lv_target_q[entry];
      end
      if (lv_fix_idx == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_fix_start = lv_start_q[entry];
      end
      if (lv_idx_p2 == entry[LV_FTQ_IDX_W-1:0]) begin
        lv_rd_info_p2 = lv_info_q[entry];
      end
    end
  end

  // ===========================================================================
  // Block information, with the p1 rewrite forwarded
  // ===========================================================================

  wire lv_fbi_fwd = lv_live_p1 && (lv_idx_p1 == lv_al_idx_f1);

  assign lv_fbi_end_f1    = lv_fbi_fwd ? lv_p1_end : lv_rd_al_end;
  assign lv_fbi_taken_f1  = lv_fbi_fwd ? lv_p1_taken : lv_rd_al_taken;
  assign lv_fbi_tslot_f1  = lv_fbi_fwd ? lv_p1_tslot : lv_rd_al_tslot;
  assign lv_fbi_target_f1 = lv_fbi_fwd ? lv_p1_target : lv_rd_al_target;
  assign lv_fbi_slot_f1   = lv_fbi_fwd ? lv_p1_slot : lv_rd_al_slot;

endmodule
