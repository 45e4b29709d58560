// =============================================================================
// lv_ftq_cq.v : copy of FTQ entries into the training queue
// =============================================================================

module lv_ftq_cq (
    clk,
    rst_n,
    lv_flush_all,
    lv_bred_valid,
    lv_meta_wen_p2,
    lv_meta_idx_p2,
    lv_meta_wdata_p2,
    lv_ftq_head,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_tq_new,
    lv_r2_tq_idx,
    lv_copy_idx,
    lv_copy_start,
    lv_copy_slot,
    lv_copy_fixed,
    lv_copy_tslot,
    lv_copy_target,
    lv_copy_busy,
    lv_copy_ptr,
    lv_cp_write,
    lv_cp_tq,
    lv_cp_wdata
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam TGTS_W = LV_FB_SLOTS * LV_VA_W;
  localparam PRED_W = LV_BTB_META_W + TGTS_W + LV_PATH_W + 1;
  localparam META_W = PRED_W + LV_BPD_META_W + LV_PRED_META_W;
  localparam TQ_W = LV_FB_SLOTS + 1 + META_W + SLOTS_W + LV_VA_W;
  localparam PTR_W = LV_FTQ_IDX_W + 1;
  localparam CQ_N = 64;
  localparam CQ_IDX_W = 6;
  localparam CNT_W = $clog2(LV_DISP_N + 1);

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire lv_bred_valid;

  // Prediction meta-data of each FTQ entry, written in p2
  input wire lv_meta_wen_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_meta_idx_p2;
  input wire [META_W-1:0] lv_meta_wdata_p2;

  // New training-queue entries from rename
  input wire [PTR_W-1:0] lv_ftq_head;
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_tq_new;
  input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;

  // Entry fields read for a copy, and the keep pointer of the room check
  output wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  input wire [LV_VA_W-1:0] lv_copy_start;
  input wire [SLOTS_W-1:0] lv_copy_slot;
  input wire lv_copy_fixed;
  input wire [LV_FB_SLOTS-1:0] lv_copy_tslot;
  input wire [LV_VA_W-1:0] lv_copy_target;
  output wire lv_copy_busy;
  output wire [PTR_W-1:0] lv_copy_ptr;

  // Training-queue write
  output wire lv_cp_write;
  output wire [LV_TQ_IDX_W-1:0] lv_cp_tq;
  output wire [TQ_W-1:0] lv_cp_wdata;

  integer slot;
  integer entry;
  integer lower;

  // ===========================================================================
  // Copy queue, one entry for each block given a training-queue entry
  // ===========================================================================

  // Rename can start up to six blocks in one group and the meta-data table
  // has one read port, so copies queue here and the FTQ keeps each entry
  // until its copy has been read.
  reg [PTR_W-1:0] lv_cq_ptr_q[0:CQ_N-1];
  reg [LV_TQ_IDX_W-1:0] lv_cq_tq_q[0:CQ_N-1];
  reg [CQ_IDX_W:0] lv_cq_wr_q;
  reg [CQ_IDX_W:0] lv_cq_rd_q;

  wire lv_cq_empty = (lv_cq_wr_q == lv_cq_rd_q);
  wire lv_cq_pop = !lv_cq_empty && !lv_flush_all;
  wire [CQ_IDX_W-1:0] lv_cq_rd_idx = lv_cq_rd_q[CQ_IDX_W-1:0];

  reg [CQ_IDX_W:0] lv_cq_wr_next;
  reg [LV_DISP_N-1:0] lv_cq_push;
  reg [LV_DISP_N-1:0] lv_cq_load;
  reg [CNT_W-1:0] lv_cq_before[0:LV_DISP_N-1];
  reg [CQ_IDX_W-1:0] lv_cq_ahead[0:CQ_N-1];
  reg [PTR_W-1:0] lv_cq_push_ptr[0:LV_DISP_N-1];
  reg [LV_FTQ_IDX_W-1:0] lv_r2_idx_one;

  // Copies in slot order, and the wrap bit of each FTQ index from the head
  always @(*) begin
    lv_cq_wr_next = lv_cq_wr_q;
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      lv_r2_idx_one = lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W];
      lv_cq_push[slot] = lv_r2_valid[slot] && lv_r2_tq_new[slot] && !lv_flush_all;
      lv_cq_push_ptr[slot] = {
        (lv_r2_idx_one >= lv_ftq_head[LV_FTQ_IDX_W-1:0]) ? lv_ftq_head[LV_FTQ_IDX_W] : !lv_ftq_head[LV_FTQ_IDX_W],
        lv_r2_idx_one
      };
      if (lv_cq_push[slot]) begin
        lv_cq_wr_next = lv_cq_wr_next + 1'b1;
      end
    end
  end

  // Pairs are written without the flush, which comes late from the
  // resolution ports, because a flush empties the queue and the written
  // entries lie past the write pointer. Each entry compares its distance
  // from the write pointer, known from the register, with the count of
  // copies in the slots below, so that no add lies after the report.
  always @(*) begin
    for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
      lv_cq_load[slot]   = lv_r2_valid[slot] && lv_r2_tq_new[slot];
      lv_cq_before[slot] = {CNT_W{1'b0}};
      for (lower = 0; lower < slot; lower = lower + 1) begin
        lv_cq_before[slot] = lv_cq_before[slot] + {{(CNT_W - 1) {1'b0}}, lv_cq_load[lower]};
      end
    end

    for (entry = 0; entry < CQ_N; entry = entry + 1) begin
      lv_cq_ahead[entry] = entry[CQ_IDX_W-1:0] - lv_cq_wr_q[CQ_IDX_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < CQ_N; entry = entry + 1) begin
      for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
        if (lv_cq_load[slot] && (lv_cq_ahead[entry] == {{(CQ_IDX_W - CNT_W) {1'b0}}, lv_cq_before[slot]})) begin
          lv_cq_ptr_q[entry] <= lv_cq_push_ptr[slot];
          lv_cq_tq_q[entry]  <= lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cq_wr_q <= {(CQ_IDX_W + 1) {1'b0}};
      lv_cq_rd_q <= {(CQ_IDX_W + 1) {1'b0}};
    end else if (lv_flush_all) begin
      lv_cq_wr_q <= lv_cq_wr_q;
      lv_cq_rd_q <= lv_cq_wr_q;
    end else begin
      lv_cq_wr_q <= lv_cq_wr_next;
      if (lv_cq_pop) begin
        lv_cq_rd_q <= lv_cq_rd_q + 1'b1;
      end
    end
  end

  wire [PTR_W-1:0] lv_cq_front = lv_cq_ptr_q[lv_cq_rd_idx];

  assign lv_copy_idx = lv_cq_front[LV_FTQ_IDX_W-1:0];

  // ===========================================================================
  // Keep pointer for the room check, one cycle late
  // ===========================================================================

  // The room check takes the oldest pending copy, or the head, as it stood a
  // cycle earlier, which keeps the queue read off the p0 issue path. That
  // pointer only moves forward between full flushes, so entries are freed a
  // cycle late and never early. After a full flush lv_copy_busy is low and
  // the room check takes the exact head.
  reg lv_keep_valid_q;
  reg [PTR_W-1:0] lv_keep_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_keep_valid_q <= 1'b0;
      lv_keep_ptr_q   <= {PTR_W{1'b0}};
    end else begin
      lv_keep_valid_q <= !lv_flush_all;
      lv_keep_ptr_q   <= lv_cq_empty ? lv_ftq_head : lv_cq_front;
    end
  end

  assign lv_copy_busy = lv_keep_valid_q;
  assign lv_copy_ptr  = lv_keep_ptr_q;

  // ===========================================================================
  // Meta-data table and copy into the training queue
  // ===========================================================================

  wire [META_W-1:0] lv_meta_rdata;

  lv_ram_1r1w #(
      .DEPTH(LV_FTQ_N),
      .WIDTH(META_W)
  ) u_meta (
      .clk     (clk),
      .lv_ren  (lv_cq_pop),
      .lv_raddr(lv_copy_idx),
      .lv_rdata(lv_meta_rdata),
      .lv_wen  (lv_meta_wen_p2),
      .lv_waddr(lv_meta_idx_p2),
      .lv_wdata(lv_meta_wdata_p2)
  );

  reg lv_cp_valid_q;
  reg [LV_TQ_IDX_W-1:0] lv_cp_tq_q;
  reg [LV_VA_W-1:0] lv_cp_start_q;
  reg [SLOTS_W-1:0] lv_cp_slot_q;
  reg lv_cp_fixed_q;
  reg [LV_FB_SLOTS-1:0] lv_cp_tslot_q;
  reg [LV_VA_W-1:0] lv_cp_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cp_valid_q <= 1'b0;
    end else begin
      lv_cp_valid_q <= lv_cq_pop && !lv_bred_valid;
    end
  end

  always @(posedge clk) begin
    lv_cp_tq_q    <= lv_cq_tq_q[lv_cq_rd_idx];
    lv_cp_start_q <= lv_copy_start;
    lv_cp_slot_q  <= lv_copy_slot;
    lv_cp_fixed_q <= lv_copy_fixed;
    lv_cp_tslot_q <= lv_copy_tslot;
    lv_cp_target_q <= lv_copy_target;
  end

  assign lv_cp_write = lv_cp_valid_q && !lv_bred_valid;
  assign lv_cp_tq    = lv_cp_tq_q;
  // The taken slot takes the entry target when predecode wrote that slot or
  // the main BTB missed, because the meta-data then holds no target for it
  wire lv_cp_hit = lv_meta_rdata[PRED_W-1];
  wire lv_cp_own = lv_cp_fixed_q || !lv_cp_hit;

  reg [META_W-1:0] lv_cp_meta;

  always @(*) begin
    lv_cp_meta = lv_meta_rdata;
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      if (lv_cp_own && lv_cp_tslot_q[slot]) begin
        lv_cp_meta[LV_BTB_META_W+slot*LV_VA_W+:LV_VA_W] = lv_cp_target_q;
      end
    end
  end

  assign lv_cp_wdata = {lv_cp_tslot_q, lv_cp_fixed_q, lv_cp_meta, lv_cp_slot_q, lv_cp_start_q};

endmodule
