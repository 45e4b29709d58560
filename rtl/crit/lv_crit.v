// =============================================================================
// lv_crit.v : critical-branch table and learner hand-off
// =============================================================================

module lv_crit (
    clk,
    rst_n,
    lv_res_valid,
    lv_res_mispredict,
    lv_res_diverged,
    lv_res_oldq,
    lv_res_pc,
    lv_res_cond,
    lv_res_guard,
    lv_bred_valid,
    lv_ret_valid,
    lv_ret_false_path,
    lv_ctl_crit_win,
    lv_crit_cand_valid,
    lv_crit_cand_pc,
    lv_conv_cand_ready,
    lv_conv_done_valid,
    lv_conv_done_pc,
    lv_conv_done_ok
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_pred.vh"
  `include "lv_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter CRIT_N = 128;

  localparam IDX_W = $clog2(CRIT_N);
  localparam TAG_W = 12;
  localparam UTIL_W = 2;
  localparam MISS_W = 4;
  localparam WIN_W = LV_CTL_CRIT_WIN_MAX + 1;
  localparam CNT_W = 3;
  localparam [UTIL_W-1:0] UTIL_MAX = {UTIL_W{1'b1}};
  localparam [MISS_W-1:0] MISS_MAX = {MISS_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire [LV_RES_N-1:0] lv_res_oldq;
  input wire [LV_RES_N*LV_VA_W-1:0] lv_res_pc;
  input wire [LV_RES_N-1:0] lv_res_cond;
  input wire [LV_RES_N-1:0] lv_res_guard;
  input wire lv_bred_valid;
  input wire [LV_RET_N-1:0] lv_ret_valid;
  input wire [LV_RET_N-1:0] lv_ret_false_path;
  input wire [LV_CTL_CRIT_WIN_W-1:0] lv_ctl_crit_win;

  output wire lv_crit_cand_valid;
  output wire [LV_VA_W-1:0] lv_crit_cand_pc;
  input wire lv_conv_cand_ready;
  input wire lv_conv_done_valid;

  // The done PC is checked against the held PC by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_conv_done_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lv_conv_done_ok;

  integer i;

  // ===========================================================================
  // Counted resolution
  // ===========================================================================

  wire [LV_RES_N-1:0] lv_crit_qual = lv_res_valid & lv_res_mispredict & lv_res_cond &
      ~lv_res_guard & ~lv_res_diverged & lv_res_oldq & {LV_RES_N{!lv_bred_valid}};

  // Counting needs a misprediction, which flushes slot 1, so at most one slot counts
  wire lv_crit_flush0 = lv_res_valid[0] && (lv_res_mispredict[0] || lv_res_diverged[0]);
  wire lv_crit_cnt = lv_crit_qual[0] || (lv_crit_qual[1] && !lv_crit_flush0);
  wire [LV_VA_W-1:0] lv_crit_pc = lv_crit_qual[0] ? lv_res_pc[0+:LV_VA_W] : lv_res_pc[LV_VA_W+:LV_VA_W];

  reg lv_crit_cnt_q;
  reg [LV_VA_W-1:0] lv_crit_pc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_crit_cnt_q <= 1'b0;
      lv_crit_pc_q  <= {LV_VA_W{1'b0}};
    end else begin
      lv_crit_cnt_q <= lv_crit_cnt;
      if (lv_crit_cnt) lv_crit_pc_q <= lv_crit_pc;
    end
  end

  // ===========================================================================
  // Table
  // ===========================================================================

  reg [CRIT_N-1:0] lv_crit_valid_q;
  reg [CRIT_N*TAG_W-1:0] lv_crit_tag_q;
  reg [CRIT_N*UTIL_W-1:0] lv_crit_util_q;
  reg [CRIT_N*MISS_W-1:0] lv_crit_miss_q;

  reg lv_crit_hold_valid_q;
  reg lv_crit_hold_sent_q;
  reg [IDX_W-1:0] lv_crit_hold_idx_q;
  reg [LV_VA_W-1:0] lv_crit_hold_pc_q;

  wire [IDX_W-1:0] lv_crit_idx = lv_crit_pc_q[1+:IDX_W];
  wire [TAG_W-1:0] lv_crit_ptag = lv_crit_pc_q[IDX_W+1+:TAG_W];

  wire lv_crit_rd_valid = lv_crit_valid_q[lv_crit_idx];
  wire [TAG_W-1:0] lv_crit_rd_tag = lv_crit_tag_q[lv_crit_idx*TAG_W+:TAG_W];
  wire [UTIL_W-1:0] lv_crit_rd_util = lv_crit_util_q[lv_crit_idx*UTIL_W+:UTIL_W];
  wire [MISS_W-1:0] lv_crit_rd_miss = lv_crit_miss_q[lv_crit_idx*MISS_W+:MISS_W];

  // A held entry ignores resolutions
  wire lv_crit_held = lv_crit_hold_valid_q && (lv_crit_hold_idx_q == lv_crit_idx);
  wire lv_crit_do = lv_crit_cnt_q && !lv_crit_held;
  wire lv_crit_hit = lv_crit_rd_valid && (lv_crit_rd_tag == lv_crit_ptag);
  wire lv_crit_alloc = !lv_crit_rd_valid || (!lv_crit_hit && (lv_crit_rd_util == {UTIL_W{1'b0}}));

  reg [TAG_W-1:0] lv_crit_tag;
  reg [UTIL_W-1:0] lv_crit_util;
  reg [MISS_W-1:0] lv_crit_miss;

  always @(*) begin
    lv_crit_tag  = lv_crit_rd_tag;
    lv_crit_util = lv_crit_rd_util;
    lv_crit_miss = lv_crit_rd_miss;
    if (lv_crit_hit) begin
      if (lv_crit_rd_util != UTIL_MAX) lv_crit_util = lv_crit_rd_util + 1'b1;
      if (lv_crit_rd_miss != MISS_MAX) lv_crit_miss = lv_crit_rd_miss + 1'b1;
    end else if (lv_crit_alloc) begin
      lv_crit_tag  = lv_crit_ptag;
      lv_crit_util = {{(UTIL_W - 1) {1'b0}}, 1'b1};
      lv_crit_miss = {{(MISS_W - 1) {1'b0}}, 1'b1};
    end else begin
      lv_crit_util = lv_crit_rd_util - 1'b1;
    end
  end

  // ===========================================================================
  // Hold register
  // ===========================================================================

  // Only a tag hit may offer, because a decayed entry keeps the miss count of another branch
  wire lv_crit_sat = lv_crit_do && lv_crit_hit && (lv_crit_miss == MISS_MAX);
  wire lv_crit_take = !lv_crit_hold_valid_q && lv_crit_sat;
  wire lv_crit_sent = lv_crit_cand_valid && lv_conv_cand_ready;
  wire lv_crit_done = lv_crit_hold_valid_q && lv_crit_hold_sent_q && lv_conv_done_valid;

  assign lv_crit_cand_valid = lv_crit_hold_valid_q && !lv_crit_hold_sent_q;
  assign lv_crit_cand_pc = lv_crit_hold_pc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_crit_hold_valid_q <= 1'b0;
      lv_crit_hold_sent_q  <= 1'b0;
      lv_crit_hold_idx_q   <= {IDX_W{1'b0}};
      lv_crit_hold_pc_q    <= {LV_VA_W{1'b0}};
    end else if (lv_crit_take) begin
      lv_crit_hold_valid_q <= 1'b1;
      lv_crit_hold_sent_q  <= 1'b0;
      lv_crit_hold_idx_q   <= lv_crit_idx;
      lv_crit_hold_pc_q    <= lv_crit_pc_q;
    end else if (lv_crit_done) begin
      lv_crit_hold_valid_q <= 1'b0;
      lv_crit_hold_sent_q  <= 1'b0;
    end else if (lv_crit_sent) begin
      lv_crit_hold_sent_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Clearing window
  // ===========================================================================

  reg [CNT_W-1:0] lv_crit_ret_q;
  reg [WIN_W-1:0] lv_crit_win_q;
  reg [CNT_W-1:0] lv_crit_ret;

  always @(*) begin
    lv_crit_ret = {CNT_W{1'b0}};
    for (i = 0; i < LV_RET_N; i = i + 1) begin
      lv_crit_ret = lv_crit_ret + {{(CNT_W - 1) {1'b0}}, lv_ret_valid[i] && !lv_ret_false_path[i]};
    end
  end

  wire [WIN_W-1:0] lv_crit_win_sum = lv_crit_win_q + {{(WIN_W - CNT_W) {1'b0}}, lv_crit_ret_q};
  wire [WIN_W-1:0] lv_crit_win_len = {{(WIN_W - 1) {1'b0}}, 1'b1} << lv_ctl_crit_win;
  wire lv_crit_clear = (lv_crit_win_sum >= lv_crit_win_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_crit_ret_q <= {CNT_W{1'b0}};
      lv_crit_win_q <= {WIN_W{1'b0}};
    end else begin
      lv_crit_ret_q <= lv_crit_ret;
      lv_crit_win_q <= lv_crit_clear ? {WIN_W{1'b0}} : lv_crit_win_sum;
    end
  end

  // ===========================================================================
  // Table write
  // ===========================================================================

  localparam [CRIT_N-1:0] ONE = {{(CRIT_N - 1) {1'b0}}, 1'b1};

  wire [CRIT_N-1:0] lv_crit_wr = lv_crit_do ? (ONE << lv_crit_idx) : {CRIT_N{1'b0}};
  wire [CRIT_N-1:0] lv_crit_hold_sel = lv_crit_hold_valid_q ? (ONE << lv_crit_hold_idx_q) : {CRIT_N{1'b0}};
  wire [CRIT_N-1:0] lv_crit_done_sel = lv_crit_done ? lv_crit_hold_sel : {CRIT_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_crit_valid_q <= {CRIT_N{1'b0}};
      lv_crit_tag_q   <= {(CRIT_N * TAG_W) {1'b0}};
      lv_crit_util_q  <= {(CRIT_N * UTIL_W) {1'b0}};
      lv_crit_miss_q  <= {(CRIT_N * MISS_W) {1'b0}};
    end else begin
      for (i = 0; i < CRIT_N; i = i + 1) begin
        if (lv_crit_wr[i]) begin
          lv_crit_valid_q[i] <= 1'b1;
          lv_crit_tag_q[i*TAG_W+:TAG_W] <= lv_crit_tag;
          lv_crit_util_q[i*UTIL_W+:UTIL_W] <= lv_crit_util;
          lv_crit_miss_q[i*MISS_W+:MISS_W] <= lv_crit_clear ? {MISS_W{1'b0}} : lv_crit_miss;
        end else if (lv_crit_done_sel[i]) begin
          if (lv_conv_done_ok) lv_crit_valid_q[i] <= 1'b0;
          lv_crit_miss_q[i*MISS_W+:MISS_W] <= {MISS_W{1'b0}};
        end else if (lv_crit_clear && !lv_crit_hold_sel[i]) begin
          lv_crit_miss_q[i*MISS_W+:MISS_W] <= {MISS_W{1'b0}};
        end
      end
    end
  end

endmodule
