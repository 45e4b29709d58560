// =============================================================================
// lv_align_ib.v : instruction buffer and decode group select
// =============================================================================

module lv_align_ib (
    clk,
    rst_n,
    lv_flush_all,
    lv_drop_ib,
    lv_fix_ib,
    lv_fix_kept_ib,
    lv_fix_taken_ib,
    lv_fix_target_ib,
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
    lv_wr_rgn_f2,
    lv_wr_bound_f2,
    lv_ib_room,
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
    lv_ib_rgn,
    lv_pred_rd_entry_ib
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"

  // Buffer size, a multiple of the block width because of the write banks
  localparam IB_N = 48;
  localparam IB_PTR_W = 6;
  localparam IB_CNT_W = 6;

  // Entry layout
  localparam E_PC = 0;
  localparam E_INSN = E_PC + LV_VA_W;
  localparam E_RVC = E_INSN + LV_INSN_W;
  localparam E_IDX = E_RVC + 1;
  localparam E_END = E_IDX + LV_FTQ_IDX_W;
  localparam E_TAKEN = E_END + 1;
  localparam E_TARGET = E_TAKEN + 1;
  localparam E_SLOT = E_TARGET + LV_VA_W;
  localparam E_FLT = E_SLOT + LV_SLOT_W;
  localparam E_CKPT = E_FLT + LV_FLT_W;
  localparam E_RGN = E_CKPT + 1;
  localparam E_W = E_RGN + LV_PRED_RGN_W;

  localparam RANK_W = LV_FB_HW_W + 1;

  // Guard lookahead, two groups from the head
  localparam LOOK_N = 2 * LV_DISP_N;
  localparam [6:0] OPC_BRANCH = 7'b1100011;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;

  // Withdraw the block written in the last cycle, or cut it to the kept
  // instructions and give the last one the new direction and target
  input wire lv_drop_ib;
  input wire lv_fix_ib;
  input wire [LV_FB_HW-1:0] lv_fix_kept_ib;
  input wire lv_fix_taken_ib;
  input wire [LV_VA_W-1:0] lv_fix_target_ib;

  // Block write at the end of f2
  input wire [LV_FB_HW-1:0] lv_wr_valid_f2;
  input wire [LV_FB_HW-1:0] lv_wr_order_f2;
  input wire [LV_FB_HW*LV_VA_W-1:0] lv_wr_pc_f2;
  input wire [LV_FB_HW*LV_INSN_W-1:0] lv_wr_insn_f2;
  input wire [LV_FB_HW-1:0] lv_wr_rvc_f2;
  input wire [LV_FB_HW*LV_FTQ_IDX_W-1:0] lv_wr_ftq_idx_f2;
  input wire [LV_FB_HW-1:0] lv_wr_blk_end_f2;
  input wire [LV_FB_HW-1:0] lv_wr_pred_taken_f2;
  input wire [LV_FB_HW*LV_VA_W-1:0] lv_wr_pred_target_f2;
  input wire [LV_FB_HW*LV_SLOT_W-1:0] lv_wr_br_slot_f2;
  input wire [LV_FB_HW*LV_FLT_W-1:0] lv_wr_flt_f2;
  input wire [LV_FB_HW-1:0] lv_wr_ckpt_f2;
  input wire [LV_FB_HW*LV_PRED_RGN_W-1:0] lv_wr_rgn_f2;

  // Room for one more block, from registered state only
  input wire [LV_FB_END_W-1:0] lv_wr_bound_f2;
  output wire lv_ib_room;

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
  output wire [LV_DISP_N*LV_PRED_RGN_W-1:0] lv_ib_rgn;

  // Region entry of the first guard at or after the head, registered
  output reg [LV_PRED_IDX_W-1:0] lv_pred_rd_entry_ib;

  // =========================================================================
  // Pointers and occupancy
  // =========================================================================
  reg  [IB_PTR_W-1:0] lv_tail_ib;
  reg  [IB_CNT_W-1:0] lv_count_ib;

  reg  [     E_W-1:0] lv_mem_ib       [    0:IB_N-1];

  // Tail and count as they would be without the last block write
  reg  [IB_PTR_W-1:0] lv_tail_keep_q;
  reg  [IB_CNT_W-1:0] lv_count_keep_q;

  // =========================================================================
  // Write side: place the block at the tail, 16 banks of three entries
  // =========================================================================

  wire [     E_W-1:0] lv_wr_entry_f2  [0:LV_FB_HW-1];
  reg  [  RANK_W-1:0] lv_wr_rank_f2   [0:LV_FB_HW-1];
  reg  [  RANK_W-1:0] lv_wr_count_f2;
  reg  [     E_W-1:0] lv_wr_bank_f2   [0:LV_FB_HW-1];

  genvar gi;
  generate
    for (gi = 0; gi < LV_FB_HW; gi = gi + 1) begin : g_pack
      assign lv_wr_entry_f2[gi] = {
        lv_wr_rgn_f2[gi*LV_PRED_RGN_W+:LV_PRED_RGN_W],
        lv_wr_ckpt_f2[gi],
        lv_wr_flt_f2[gi*LV_FLT_W+:LV_FLT_W],
        lv_wr_br_slot_f2[gi*LV_SLOT_W+:LV_SLOT_W],
        lv_wr_pred_target_f2[gi*LV_VA_W+:LV_VA_W],
        lv_wr_pred_taken_f2[gi],
        lv_wr_blk_end_f2[gi],
        lv_wr_ftq_idx_f2[gi*LV_FTQ_IDX_W+:LV_FTQ_IDX_W],
        lv_wr_rvc_f2[gi],
        lv_wr_insn_f2[gi*LV_INSN_W+:LV_INSN_W],
        lv_wr_pc_f2[gi*LV_VA_W+:LV_VA_W]
      };
    end
  endgenerate

  // Number of set bits, as a tree of adds
  function [RANK_W-1:0] count_ones;
    input [LV_FB_HW-1:0] bits;
    reg [1:0] pair[0:7];
    reg [2:0] quad[0:3];
    reg [3:0] oct[0:1];
    integer n;
    begin
      for (n = 0; n < 8; n = n + 1) begin
        pair[n] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        quad[n] = {1'b0, pair[2*n]} + {1'b0, pair[2*n+1]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        oct[n] = {1'b0, quad[2*n]} + {1'b0, quad[2*n+1]};
      end
      count_ones = {1'b0, oct[0]} + {1'b0, oct[1]};
    end
  endfunction

  // The written instructions are the first ones of lv_wr_order_f2, whose
  // positions are known long before the valids, so the ranks and the bank
  // selects come from the order and only the count waits for the valids.
  integer i;
  integer c;
  always @(*) begin
    for (i = 0; i < LV_FB_HW; i = i + 1) begin
      lv_wr_rank_f2[i] = count_ones(lv_wr_order_f2 & ((1 << i) - 1));
    end
    lv_wr_count_f2 = count_ones(lv_wr_valid_f2);
  end

  // Entry e always takes bank e mod 16, so each bank picks its instruction
  // once and the three entries of the bank only decode an enable.
  reg [LV_FB_HW_W-1:0] lv_wr_bank_rank_f2;
  always @(*) begin
    for (c = 0; c < LV_FB_HW; c = c + 1) begin
      lv_wr_bank_rank_f2 = c[LV_FB_HW_W-1:0] - lv_tail_ib[LV_FB_HW_W-1:0];
      lv_wr_bank_f2[c]   = {E_W{1'b0}};
      for (i = 0; i < LV_FB_HW; i = i + 1) begin
        if (lv_wr_order_f2[i] && (lv_wr_rank_f2[i][LV_FB_HW_W-1:0] == lv_wr_bank_rank_f2)) begin
          lv_wr_bank_f2[c] = lv_wr_bank_f2[c] | lv_wr_entry_f2[i];
        end
      end
    end
  end

  // Distance of each entry from the tail
  function [IB_PTR_W-1:0] ptr_dist;
    input [IB_PTR_W-1:0] from;
    input [IB_PTR_W-1:0] to;
    begin
      if (to >= from) begin
        ptr_dist = to - from;
      end else begin
        ptr_dist = to + IB_N[IB_PTR_W-1:0] - from;
      end
    end
  endfunction

  function [IB_PTR_W-1:0] ptr_add;
    input [IB_PTR_W-1:0] ptr;
    input [IB_PTR_W-1:0] inc;
    reg [IB_PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {1'b0, inc};
      if (sum >= IB_N[IB_PTR_W:0]) begin
        sum = sum - IB_N[IB_PTR_W:0];
      end
      ptr_add = sum[IB_PTR_W-1:0];
    end
  endfunction

  integer e;
  reg [IB_PTR_W-1:0] lv_wr_dist_f2[0:IB_N-1];
  reg [IB_N-1:0] lv_wr_en_f2;
  always @(*) begin
    for (e = 0; e < IB_N; e = e + 1) begin
      lv_wr_dist_f2[e] = ptr_dist(lv_tail_ib, e[IB_PTR_W-1:0]);
      lv_wr_en_f2[e]   = lv_wr_dist_f2[e] < {{(IB_PTR_W - RANK_W) {1'b0}}, lv_wr_count_f2};
    end
  end

  // Tail and last entry of a changed block
  wire [RANK_W-1:0] lv_fix_count_ib = count_ones(lv_fix_kept_ib);
  wire [IB_PTR_W-1:0] lv_fix_tail_ib = ptr_add(
      lv_tail_keep_q, {{(IB_PTR_W - RANK_W) {1'b0}}, lv_fix_count_ib}
  );
  wire [IB_PTR_W-1:0] lv_fix_last_ib = (lv_fix_tail_ib == {IB_PTR_W{1'b0}}) ?
      IB_N[IB_PTR_W-1:0] - 1'b1 : lv_fix_tail_ib - 1'b1;

  // The last kept instruction of a changed block, unless it faulted and
  // carries its trap value in the target field
  wire lv_fix_fault_ib = (lv_mem_ib[lv_fix_last_ib][E_FLT+:LV_FLT_W] != LV_FLT_NONE);
  wire lv_fix_set_ib = lv_fix_ib && !lv_fix_fault_ib;
  wire [LV_VA_W-1:0] lv_fix_tgt_ib = lv_fix_taken_ib ? lv_fix_target_ib : {LV_VA_W{1'b0}};

  always @(posedge clk) begin
    for (e = 0; e < IB_N; e = e + 1) begin
      if (lv_wr_en_f2[e]) begin
        lv_mem_ib[e] <= lv_wr_bank_f2[e[LV_FB_HW_W-1:0]];
      end else if (lv_fix_set_ib && (lv_fix_last_ib == e[IB_PTR_W-1:0])) begin
        lv_mem_ib[e][E_END]             <= 1'b1;
        lv_mem_ib[e][E_TAKEN]           <= lv_fix_taken_ib;
        lv_mem_ib[e][E_TARGET+:LV_VA_W] <= lv_fix_tgt_ib;
      end
    end
  end

  // =========================================================================
  // Read side: six entries from the head, one checkpointed instruction
  // =========================================================================

  // A withdrawn block is never offered to decode, and a changed block only up
  // to its new end
  wire [IB_CNT_W-1:0] lv_count_rd_ib = lv_drop_ib ? lv_count_keep_q :
      lv_fix_ib ? lv_count_keep_q + {{(IB_CNT_W - RANK_W) {1'b0}}, lv_fix_count_ib} : lv_count_ib;

  reg [E_W-1:0] lv_rd_entry_ib[0:LV_DISP_N-1];

  // Head plus slot number, kept in registers to shorten the read path
  reg [IB_PTR_W-1:0] lv_rd_ptr_ib[0:LV_DISP_N-1];
  reg [IB_PTR_W-1:0] lv_far_ptr_ib[0:LV_DISP_N-1];
  reg [LV_DISP_N-1:0] lv_rd_avail_ib;
  reg [LV_DISP_N-1:0] lv_grp_valid_ib;
  reg [IB_PTR_W-1:0] lv_grp_size_ib;
  reg lv_grp_ckpt_ib;
  integer k;

  always @(*) begin
    for (k = 0; k < LV_DISP_N; k = k + 1) begin
      lv_rd_entry_ib[k] = (lv_rd_ptr_ib[k] < IB_N[IB_PTR_W-1:0]) ? lv_mem_ib[lv_rd_ptr_ib[k]] :
          {E_W{1'b0}};
      lv_rd_avail_ib[k] = (lv_count_rd_ib > k[IB_CNT_W-1:0]);
    end
  end

  // A second checkpointed instruction starts the next group
  always @(*) begin
    lv_grp_ckpt_ib = 1'b0;
    lv_grp_size_ib = {IB_PTR_W{1'b0}};
    for (k = 0; k < LV_DISP_N; k = k + 1) begin
      if (k == 0) begin
        lv_grp_valid_ib[k] = lv_rd_avail_ib[k];
      end else begin
        lv_grp_valid_ib[k] = lv_grp_valid_ib[k-1] && lv_rd_avail_ib[k] &&
            !(lv_grp_ckpt_ib && lv_rd_entry_ib[k][E_CKPT]);
      end
      lv_grp_ckpt_ib = lv_grp_ckpt_ib | lv_rd_entry_ib[k][E_CKPT];
      lv_grp_size_ib = lv_grp_size_ib + {{(IB_PTR_W - 1) {1'b0}}, lv_grp_valid_ib[k]};
    end
  end

  // Group fields
  generate
    for (gi = 0; gi < LV_DISP_N; gi = gi + 1) begin : g_slot
      wire [LV_VA_W-1:0] lv_slot_pc_ib = lv_rd_entry_ib[gi][E_PC+:LV_VA_W];
      wire [LV_VA_W-1:0] lv_slot_target_ib = lv_rd_entry_ib[gi][E_TARGET+:LV_VA_W];
      wire [LV_FLT_W-1:0] lv_slot_flt_ib = lv_rd_entry_ib[gi][E_FLT+:LV_FLT_W];
      wire lv_slot_fault_ib = (lv_slot_flt_ib != LV_FLT_NONE);
      wire lv_slot_fix_ib = lv_fix_set_ib && (lv_rd_ptr_ib[gi] == lv_fix_last_ib);

      assign lv_ib_pc[gi*LV_VA_W+:LV_VA_W] = lv_slot_pc_ib;
      assign lv_ib_insn[gi*LV_INSN_W+:LV_INSN_W] = lv_rd_entry_ib[gi][E_INSN+:LV_INSN_W];
      assign lv_ib_rvc[gi] = lv_rd_entry_ib[gi][E_RVC];
      assign lv_ib_ftq_idx[gi*LV_FTQ_IDX_W+:LV_FTQ_IDX_W] = lv_rd_entry_ib[gi][E_IDX+:LV_FTQ_IDX_W];
      assign lv_ib_blk_end[gi] = lv_rd_entry_ib[gi][E_END] || lv_slot_fix_ib;
      assign lv_ib_pred_taken[gi] = lv_slot_fix_ib ? lv_fix_taken_ib : lv_rd_entry_ib[gi][E_TAKEN];
      assign lv_ib_pred_target[gi*LV_VA_W+:LV_VA_W] = lv_slot_fix_ib ? lv_fix_tgt_ib :
          lv_slot_fault_ib ? {LV_VA_W{1'b0}} : lv_slot_target_ib;
      assign lv_ib_br_slot[gi*LV_SLOT_W+:LV_SLOT_W] = lv_rd_entry_ib[gi][E_SLOT+:LV_SLOT_W];
      assign lv_ib_flt[gi*LV_FLT_W+:LV_FLT_W] = lv_slot_flt_ib;
      assign lv_ib_rgn[gi*LV_PRED_RGN_W+:LV_PRED_RGN_W] = lv_rd_entry_ib[gi][E_RGN+:LV_PRED_RGN_W];
      assign lv_ib_tval[gi*LV_VA_W+:LV_VA_W] =
          lv_slot_fault_ib ? lv_slot_target_ib : {LV_VA_W{1'b0}};
    end
  endgenerate

  assign lv_ib_valid = lv_grp_valid_ib;

  // Fetch handshake
  wire [IB_CNT_W:0] lv_room_need_f2 = {1'b0, lv_count_ib} +
      {{(IB_CNT_W - 4) {1'b0}}, lv_wr_bound_f2} + LV_FB_HW[IB_CNT_W:0];

  assign lv_ib_room = (lv_room_need_f2 <= IB_N[IB_CNT_W:0]);

  // =========================================================================
  // Pointer update
  // =========================================================================

  wire [IB_PTR_W-1:0] lv_rd_count_ib = lv_ib_ready ? lv_grp_size_ib : {IB_PTR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_tail_ib  <= {IB_PTR_W{1'b0}};
      lv_count_ib <= {IB_CNT_W{1'b0}};
    end else if (lv_flush_all) begin
      lv_tail_ib  <= {IB_PTR_W{1'b0}};
      lv_count_ib <= {IB_CNT_W{1'b0}};
    end else if (lv_drop_ib || lv_fix_ib) begin
      lv_tail_ib  <= lv_drop_ib ? lv_tail_keep_q : lv_fix_tail_ib;
      lv_count_ib <= lv_count_rd_ib - lv_rd_count_ib;
    end else begin
      lv_tail_ib  <= ptr_add(lv_tail_ib, {{(IB_PTR_W - RANK_W) {1'b0}}, lv_wr_count_f2});
      lv_count_ib <= lv_count_ib + {{(IB_CNT_W - RANK_W) {1'b0}}, lv_wr_count_f2} - lv_rd_count_ib;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_tail_keep_q  <= {IB_PTR_W{1'b0}};
      lv_count_keep_q <= {IB_CNT_W{1'b0}};
    end else begin
      lv_tail_keep_q  <= lv_drop_ib ? lv_tail_keep_q : lv_fix_ib ? lv_fix_tail_ib : lv_tail_ib;
      lv_count_keep_q <= lv_count_rd_ib - lv_rd_count_ib;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < LV_DISP_N; k = k + 1) begin
        lv_rd_ptr_ib[k]  <= k[IB_PTR_W-1:0];
        lv_far_ptr_ib[k] <= k[IB_PTR_W-1:0] + LV_DISP_N[IB_PTR_W-1:0];
      end
    end else if (lv_flush_all) begin
      for (k = 0; k < LV_DISP_N; k = k + 1) begin
        lv_rd_ptr_ib[k]  <= k[IB_PTR_W-1:0];
        lv_far_ptr_ib[k] <= k[IB_PTR_W-1:0] + LV_DISP_N[IB_PTR_W-1:0];
      end
    end else begin
      for (k = 0; k < LV_DISP_N; k = k + 1) begin
        lv_rd_ptr_ib[k]  <= ptr_add(lv_rd_ptr_ib[k], lv_rd_count_ib);
        lv_far_ptr_ib[k] <= ptr_add(lv_far_ptr_ib[k], lv_rd_count_ib);
      end
    end
  end

  // =========================================================================
  // Guard entry for the descriptor read
  // =========================================================================

  // A conditional branch by the slot decoder's rule, flagged as a guard
  function is_guard;
    input [E_W-1:0] ent;
    begin
      is_guard = (ent[E_INSN+:7] == OPC_BRANCH) && (ent[E_INSN+13+:2] != 2'b01) &&
          (ent[E_FLT+:LV_FLT_W] == LV_FLT_NONE) && ent[E_RGN+LV_PRED_RGN_GUARD];
    end
  endfunction

  reg [IB_N-1:0] lv_mem_guard_ib;
  always @(*) begin
    for (e = 0; e < IB_N; e = e + 1) begin
      lv_mem_guard_ib[e] = is_guard(lv_mem_ib[e]);
    end
  end

  // The next group starts at most six entries past the head, so its guard is
  // among the first twelve entries or in the block written now
  reg [IB_PTR_W-1:0] lv_look_ptr_ib[0:LOOK_N-1];
  reg [LOOK_N-1:0] lv_look_guard_ib;
  reg [LOOK_N*LV_PRED_IDX_W-1:0] lv_look_entry_ib;

  always @(*) begin
    for (k = 0; k < LOOK_N; k = k + 1) begin
      lv_look_ptr_ib[k] = (k < LV_DISP_N) ? lv_rd_ptr_ib[k%LV_DISP_N] : lv_far_ptr_ib[k%LV_DISP_N];
      lv_look_guard_ib[k] = (lv_count_ib > k[IB_CNT_W-1:0]) && lv_mem_guard_ib[lv_look_ptr_ib[k]];
      lv_look_entry_ib[k*LV_PRED_IDX_W+:LV_PRED_IDX_W] =
          lv_mem_ib[lv_look_ptr_ib[k]][E_RGN+LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W];
    end
  end

  wire [LOOK_N-1:0] lv_first_ib = lv_look_guard_ib & (~lv_look_guard_ib + 1'b1);
  wire [LOOK_N-1:0] lv_rest_ib = lv_look_guard_ib & ~lv_first_ib;
  wire [LOOK_N-1:0] lv_second_ib = lv_rest_ib & (~lv_rest_ib + 1'b1);

  reg [LV_PRED_IDX_W-1:0] lv_first_entry_ib;
  reg [LV_PRED_IDX_W-1:0] lv_second_entry_ib;

  always @(*) begin
    lv_first_entry_ib  = {LV_PRED_IDX_W{1'b0}};
    lv_second_entry_ib = {LV_PRED_IDX_W{1'b0}};
    for (k = 0; k < LOOK_N; k = k + 1) begin
      lv_first_entry_ib = lv_first_entry_ib |
          ({LV_PRED_IDX_W{lv_first_ib[k]}} & lv_look_entry_ib[k*LV_PRED_IDX_W+:LV_PRED_IDX_W]);
      lv_second_entry_ib = lv_second_entry_ib |
          ({LV_PRED_IDX_W{lv_second_ib[k]}} & lv_look_entry_ib[k*LV_PRED_IDX_W+:LV_PRED_IDX_W]);
    end
  end

  // A group holds at most one conditional branch, so a group that takes a
  // guard takes the first one
  reg lv_grp_guard_ib;
  always @(*) begin
    lv_grp_guard_ib = 1'b0;
    for (k = 0; k < LV_DISP_N; k = k + 1) begin
      lv_grp_guard_ib = lv_grp_guard_ib || (lv_grp_valid_ib[k] && lv_look_guard_ib[k]);
    end
  end

  // Every instruction of the written block carries the block's entry
  wire [LV_PRED_IDX_W-1:0] lv_wr_gentry_f2 = lv_wr_rgn_f2[LV_PRED_RGN_ENTRY_LO+:LV_PRED_IDX_W];
  wire lv_take_first_ib = lv_ib_ready && lv_grp_guard_ib;
  wire lv_keep_first_ib = !lv_take_first_ib && (|lv_first_ib);
  wire lv_keep_second_ib = lv_take_first_ib && (|lv_second_ib);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_pred_rd_entry_ib <= {LV_PRED_IDX_W{1'b0}};
    end else if (lv_flush_all) begin
      lv_pred_rd_entry_ib <= {LV_PRED_IDX_W{1'b0}};
    end else begin
      lv_pred_rd_entry_ib <= lv_keep_first_ib ? lv_first_entry_ib :
          lv_keep_second_ib ? lv_second_entry_ib : lv_wr_gentry_f2;
    end
  end

endmodule
