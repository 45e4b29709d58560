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
  // Counted resolutions
  // ===========================================================================

  wire [LV_RES_N-1:0] lv_crit_qual = lv_res_valid & lv_res_mispredict & lv_res_cond &
      ~lv_res_guard & ~lv_res_diverged & lv_res_oldq & {LV_RES_N{!lv_bred_valid}};

  // A flushing slot 0 removes slot 1
  wire lv_crit_flush0 = lv_res_valid[0] && (lv_res_mispredict[0] || lv_res_diverged[0]);
  wire [LV_RES_N-1:0] lv_crit_cnt = {lv_crit_qual[1] && !lv_crit_flush0, lv_crit_qual[0]};

  reg [LV_RES_N-1:0] lv_crit_cnt_q;
  reg [LV_RES_N*LV_VA_W-1:0] lv_crit_pc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_crit_cnt_q <= {LV_RES_N{1'b0}};
      lv_crit_pc_q  <= {(LV_RES_N * LV_VA_W) {1'b0}};
    end else begin
      lv_crit_cnt_q <= lv_crit_cnt;
      if (lv_crit_cnt[0]) lv_crit_pc_q[0+:LV_VA_W] <= lv_res_pc[0+:LV_VA_W];
      if (lv_crit_cnt[1]) lv_crit_pc_q[LV_VA_W+:LV_VA_W] <= lv_res_pc[LV_VA_W+:LV_VA_W];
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

  wire [IDX_W-1:0] lv_crit_idx0 = lv_crit_pc_q[1+:IDX_W];
  wire [IDX_W-1:0] lv_crit_idx1 = lv_crit_pc_q[LV_VA_W+1+:IDX_W];
  wire [TAG_W-1:0] lv_crit_ptag0 = lv_crit_pc_q[IDX_W+1+:TAG_W];
  wire [TAG_W-1:0] lv_crit_ptag1 = lv_crit_pc_q[LV_VA_W+IDX_W+1+:TAG_W];
  wire lv_crit_same = (lv_crit_idx0 == lv_crit_idx1);

  // Entry read
  wire lv_crit_rd_valid0 = lv_crit_valid_q[lv_crit_idx0];
  wire [TAG_W-1:0] lv_crit_rd_tag0 = lv_crit_tag_q[lv_crit_idx0*TAG_W+:TAG_W];
  wire [UTIL_W-1:0] lv_crit_rd_util0 = lv_crit_util_q[lv_crit_idx0*UTIL_W+:UTIL_W];
  wire [MISS_W-1:0] lv_crit_rd_miss0 = lv_crit_miss_q[lv_crit_idx0*MISS_W+:MISS_W];
  wire lv_crit_rd_valid1 = lv_crit_valid_q[lv_crit_idx1];
  wire [TAG_W-1:0] lv_crit_rd_tag1 = lv_crit_tag_q[lv_crit_idx1*TAG_W+:TAG_W];
  wire [UTIL_W-1:0] lv_crit_rd_util1 = lv_crit_util_q[lv_crit_idx1*UTIL_W+:UTIL_W];
  wire [MISS_W-1:0] lv_crit_rd_miss1 = lv_crit_miss_q[lv_crit_idx1*MISS_W+:MISS_W];

  wire lv_crit_held0 = lv_crit_hold_valid_q && (lv_crit_hold_idx_q == lv_crit_idx0);
  wire lv_crit_held1 = lv_crit_hold_valid_q && (lv_crit_hold_idx_q == lv_crit_idx1);

  // Slot 0 update
  wire lv_crit_do0 = lv_crit_cnt_q[0] && !lv_crit_held0;
  wire lv_crit_hit0 = lv_crit_rd_valid0 && (lv_crit_rd_tag0 == lv_crit_ptag0);
  wire lv_crit_alloc0 = !lv_crit_rd_valid0 || (!lv_crit_hit0 && (lv_crit_rd_util0 == {UTIL_W{1'b0}}));
  reg [TAG_W-1:0] lv_crit_tag0;
  reg [UTIL_W-1:0] lv_crit_util0;
  reg [MISS_W-1:0] lv_crit_miss0;

  always @(*) begin
    lv_crit_tag0  = lv_crit_rd_tag0;
    lv_crit_util0 = lv_crit_rd_util0;
    lv_crit_miss0 = lv_crit_rd_miss0;
    if (lv_crit_hit0) begin
      if (lv_crit_rd_util0 != UTIL_MAX) lv_crit_util0 = lv_crit_rd_util0 + 1'b1;
      if (lv_crit_rd_miss0 != MISS_MAX) lv_crit_miss0 = lv_crit_rd_miss0 + 1'b1;
    end else if (lv_crit_alloc0) begin
      lv_crit_tag0  = lv_crit_ptag0;
      lv_crit_util0 = {{(UTIL_W - 1) {1'b0}}, 1'b1};
      lv_crit_miss0 = {{(MISS_W - 1) {1'b0}}, 1'b1};
    end else begin
      lv_crit_util0 = lv_crit_rd_util0 - 1'b1;
    end
  end

  // Slot 1 sees slot 0's result on the same entry
  wire lv_crit_fwd = lv_crit_do0 && lv_crit_same;
  wire lv_crit_in_valid1 = lv_crit_fwd ? 1'b1 : lv_crit_rd_valid1;
  wire [TAG_W-1:0] lv_crit_in_tag1 = lv_crit_fwd ? lv_crit_tag0 : lv_crit_rd_tag1;
  wire [UTIL_W-1:0] lv_crit_in_util1 = lv_crit_fwd ? lv_crit_util0 : lv_crit_rd_util1;
  wire [MISS_W-1:0] lv_crit_in_miss1 = lv_crit_fwd ? lv_crit_miss0 : lv_crit_rd_miss1;

  wire lv_crit_do1 = lv_crit_cnt_q[1] && !lv_crit_held1;
  wire lv_crit_hit1 = lv_crit_in_valid1 && (lv_crit_in_tag1 == lv_crit_ptag1);
  wire lv_crit_alloc1 = !lv_crit_in_valid1 || (!lv_crit_hit1 && (lv_crit_in_util1 == {UTIL_W{1'b0}}));
  reg [TAG_W-1:0] lv_crit_tag1;
  reg [UTIL_W-1:0] lv_crit_util1;
  reg [MISS_W-1:0] lv_crit_miss1;

  always @(*) begin
    lv_crit_tag1  = lv_crit_in_tag1;
    lv_crit_util1 = lv_crit_in_util1;
    lv_crit_miss1 = lv_crit_in_miss1;
    if (lv_crit_hit1) begin
      if (lv_crit_in_util1 != UTIL_MAX) lv_crit_util1 = lv_crit_in_util1 + 1'b1;
      if (lv_crit_in_miss1 != MISS_MAX) lv_crit_miss1 = lv_crit_in_miss1 + 1'b1;
    end else if (lv_crit_alloc1) begin
      lv_crit_tag1  = lv_crit_ptag1;
      lv_crit_util1 = {{(UTIL_W - 1) {1'b0}}, 1'b1};
      lv_crit_miss1 = {{(MISS_W - 1) {1'b0}}, 1'b1};
    end else begin
      lv_crit_util1 = lv_crit_in_util1 - 1'b1;
    end
  end

  // ===========================================================================
  // Hold register
  // ===========================================================================

  wire lv_crit_sat0 = lv_crit_do0 && (lv_crit_miss0 == MISS_MAX);
  wire lv_crit_sat1 = lv_crit_do1 && (lv_crit_miss1 == MISS_MAX);
  wire lv_crit_take = !lv_crit_hold_valid_q && (lv_crit_sat0 || lv_crit_sat1);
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
      lv_crit_hold_sent_q <= 1'b0;
      lv_crit_hold_idx_q <= lv_crit_sat0 ? lv_crit_idx0 : lv_crit_idx1;
      lv_crit_hold_pc_q <= lv_crit_sat0 ? lv_crit_pc_q[0+:LV_VA_W] : lv_crit_pc_q[LV_VA_W+:LV_VA_W];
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

  wire [CRIT_N-1:0] lv_crit_wr1 = lv_crit_do1 ? (ONE << lv_crit_idx1) : {CRIT_N{1'b0}};
  wire [CRIT_N-1:0] lv_crit_wr0 = lv_crit_do0 ? (ONE << lv_crit_idx0) : {CRIT_N{1'b0}};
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
        if (lv_crit_wr1[i]) begin
          lv_crit_valid_q[i] <= 1'b1;
          lv_crit_tag_q[i*TAG_W+:TAG_W] <= lv_crit_tag1;
          lv_crit_util_q[i*UTIL_W+:UTIL_W] <= lv_crit_util1;
          lv_crit_miss_q[i*MISS_W+:MISS_W] <= lv_crit_clear ? {MISS_W{1'b0}} : lv_crit_miss1;
        end else if (lv_crit_wr0[i]) begin
          lv_crit_valid_q[i] <= 1'b1;
          lv_crit_tag_q[i*TAG_W+:TAG_W] <= lv_crit_tag0;
          lv_crit_util_q[i*UTIL_W+:UTIL_W] <= lv_crit_util0;
          lv_crit_miss_q[i*MISS_W+:MISS_W] <= lv_crit_clear ? {MISS_W{1'b0}} : lv_crit_miss0;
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
