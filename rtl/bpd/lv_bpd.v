// =============================================================================
// lv_bpd.v : direction predictor, bimodal base and histories
// =============================================================================

module lv_bpd (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_bp_path_p0,
    lv_bpd_taken_p1,
    lv_bpd_taken_p2,
    lv_bpd_meta_p2,
    lv_bpd_hist_p2,
    lv_bpd_steal_p0,
    lv_hist_shift_p2,
    lv_hist_bits_p2,
    lv_hist_path_valid_p2,
    lv_hist_path_tgt_p2,
    lv_hist_fix_valid,
    lv_hist_fix_state,
    lv_hist_fix_shift,
    lv_hist_fix_bits,
    lv_hist_fix_path_valid,
    lv_hist_fix_path_tgt,
    lv_hist_cmt_restore,
    lv_hist_cmt_br,
    lv_hist_cmt_taken,
    lv_hist_cmt_tgt,
    lv_bpd_upd_valid,
    lv_bpd_upd_ready,
    lv_bpd_upd_pc,
    lv_bpd_upd_meta,
    lv_bpd_upd_cond,
    lv_bpd_upd_taken
);

  parameter TAGE_NUM = 8;

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTR_W = 2;
  localparam SET_W = LV_FB_SLOTS * CTR_W;
  localparam WQ_N = 4;
  localparam WQ_PTR_W = 2;
  localparam WQ_CNT_W = 3;
  localparam META_IDX_LO = 0;
  localparam META_CTR_LO = LV_BIM_IDX_W;
  localparam META_BIM_W = LV_BIM_IDX_W + SET_W;

  input wire clk;
  input wire rst_n;

  // Prediction
  input wire lv_bp_valid_p0;
  // The bimodal index hashes the low PC bits only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [LV_PATH_W-1:0] lv_bp_path_p0;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  output wire [LV_BPD_META_W-1:0] lv_bpd_meta_p2;
  output wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  output wire lv_bpd_steal_p0;

  // History update, repair and committed copy
  input wire [1:0] lv_hist_shift_p2;
  input wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  input wire lv_hist_path_valid_p2;
  input wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  input wire lv_hist_fix_valid;
  input wire [LV_HIST_W-1:0] lv_hist_fix_state;
  input wire [1:0] lv_hist_fix_shift;
  input wire [LV_FB_SLOTS:0] lv_hist_fix_bits;
  input wire lv_hist_fix_path_valid;
  input wire [LV_VA_W-1:0] lv_hist_fix_path_tgt;
  input wire lv_hist_cmt_restore;
  input wire [LV_RET_N-1:0] lv_hist_cmt_br;
  input wire [LV_RET_N-1:0] lv_hist_cmt_taken;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;

  // Training
  input wire lv_bpd_upd_valid;
  output wire lv_bpd_upd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bimodal index travels in the meta-data, so the PC is not needed yet
  input wire [LV_VA_W-1:0] lv_bpd_upd_pc;
  // Upper meta-data bits are reserved for the tagged components
  input wire [LV_BPD_META_W-1:0] lv_bpd_upd_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_FB_SLOTS-1:0] lv_bpd_upd_cond;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_upd_taken;

  function [LV_BIM_IDX_W-1:0] bim_index;
    input [2*LV_BIM_IDX_W-1:0] halfword;
    begin
      bim_index = halfword[LV_BIM_IDX_W-1:0] ^ halfword[2*LV_BIM_IDX_W-1:LV_BIM_IDX_W];
    end
  endfunction

  function [CTR_W-1:0] ctr_step;
    input [CTR_W-1:0] ctr;
    input taken;
    begin
      if (taken) begin
        ctr_step = (ctr == {CTR_W{1'b1}}) ? ctr : ctr + 1'b1;
      end else begin
        ctr_step = (ctr == {CTR_W{1'b0}}) ? ctr : ctr - 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Training write queue
  // ===========================================================================

  reg [LV_BIM_IDX_W-1:0] lv_wq_idx_q[0:WQ_N-1];
  reg [SET_W-1:0] lv_wq_ctr_q[0:WQ_N-1];
  reg [WQ_PTR_W-1:0] lv_wq_head_q;
  reg [WQ_PTR_W-1:0] lv_wq_tail_q;
  reg [WQ_CNT_W-1:0] lv_wq_count_q;

  // An update that leaves both counters as they were is accepted and dropped,
  // because every queued write costs a p0 cycle without a lookup.
  wire lv_upd_same;
  wire lv_wq_full = (lv_wq_count_q == WQ_N[WQ_CNT_W-1:0]);
  wire lv_wq_push = lv_bpd_upd_valid && !lv_wq_full && !lv_upd_same;
  wire lv_wq_pop = !lv_bp_valid_p0 && (lv_wq_count_q != {WQ_CNT_W{1'b0}});

  assign lv_bpd_upd_ready = !lv_wq_full;
  assign lv_bpd_steal_p0  = lv_wq_full;

  wire [LV_BIM_IDX_W-1:0] lv_upd_idx = lv_bpd_upd_meta[META_IDX_LO+:LV_BIM_IDX_W];
  wire [SET_W-1:0] lv_upd_old = lv_bpd_upd_meta[META_CTR_LO+:SET_W];
  reg [SET_W-1:0] lv_upd_new;
  integer slot;

  always @(*) begin
    lv_upd_new = lv_upd_old;
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      if (lv_bpd_upd_cond[slot]) begin
        lv_upd_new[slot*CTR_W+:CTR_W] =
            ctr_step(lv_upd_old[slot*CTR_W+:CTR_W], lv_bpd_upd_taken[slot]);
      end
    end
  end

  assign lv_upd_same = (lv_upd_new == lv_upd_old);

  always @(posedge clk) begin
    if (lv_wq_push) begin
      lv_wq_idx_q[lv_wq_tail_q] <= lv_upd_idx;
      lv_wq_ctr_q[lv_wq_tail_q] <= lv_upd_new;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wq_head_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_tail_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_count_q <= {WQ_CNT_W{1'b0}};
    end else begin
      if (lv_wq_push) begin
        lv_wq_tail_q <= lv_wq_tail_q + 1'b1;
      end
      if (lv_wq_pop) begin
        lv_wq_head_q <= lv_wq_head_q + 1'b1;
      end
      lv_wq_count_q <= lv_wq_count_q + {{(WQ_CNT_W - 1) {1'b0}}, lv_wq_push} -
          {{(WQ_CNT_W - 1) {1'b0}}, lv_wq_pop};
    end
  end

  // ===========================================================================
  // Bimodal table, read in p0 and out in p1
  // ===========================================================================

  wire [LV_BIM_IDX_W-1:0] lv_bim_idx_p0 = bim_index(lv_bp_pc_p0[2*LV_BIM_IDX_W:1]);
  wire [SET_W-1:0] lv_bim_ctr_p1;

  lv_ram_sp #(
      .DEPTH(LV_BIM_SETS),
      .WIDTH(SET_W)
  ) u_bim (
      .clk     (clk),
      .lv_en   (lv_bp_valid_p0 || lv_wq_pop),
      .lv_we   (lv_wq_pop),
      .lv_addr (lv_bp_valid_p0 ? lv_bim_idx_p0 : lv_wq_idx_q[lv_wq_head_q]),
      .lv_wdata(lv_wq_ctr_q[lv_wq_head_q]),
      .lv_rdata(lv_bim_ctr_p1)
  );

  reg [LV_BIM_IDX_W-1:0] lv_bim_idx_p1;
  reg [LV_BIM_IDX_W-1:0] lv_bim_idx_p2;
  reg [SET_W-1:0] lv_bim_ctr_p2;

  always @(posedge clk) begin
    lv_bim_idx_p1 <= lv_bim_idx_p0;
    lv_bim_idx_p2 <= lv_bim_idx_p1;
    lv_bim_ctr_p2 <= lv_bim_ctr_p1;
  end

  genvar taken_slot;
  generate
    for (taken_slot = 0; taken_slot < LV_FB_SLOTS; taken_slot = taken_slot + 1) begin : g_taken
      assign lv_bpd_taken_p1[taken_slot] = lv_bim_ctr_p1[taken_slot*CTR_W+CTR_W-1];
    end
  endgenerate

  // ===========================================================================
  // Final direction in p2
  // ===========================================================================

  // The tagged components and the loop predictor will override the bimodal
  // result here and add their fields above META_BIM_W.
  wire [LV_FB_SLOTS-1:0] lv_bim_taken_p2;

  generate
    for (taken_slot = 0; taken_slot < LV_FB_SLOTS; taken_slot = taken_slot + 1) begin : g_taken_p2
      assign lv_bim_taken_p2[taken_slot] = lv_bim_ctr_p2[taken_slot*CTR_W+CTR_W-1];
    end
  endgenerate

  assign lv_bpd_taken_p2 = lv_bim_taken_p2;
  assign lv_bpd_meta_p2  = {{(LV_BPD_META_W - META_BIM_W) {1'b0}}, lv_bim_ctr_p2, lv_bim_idx_p2};

  // ===========================================================================
  // Histories
  // ===========================================================================

  lv_bpd_hist #(
      .TAGE_NUM(TAGE_NUM)
  ) u_hist (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_hist_shift_p2      (lv_hist_shift_p2),
      .lv_hist_bits_p2       (lv_hist_bits_p2),
      .lv_hist_path_valid_p2 (lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2   (lv_hist_path_tgt_p2),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_hist_cmt_restore   (lv_hist_cmt_restore),
      .lv_hist_cmt_br        (lv_hist_cmt_br),
      .lv_hist_cmt_taken     (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt       (lv_hist_cmt_tgt),
      .lv_hist_state         (lv_bpd_hist_p2),
      .lv_hist_path          (lv_bp_path_p0)
  );

endmodule
