// =============================================================================
// lv_uopc_q.v : micro-op queue and decode group select
// =============================================================================

module lv_uopc_q (
    clk,
    rst_n,
    lv_flush_all,
    lv_mask_q,
    lv_uop_valid_u2,
    lv_uop_idx_u2,
    lv_uop_rec_u2,
    lv_uop_pc_u2,
    lv_uop_blk_end_u2,
    lv_uop_seg_end_u2,
    lv_uop_taken_u2,
    lv_uop_target_u2,
    lv_uop_br_slot_u2,
    lv_uop_rgn_u2,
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
    lv_fix_rgn_joff,
    lv_cache_run,
    lv_q_count,
    lv_q_blk_taken,
    lv_uq_valid,
    lv_uq_ready,
    lv_uq_pc,
    lv_uq_insn,
    lv_uq_rvc,
    lv_uq_off,
    lv_uq_ftq_idx,
    lv_uq_blk_end,
    lv_uq_seg_end,
    lv_uq_pred_taken,
    lv_uq_pred_target,
    lv_uq_br_slot,
    lv_uq_fu,
    lv_uq_op,
    lv_uq_imm,
    lv_uq_use_imm,
    lv_uq_src1_valid,
    lv_uq_src1_class,
    lv_uq_src1_lreg,
    lv_uq_src2_valid,
    lv_uq_src2_class,
    lv_uq_src2_lreg,
    lv_uq_src3_valid,
    lv_uq_src3_class,
    lv_uq_src3_lreg,
    lv_uq_dst_valid,
    lv_uq_dst_class,
    lv_uq_dst_lreg,
    lv_uq_cfi,
    lv_uq_ckpt,
    lv_uq_rgn_valid,
    lv_uq_rgn_entry,
    lv_uq_rgn_guard,
    lv_uq_rgn_jumper
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  `include "lv_uopc.vh"

  localparam N = LV_UC_Q_N;
  localparam PTR_W = LV_UC_Q_IDX_W;
  localparam CNT_W = LV_UC_Q_IDX_W;
  localparam UOPS = LV_UC_BLK_UOPS;
  localparam REC_W = LV_UC_REC_W;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam DN = LV_DISP_N;
  localparam RGN_W = LV_PRED_RGN_W;

  // Entry layout
  localparam E_REC = 0;
  localparam E_PC = E_REC + REC_W;
  localparam E_IDX = E_PC + LV_VA_W;
  localparam E_BEND = E_IDX + LV_FTQ_IDX_W;
  localparam E_SEND = E_BEND + 1;
  localparam E_TAKEN = E_SEND + 1;
  localparam E_TARGET = E_TAKEN + 1;
  localparam E_SLOT = E_TARGET + LV_VA_W;
  localparam E_RGN = E_SLOT + LV_SLOT_W;
  localparam E_W = E_RGN + RGN_W;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_mask_q;

  // Micro-ops leaving u2
  input wire [UOPS-1:0] lv_uop_valid_u2;
  input wire [LV_FTQ_IDX_W-1:0] lv_uop_idx_u2;
  input wire [UOPS*REC_W-1:0] lv_uop_rec_u2;
  input wire [UOPS*LV_VA_W-1:0] lv_uop_pc_u2;
  input wire [UOPS-1:0] lv_uop_blk_end_u2;
  input wire [UOPS-1:0] lv_uop_seg_end_u2;
  input wire [UOPS-1:0] lv_uop_taken_u2;
  input wire [UOPS*LV_VA_W-1:0] lv_uop_target_u2;
  input wire [UOPS*LV_SLOT_W-1:0] lv_uop_br_slot_u2;
  input wire [UOPS*RGN_W-1:0] lv_uop_rgn_u2;

  // p2 change applied in this cycle
  input wire lv_fix_apply;
  input wire [LV_FTQ_IDX_W-1:0] lv_fix_idx;
  input wire [END_W-1:0] lv_fix_end;
  input wire lv_fix_taken;
  input wire [LV_VA_W-1:0] lv_fix_target;
  input wire lv_fix_rgn_valid;
  input wire [LV_PRED_IDX_W-1:0] lv_fix_rgn_entry;
  input wire lv_fix_rgn_guard;
  input wire [OFF_W-1:0] lv_fix_rgn_goff;
  input wire lv_fix_rgn_jumper;
  input wire [OFF_W-1:0] lv_fix_rgn_joff;

  // Cache-path segments at the order FIFO head
  input wire [LV_UC_RUN_W-1:0] lv_cache_run;
  output wire [CNT_W-1:0] lv_q_count;
  output reg [LV_UC_RUN_W-1:0] lv_q_blk_taken;

  // Decode group
  output wire [DN-1:0] lv_uq_valid;
  input wire lv_uq_ready;
  output wire [DN*LV_VA_W-1:0] lv_uq_pc;
  output wire [DN*LV_INSN_W-1:0] lv_uq_insn;
  output wire [DN-1:0] lv_uq_rvc;
  output wire [DN*OFF_W-1:0] lv_uq_off;
  output wire [DN*LV_FTQ_IDX_W-1:0] lv_uq_ftq_idx;
  output wire [DN-1:0] lv_uq_blk_end;
  output wire [DN-1:0] lv_uq_seg_end;
  output wire [DN-1:0] lv_uq_pred_taken;
  output wire [DN*LV_VA_W-1:0] lv_uq_pred_target;
  output wire [DN*LV_SLOT_W-1:0] lv_uq_br_slot;
  output wire [DN*LV_FU_W-1:0] lv_uq_fu;
  output wire [DN*LV_OP_W-1:0] lv_uq_op;
  output wire [DN*LV_IMM_W-1:0] lv_uq_imm;
  output wire [DN-1:0] lv_uq_use_imm;
  output wire [DN-1:0] lv_uq_src1_valid;
  output wire [DN-1:0] lv_uq_src1_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src1_lreg;
  output wire [DN-1:0] lv_uq_src2_valid;
  output wire [DN-1:0] lv_uq_src2_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src2_lreg;
  output wire [DN-1:0] lv_uq_src3_valid;
  output wire [DN-1:0] lv_uq_src3_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src3_lreg;
  output wire [DN-1:0] lv_uq_dst_valid;
  output wire [DN-1:0] lv_uq_dst_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_dst_lreg;
  output wire [DN*LV_CFI_W-1:0] lv_uq_cfi;
  output wire [DN-1:0] lv_uq_ckpt;
  output wire [DN-1:0] lv_uq_rgn_valid;
  output wire [DN*LV_PRED_IDX_W-1:0] lv_uq_rgn_entry;
  output wire [DN-1:0] lv_uq_rgn_guard;
  output wire [DN-1:0] lv_uq_rgn_jumper;

  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [PTR_W-1:0] inc;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {1'b0, inc};
      if (sum >= N[PTR_W:0]) begin
        sum = sum - N[PTR_W:0];
      end
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  function [PTR_W-1:0] ptr_dist;
    input [PTR_W-1:0] from;
    input [PTR_W-1:0] to;
    begin
      if (to >= from) begin
        ptr_dist = to - from;
      end else begin
        ptr_dist = to + N[PTR_W-1:0] - from;
      end
    end
  endfunction

  function [PTR_W-1:0] count48;
    input [N-1:0] bits;
    integer n;
    begin
      count48 = {PTR_W{1'b0}};
      for (n = 0; n < N; n = n + 1) begin
        count48 = count48 + {{(PTR_W - 1) {1'b0}}, bits[n]};
      end
    end
  endfunction

  // Mask padded to every index value
  wire [(1 << LV_FTQ_IDX_W)-1:0] lv_mask_wide = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_mask_q
  };

  // ===========================================================================
  // Queue state
  // ===========================================================================

  reg [E_W-1:0] lv_mem_q[0:N-1];
  reg [PTR_W-1:0] lv_head_q;
  reg [PTR_W-1:0] lv_tail_q;
  reg [CNT_W-1:0] lv_count_q;
  reg [PTR_W-1:0] lv_rd_ptr_q[0:DN-1];

  assign lv_q_count = lv_count_q;

  // ===========================================================================
  // Partial flush and p2 change of the queued entries
  // ===========================================================================

  wire [E_W-1:0] lv_view  [0:N-1];
  wire [  N-1:0] lv_inq;
  wire [  N-1:0] lv_same;
  wire [  N-1:0] lv_below;
  wire [  N-1:0] lv_cut;

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_ent
      wire [E_W-1:0] lv_ent = lv_mem_q[gi];
      wire [OFF_W-1:0] lv_off = lv_ent[E_REC+LV_UC_REC_OFF_LO+:OFF_W];
      wire [END_W-1:0] lv_reach = {1'b0, lv_off} + (lv_ent[E_REC+LV_UC_REC_RVC] ? 5'd1 : 5'd2);
      wire [LV_FTQ_IDX_W-1:0] lv_idx = lv_ent[E_IDX+:LV_FTQ_IDX_W];
      localparam NEXT = (gi + 1) % N;
      wire lv_last;
      wire lv_mod;
      reg [E_W-1:0] lv_new;

      assign lv_inq[gi] = (ptr_dist(lv_head_q, gi) < lv_count_q);
      assign lv_same[gi] = lv_inq[gi] && lv_fix_apply && (lv_idx == lv_fix_idx);
      assign lv_below[gi] = lv_same[gi] && ({1'b0, lv_off} < lv_fix_end);
      assign lv_cut[gi] = lv_inq[gi] && (lv_mask_wide[lv_idx] || (lv_same[gi] && !lv_below[gi]));
      assign lv_last = lv_below[gi] && !lv_below[NEXT];
      assign lv_mod = lv_last && (lv_reach >= lv_fix_end);

      always @(*) begin
        lv_new = lv_ent;
        if (lv_mod) begin
          lv_new[E_BEND] = 1'b1;
          lv_new[E_SEND] = 1'b1;
          lv_new[E_TAKEN] = lv_fix_taken;
          lv_new[E_TARGET+:LV_VA_W] = lv_fix_taken ? lv_fix_target : {LV_VA_W{1'b0}};
        end
        if (lv_same[gi]) begin
          lv_new[E_RGN+LV_PRED_RGN_VALID] = lv_fix_rgn_valid;
          lv_new[E_RGN+LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W] = lv_fix_rgn_entry;
          lv_new[E_RGN+LV_PRED_RGN_GUARD] = lv_fix_rgn_valid && lv_fix_rgn_guard &&
              (lv_fix_rgn_goff == lv_off);
          lv_new[E_RGN+LV_PRED_RGN_JUMPER] = lv_fix_rgn_valid && lv_fix_rgn_jumper &&
              (lv_fix_rgn_joff == lv_off);
        end
      end
      assign lv_view[gi] = lv_new;
    end
  endgenerate

  // The dropped entries are the youngest, so only the count and tail move
  wire [PTR_W-1:0] lv_cut_n = count48(lv_cut);
  wire [CNT_W-1:0] lv_count_v = lv_count_q - lv_cut_n;
  wire [PTR_W-1:0] lv_tail_v = ptr_dist(lv_cut_n, lv_tail_q);

  // ===========================================================================
  // Write from u2
  // ===========================================================================

  wire [E_W-1:0] lv_in[0:UOPS-1];
  generate
    for (gi = 0; gi < UOPS; gi = gi + 1) begin : g_in
      assign lv_in[gi] = {
        lv_uop_rgn_u2[gi*RGN_W+:RGN_W],
        lv_uop_br_slot_u2[gi*LV_SLOT_W+:LV_SLOT_W],
        lv_uop_target_u2[gi*LV_VA_W+:LV_VA_W],
        lv_uop_taken_u2[gi],
        lv_uop_seg_end_u2[gi],
        lv_uop_blk_end_u2[gi],
        lv_uop_idx_u2,
        lv_uop_pc_u2[gi*LV_VA_W+:LV_VA_W],
        lv_uop_rec_u2[gi*REC_W+:REC_W]
      };
    end
  endgenerate

  wire [PTR_W-1:0] lv_wr_n = count48({{(N - UOPS) {1'b0}}, lv_uop_valid_u2});

  // Entry e takes bank e mod 16, because 16 divides the depth, so each bank
  // picks its input once for its three entries
  wire [E_W-1:0] lv_bank[0:UOPS-1];
  generate
    for (gi = 0; gi < UOPS; gi = gi + 1) begin : g_bank
      wire [OFF_W-1:0] lv_pick = gi[OFF_W-1:0] - lv_tail_v[OFF_W-1:0];
      assign lv_bank[gi] = lv_in[lv_pick];
    end
  endgenerate

  integer e;
  always @(posedge clk) begin
    for (e = 0; e < N; e = e + 1) begin
      if (ptr_dist(lv_tail_v, e[PTR_W-1:0]) < lv_wr_n) begin
        lv_mem_q[e] <= lv_bank[e[OFF_W-1:0]];
      end else begin
        lv_mem_q[e] <= lv_view[e];
      end
    end
  end

  // ===========================================================================
  // Group select
  // ===========================================================================

  // An empty queue passes the u2 micro-ops straight to decode
  wire lv_bypass = (lv_count_q == {CNT_W{1'b0}});
  reg [E_W-1:0] lv_slot[0:DN-1];
  reg [DN-1:0] lv_avail;
  reg [DN-1:0] lv_grp;
  reg lv_ckpt_seen;
  reg [LV_UC_RUN_W-1:0] lv_ends;
  integer k;

  always @(*) begin
    for (k = 0; k < DN; k = k + 1) begin
      lv_slot[k] = lv_bypass ? lv_in[k] :
          (lv_rd_ptr_q[k] < N[PTR_W-1:0]) ? lv_view[lv_rd_ptr_q[k]] : {E_W{1'b0}};
      lv_avail[k] = lv_bypass ? lv_uop_valid_u2[k] : (lv_count_v > k[CNT_W-1:0]);
    end
  end

  always @(*) begin
    lv_ckpt_seen = 1'b0;
    lv_ends = {LV_UC_RUN_W{1'b0}};
    for (k = 0; k < DN; k = k + 1) begin
      lv_grp[k] = lv_avail[k] && (lv_ends < lv_cache_run) &&
          !(lv_ckpt_seen && lv_slot[k][E_REC+LV_UC_REC_CKPT]);
      if (k > 0) begin
        lv_grp[k] = lv_grp[k] && lv_grp[k-1];
      end
      lv_ckpt_seen = lv_ckpt_seen || lv_slot[k][E_REC+LV_UC_REC_CKPT];
      lv_ends = lv_ends + {{(LV_UC_RUN_W - 1) {1'b0}}, lv_slot[k][E_SEND]};
    end
  end

  assign lv_uq_valid = lv_grp;

  generate
    for (gi = 0; gi < DN; gi = gi + 1) begin : g_out
      wire [  E_W-1:0] lv_s = lv_slot[gi];
      wire [REC_W-1:0] lv_r = lv_s[E_REC+:REC_W];

      assign lv_uq_pc[gi*LV_VA_W+:LV_VA_W] = lv_s[E_PC+:LV_VA_W];
      assign lv_uq_insn[gi*LV_INSN_W+:LV_INSN_W] = lv_r[LV_UC_REC_INSN_LO+:LV_INSN_W];
      assign lv_uq_rvc[gi] = lv_r[LV_UC_REC_RVC];
      assign lv_uq_off[gi*OFF_W+:OFF_W] = lv_r[LV_UC_REC_OFF_LO+:OFF_W];
      assign lv_uq_ftq_idx[gi*LV_FTQ_IDX_W+:LV_FTQ_IDX_W] = lv_s[E_IDX+:LV_FTQ_IDX_W];
      assign lv_uq_blk_end[gi] = lv_s[E_BEND];
      assign lv_uq_seg_end[gi] = lv_s[E_SEND];
      assign lv_uq_pred_taken[gi] = lv_s[E_TAKEN];
      assign lv_uq_pred_target[gi*LV_VA_W+:LV_VA_W] = lv_s[E_TARGET+:LV_VA_W];
      assign lv_uq_br_slot[gi*LV_SLOT_W+:LV_SLOT_W] = lv_s[E_SLOT+:LV_SLOT_W];
      assign lv_uq_fu[gi*LV_FU_W+:LV_FU_W] = lv_r[LV_UC_REC_FU_LO+:LV_FU_W];
      assign lv_uq_op[gi*LV_OP_W+:LV_OP_W] = lv_r[LV_UC_REC_OP_LO+:LV_OP_W];
      assign lv_uq_imm[gi*LV_IMM_W+:LV_IMM_W] = lv_r[LV_UC_REC_IMM_LO+:LV_IMM_W];
      assign lv_uq_use_imm[gi] = lv_r[LV_UC_REC_USE_IMM];
      assign lv_uq_src1_valid[gi] = lv_r[LV_UC_REC_SRC1_LO+LV_UC_OPND_VALID];
      assign lv_uq_src1_class[gi] = lv_r[LV_UC_REC_SRC1_LO+LV_UC_OPND_CLASS];
      assign lv_uq_src1_lreg[gi*LV_LREG_W+:LV_LREG_W] =
          lv_r[LV_UC_REC_SRC1_LO+LV_UC_OPND_LREG_LO+:LV_LREG_W];
      assign lv_uq_src2_valid[gi] = lv_r[LV_UC_REC_SRC2_LO+LV_UC_OPND_VALID];
      assign lv_uq_src2_class[gi] = lv_r[LV_UC_REC_SRC2_LO+LV_UC_OPND_CLASS];
      assign lv_uq_src2_lreg[gi*LV_LREG_W+:LV_LREG_W] =
          lv_r[LV_UC_REC_SRC2_LO+LV_UC_OPND_LREG_LO+:LV_LREG_W];
      assign lv_uq_src3_valid[gi] = lv_r[LV_UC_REC_SRC3_LO+LV_UC_OPND_VALID];
      assign lv_uq_src3_class[gi] = lv_r[LV_UC_REC_SRC3_LO+LV_UC_OPND_CLASS];
      assign lv_uq_src3_lreg[gi*LV_LREG_W+:LV_LREG_W] =
          lv_r[LV_UC_REC_SRC3_LO+LV_UC_OPND_LREG_LO+:LV_LREG_W];
      assign lv_uq_dst_valid[gi] = lv_r[LV_UC_REC_DST_LO+LV_UC_OPND_VALID];
      assign lv_uq_dst_class[gi] = lv_r[LV_UC_REC_DST_LO+LV_UC_OPND_CLASS];
      assign lv_uq_dst_lreg[gi*LV_LREG_W+:LV_LREG_W] =
          lv_r[LV_UC_REC_DST_LO+LV_UC_OPND_LREG_LO+:LV_LREG_W];
      assign lv_uq_cfi[gi*LV_CFI_W+:LV_CFI_W] = lv_r[LV_UC_REC_CFI_LO+:LV_CFI_W];
      assign lv_uq_ckpt[gi] = lv_r[LV_UC_REC_CKPT];
      assign lv_uq_rgn_valid[gi] = lv_s[E_RGN+LV_PRED_RGN_VALID];
      assign lv_uq_rgn_entry[gi*LV_PRED_IDX_W+:LV_PRED_IDX_W] =
          lv_s[E_RGN+LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W];
      assign lv_uq_rgn_guard[gi] = lv_s[E_RGN+LV_PRED_RGN_GUARD];
      assign lv_uq_rgn_jumper[gi] = lv_s[E_RGN+LV_PRED_RGN_JUMPER];
    end
  endgenerate

  // ===========================================================================
  // Pointer update
  // ===========================================================================

  reg [PTR_W-1:0] lv_take;
  always @(*) begin
    lv_take = {PTR_W{1'b0}};
    lv_q_blk_taken = {LV_UC_RUN_W{1'b0}};
    for (k = 0; k < DN; k = k + 1) begin
      lv_take = lv_take + {{(PTR_W - 1) {1'b0}}, lv_grp[k] && lv_uq_ready};
      lv_q_blk_taken = lv_q_blk_taken +
          {{(LV_UC_RUN_W - 1) {1'b0}}, lv_grp[k] && lv_uq_ready && lv_slot[k][E_BEND]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_q  <= {PTR_W{1'b0}};
      lv_tail_q  <= {PTR_W{1'b0}};
      lv_count_q <= {CNT_W{1'b0}};
      for (k = 0; k < DN; k = k + 1) begin
        lv_rd_ptr_q[k] <= k[PTR_W-1:0];
      end
    end else if (lv_flush_all) begin
      lv_head_q  <= {PTR_W{1'b0}};
      lv_tail_q  <= {PTR_W{1'b0}};
      lv_count_q <= {CNT_W{1'b0}};
      for (k = 0; k < DN; k = k + 1) begin
        lv_rd_ptr_q[k] <= k[PTR_W-1:0];
      end
    end else begin
      lv_head_q  <= ptr_add(lv_head_q, lv_take);
      lv_tail_q  <= ptr_add(lv_tail_v, lv_wr_n);
      lv_count_q <= lv_count_v + lv_wr_n - lv_take;
      for (k = 0; k < DN; k = k + 1) begin
        lv_rd_ptr_q[k] <= ptr_add(lv_rd_ptr_q[k], lv_take);
      end
    end
  end

endmodule
