// =============================================================================
// lv_dec_tag.v : guard-tag pool and region-status queue
// =============================================================================

module lv_dec_tag (
    clk,
    rst_n,
    lv_flush_all,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_leave_de,
    lv_cut_de,
    lv_alloc_de,
    lv_end_valid_de,
    lv_end_tag_de,
    lv_end_div_de,
    lv_end_size_de,
    lv_ck_take_de,
    lv_ck_idx_de,
    lv_ck_in_de,
    lv_ck_pos_de,
    lv_tag_full,
    lv_tag_next,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_role,
    lv_dis_gtag,
    lv_ret_valid,
    lv_ret_role,
    lv_rgn_valid,
    lv_rgn_ready,
    lv_rgn_gtag,
    lv_rgn_diverged
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam CNT_W = LV_RGN_SIZE_W;
  localparam PTR_W = LV_GTAG_W + 1;
  localparam RET_W = 10;

  input wire clk;
  input wire rst_n;

  // Flush
  input wire lv_flush_all;
  input wire lv_flush_be;
  input wire lv_flush_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Group leaving de
  input wire lv_leave_de;
  input wire lv_cut_de;
  input wire lv_alloc_de;
  input wire [LV_RGN_END_N-1:0] lv_end_valid_de;
  input wire [LV_RGN_END_N*LV_GTAG_W-1:0] lv_end_tag_de;
  input wire [LV_RGN_END_N-1:0] lv_end_div_de;
  input wire [LV_RGN_END_N*CNT_W-1:0] lv_end_size_de;
  input wire lv_ck_take_de;
  input wire [LV_CKPT_IDX_W-1:0] lv_ck_idx_de;
  input wire lv_ck_in_de;
  input wire [CNT_W-1:0] lv_ck_pos_de;
  output wire lv_tag_full;
  output wire [LV_GTAG_W-1:0] lv_tag_next;

  // Dispatch and retirement
  input wire lv_dis_valid;
  input wire lv_dis_ready;
  input wire [N-1:0] lv_dis_slot_valid;
  input wire [N*LV_ROLE_W-1:0] lv_dis_role;
  input wire [N*LV_GTAG_W-1:0] lv_dis_gtag;
  input wire [N-1:0] lv_ret_valid;
  input wire [N*LV_ROLE_W-1:0] lv_ret_role;

  // Region-status port
  output wire lv_rgn_valid;
  input wire lv_rgn_ready;
  output wire [LV_GTAG_W-1:0] lv_rgn_gtag;
  output wire lv_rgn_diverged;

  // ===========================================================================
  // Pointers and per-tag state
  // ===========================================================================

  reg  [    PTR_W-1:0] lv_head_q;
  reg  [    PTR_W-1:0] lv_tail_q;
  reg  [    PTR_W-1:0] lv_stat_q;
  wire [LV_GTAG_N-1:0] lv_tag_ended;
  wire [LV_GTAG_N-1:0] lv_tag_div;
  wire [LV_GTAG_N-1:0] lv_tag_disp;
  wire [    CNT_W-1:0] lv_tag_size                            [0:LV_GTAG_N-1];

  wire [LV_GTAG_W-1:0] lv_head_tag = lv_head_q[LV_GTAG_W-1:0];
  wire [LV_GTAG_W-1:0] lv_stat_tag = lv_stat_q[LV_GTAG_W-1:0];

  assign lv_tag_next = lv_tail_q[LV_GTAG_W-1:0];
  assign lv_tag_full = (lv_tail_q[LV_GTAG_W] != lv_head_q[LV_GTAG_W]) &&
      (lv_tail_q[LV_GTAG_W-1:0] == lv_head_q[LV_GTAG_W-1:0]);

  // ===========================================================================
  // End events, one cycle after the group leaves de or the region is cut
  // ===========================================================================

  reg [            1:0] lv_end_valid_q;
  reg [2*LV_GTAG_W-1:0] lv_end_tag_q;
  reg [            1:0] lv_end_div_q;
  reg [    2*CNT_W-1:0] lv_end_size_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_end_valid_q <= 2'b00;
      lv_end_tag_q   <= {(2 * LV_GTAG_W) {1'b0}};
      lv_end_div_q   <= 2'b00;
      lv_end_size_q  <= {(2 * CNT_W) {1'b0}};
    end else begin
      lv_end_valid_q <= (lv_leave_de || (lv_cut_de && !lv_flush_all)) ? lv_end_valid_de : 2'b00;
      lv_end_tag_q   <= lv_end_tag_de;
      lv_end_div_q   <= lv_end_div_de;
      lv_end_size_q  <= lv_end_size_de;
    end
  end

  // An event that meets a flush belongs to a flushed region
  wire [          1:0] lv_end_apply = lv_flush_all ? 2'b00 : lv_end_valid_q;

  // ===========================================================================
  // Checkpoint records
  // ===========================================================================

  reg  [    PTR_W-1:0] lv_ck_tail_q                                         [0:LV_CKPT_N-1];
  reg  [LV_CKPT_N-1:0] lv_ck_in_q;
  reg  [    CNT_W-1:0] lv_ck_pos_q                                          [0:LV_CKPT_N-1];

  genvar ck;
  generate
    for (ck = 0; ck < LV_CKPT_N; ck = ck + 1) begin : g_ck
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lv_ck_tail_q[ck] <= {PTR_W{1'b0}};
          lv_ck_in_q[ck]   <= 1'b0;
          lv_ck_pos_q[ck]  <= {CNT_W{1'b0}};
        end else if (lv_ck_take_de && (lv_ck_idx_de == ck)) begin
          lv_ck_tail_q[ck] <= lv_tail_q + {{(PTR_W - 1) {1'b0}}, lv_alloc_de};
          lv_ck_in_q[ck]   <= lv_ck_in_de;
          lv_ck_pos_q[ck]  <= lv_ck_pos_de;
        end
      end
    end
  endgenerate

  wire [PTR_W-1:0] lv_restore_tail = lv_ck_tail_q[lv_flush_ckpt];
  wire [LV_GTAG_W-1:0] lv_trunc_tag = lv_restore_tail[LV_GTAG_W-1:0] - 1'b1;
  wire lv_trunc = lv_flush_ckpt_valid && !lv_flush_be && lv_ck_in_q[lv_flush_ckpt];

  // ===========================================================================
  // Retirement and release
  // ===========================================================================

  reg [2:0] lv_ret_cnt_q;
  reg [RET_W-1:0] lv_retired_q;
  reg [2:0] lv_ret_cnt;
  integer idx;

  always @* begin
    lv_ret_cnt = 3'd0;
    for (idx = 0; idx < N; idx = idx + 1) begin
      if (lv_ret_valid[idx] && (lv_ret_role[idx*LV_ROLE_W+:LV_ROLE_W] != LV_ROLE_NONE)) begin
        lv_ret_cnt = lv_ret_cnt + 1'b1;
      end
    end
  end

  wire [CNT_W-1:0] lv_head_size = lv_tag_size[lv_head_tag];
  wire lv_release = (lv_head_q != lv_tail_q) && lv_tag_ended[lv_head_tag] &&
      (lv_retired_q >= {{(RET_W - CNT_W) {1'b0}}, lv_head_size});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ret_cnt_q <= 3'd0;
      lv_retired_q <= {RET_W{1'b0}};
    end else if (lv_flush_be) begin
      lv_ret_cnt_q <= 3'd0;
      lv_retired_q <= {RET_W{1'b0}};
    end else begin
      lv_ret_cnt_q <= lv_ret_cnt;
      lv_retired_q <= lv_retired_q + {{(RET_W - 3) {1'b0}}, lv_ret_cnt_q} -
          (lv_release ? {{(RET_W - CNT_W) {1'b0}}, lv_head_size} : {RET_W{1'b0}});
    end
  end

  // ===========================================================================
  // Region-status port
  // ===========================================================================

  wire lv_rgn_xfer;

  assign lv_rgn_valid    = (lv_stat_q != lv_tail_q) && lv_tag_ended[lv_stat_tag] &&
      lv_tag_disp[lv_stat_tag];
  assign lv_rgn_gtag = lv_stat_tag;
  assign lv_rgn_diverged = lv_tag_div[lv_stat_tag];
  assign lv_rgn_xfer = lv_rgn_valid && lv_rgn_ready && !lv_flush_all;

  // ===========================================================================
  // Pointer update
  // ===========================================================================

  wire [PTR_W-1:0] lv_stat_dist = lv_stat_q - lv_head_q;

  // Status pointer past each checkpoint's tail, compared ahead of the flush
  // so that the checkpoint index only selects
  wire [LV_CKPT_N-1:0] lv_stat_past;

  generate
    for (ck = 0; ck < LV_CKPT_N; ck = ck + 1) begin : g_past
      wire [PTR_W-1:0] lv_ck_dist = lv_ck_tail_q[ck] - lv_head_q;
      assign lv_stat_past[ck] = lv_stat_dist > lv_ck_dist;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_q <= {PTR_W{1'b0}};
      lv_tail_q <= {PTR_W{1'b0}};
      lv_stat_q <= {PTR_W{1'b0}};
    end else if (lv_flush_be) begin
      lv_head_q <= lv_tail_q;
      lv_stat_q <= lv_tail_q;
    end else begin
      if (lv_release) begin
        lv_head_q <= lv_head_q + 1'b1;
      end
      if (lv_flush_ckpt_valid) begin
        lv_tail_q <= lv_restore_tail;
        if (lv_stat_past[lv_flush_ckpt]) begin
          lv_stat_q <= lv_restore_tail;
        end
      end else begin
        if (lv_leave_de && lv_alloc_de) begin
          lv_tail_q <= lv_tail_q + 1'b1;
        end
        if (lv_rgn_xfer) begin
          lv_stat_q <= lv_stat_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Per-tag state
  // ===========================================================================

  wire [LV_GTAG_N-1:0] lv_disp_set;

  genvar tag;
  generate
    for (tag = 0; tag < LV_GTAG_N; tag = tag + 1) begin : g_tag
      reg     [N-1:0] lv_dis_hit;
      integer         slot;

      always @* begin
        for (slot = 0; slot < N; slot = slot + 1) begin
          lv_dis_hit[slot] = lv_dis_slot_valid[slot] &&
              (lv_dis_role[slot*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_GUARD) &&
              (lv_dis_gtag[slot*LV_GTAG_W+:LV_GTAG_W] == tag);
        end
      end

      assign lv_disp_set[tag] = lv_dis_valid && lv_dis_ready && !lv_flush_all && (|lv_dis_hit);

      wire lv_alloc = lv_leave_de && lv_alloc_de && (lv_tail_q[LV_GTAG_W-1:0] == tag);
      wire lv_end0 = lv_end_apply[0] && (lv_end_tag_q[0+:LV_GTAG_W] == tag);
      wire lv_end1 = lv_end_apply[1] && (lv_end_tag_q[LV_GTAG_W+:LV_GTAG_W] == tag);
      wire lv_trunc_hit = lv_trunc && (lv_trunc_tag == tag);

      reg lv_ended_q;
      reg lv_div_q;
      reg lv_disp_q;
      reg [CNT_W-1:0] lv_size_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lv_ended_q <= 1'b0;
          lv_div_q   <= 1'b0;
          lv_disp_q  <= 1'b0;
          lv_size_q  <= {CNT_W{1'b0}};
        end else begin
          if (lv_alloc) begin
            lv_ended_q <= 1'b0;
            lv_div_q   <= 1'b0;
            lv_disp_q  <= 1'b0;
          end else begin
            if (lv_end0 || lv_end1) begin
              lv_ended_q <= 1'b1;
              lv_div_q   <= lv_end1 ? lv_end_div_q[1] : lv_end_div_q[0];
            end
            if (lv_disp_set[tag]) begin
              lv_disp_q <= 1'b1;
            end
          end
          if (lv_trunc_hit) begin
            lv_size_q <= lv_ck_pos_q[lv_flush_ckpt];
          end else if (lv_end0 || lv_end1) begin
            lv_size_q <= lv_end1 ? lv_end_size_q[CNT_W+:CNT_W] : lv_end_size_q[0+:CNT_W];
          end
        end
      end

      assign lv_tag_ended[tag] = lv_ended_q;
      assign lv_tag_div[tag]   = lv_div_q;
      assign lv_tag_disp[tag]  = lv_disp_q;
      assign lv_tag_size[tag]  = lv_size_q;
    end
  endgenerate

endmodule
