// =============================================================================
// lv_csr.v : control registers and performance counters
// =============================================================================

module lv_csr (
    clk,
    rst_n,
    lv_csr_req_valid,
    lv_csr_req_ready,
    lv_csr_req_addr,
    lv_csr_req_write,
    lv_csr_req_wdata,
    lv_csr_resp_valid,
    lv_csr_resp_rdata,
    lv_csr_resp_err,
    lv_ctl_pred_en,
    lv_ctl_body_max,
    lv_ctl_learn_win,
    lv_ctl_crit_win,
    lv_ctl_epoch_len,
    lv_ctl_thr_shift,
    lv_ctl_thr_period,
    lv_ctl_uopc_en,
    lv_evt_dispatch,
    lv_evt_retire,
    lv_evt_fetch,
    lv_evt_mis_cond,
    lv_evt_mis_ind,
    lv_evt_mis_ret,
    lv_evt_rdr_be,
    lv_evt_rdr_res,
    lv_evt_rdr_pd,
    lv_evt_rdr_p2,
    lv_evt_rdr_p1,
    lv_evt_flush,
    lv_evt_ic_miss,
    lv_evt_ic_pf,
    lv_evt_itlb_miss,
    lv_evt_stall_be,
    lv_evt_stall_preg,
    lv_evt_stall_ckpt,
    lv_evt_stall_gtag,
    lv_evt_rgn_open,
    lv_evt_rgn_close,
    lv_evt_rgn_div,
    lv_evt_false_path,
    lv_evt_flush_avoid,
    lv_evt_thr_move,
    lv_evt_uc_hit,
    lv_evt_uc_miss,
    lv_evt_uc_blk_cache,
    lv_evt_uc_blk_fetch,
    lv_evt_uc_build,
    lv_evt_uc_drop,
    lv_evt_uc_inval
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_ctl.vh"
  `include "lv_csr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = LV_CSR_DATA_W / 2;
  localparam INC_W = LV_CSR_CNT_INC_W;
  localparam CLAMP_W = 8;
  localparam HI_W = HALF_W;

  `include "lv_pc_inc.vh"

  input wire clk;
  input wire rst_n;

  input wire lv_csr_req_valid;
  output reg lv_csr_req_ready;
  input wire [LV_CSR_ADDR_W-1:0] lv_csr_req_addr;
  input wire lv_csr_req_write;
  input wire [LV_CSR_DATA_W-1:0] lv_csr_req_wdata;
  output reg lv_csr_resp_valid;
  output reg [LV_CSR_DATA_W-1:0] lv_csr_resp_rdata;
  output reg lv_csr_resp_err;

  output reg lv_ctl_pred_en;
  output reg [LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;
  output reg [LV_CTL_LEARN_WIN_W-1:0] lv_ctl_learn_win;
  output reg [LV_CTL_CRIT_WIN_W-1:0] lv_ctl_crit_win;
  output reg [LV_CTL_EPOCH_W-1:0] lv_ctl_epoch_len;
  output reg [LV_CTL_THR_SHIFT_W-1:0] lv_ctl_thr_shift;
  output reg [LV_CTL_THR_PERIOD_W-1:0] lv_ctl_thr_period;
  output reg lv_ctl_uopc_en;

  input wire [LV_CSR_EVT_UOP_W-1:0] lv_evt_dispatch;
  input wire [LV_CSR_EVT_UOP_W-1:0] lv_evt_retire;
  input wire lv_evt_fetch;
  input wire lv_evt_mis_cond;
  input wire lv_evt_mis_ind;
  input wire lv_evt_mis_ret;
  input wire lv_evt_rdr_be;
  input wire lv_evt_rdr_res;
  input wire lv_evt_rdr_pd;
  input wire lv_evt_rdr_p2;
  input wire lv_evt_rdr_p1;
  input wire lv_evt_flush;
  input wire lv_evt_ic_miss;
  input wire lv_evt_ic_pf;
  input wire lv_evt_itlb_miss;
  input wire lv_evt_stall_be;
  input wire lv_evt_stall_preg;
  input wire lv_evt_stall_ckpt;
  input wire lv_evt_stall_gtag;
  input wire lv_evt_rgn_open;
  input wire lv_evt_rgn_close;
  input wire lv_evt_rgn_div;
  input wire [LV_CSR_EVT_UOP_W-1:0] lv_evt_false_path;
  input wire lv_evt_flush_avoid;
  input wire [LV_CSR_CNT_INC_W-1:0] lv_evt_thr_move;
  input wire lv_evt_uc_hit;
  input wire lv_evt_uc_miss;
  input wire [LV_CSR_EVT_UOP_W-1:0] lv_evt_uc_blk_cache;
  input wire [LV_CSR_EVT_UOP_W-1:0] lv_evt_uc_blk_fetch;
  input wire lv_evt_uc_build;
  input wire lv_evt_uc_drop;
  input wire lv_evt_uc_inval;

  // ===========================================================================
  // Request stage
  // ===========================================================================

  reg lv_csr_req_q;
  reg [LV_CSR_ADDR_W-1:0] lv_csr_addr_q;
  reg lv_csr_write_q;
  reg [LV_CSR_DATA_W-1:0] lv_csr_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_csr_req_ready <= 1'b0;
      lv_csr_req_q     <= 1'b0;
      lv_csr_addr_q    <= {LV_CSR_ADDR_W{1'b0}};
      lv_csr_write_q   <= 1'b0;
      lv_csr_wdata_q   <= {LV_CSR_DATA_W{1'b0}};
    end else begin
      lv_csr_req_ready <= 1'b1;
      lv_csr_req_q     <= lv_csr_req_valid && lv_csr_req_ready;
      lv_csr_addr_q    <= lv_csr_req_addr;
      lv_csr_write_q   <= lv_csr_req_write;
      lv_csr_wdata_q   <= lv_csr_req_wdata;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  localparam [LV_CSR_ADDR_W-1:0] CNT_END = LV_CSR_CNT_BASE + LV_CSR_CNT_N;

  wire lv_csr_ctl_hit = (lv_csr_addr_q < LV_CSR_CTL_N);
  wire lv_csr_cnt_hit = (lv_csr_addr_q >= LV_CSR_CNT_BASE) && (lv_csr_addr_q < CNT_END);
  // The counter base is aligned to 256, so the index is the low address bits
  wire [LV_CSR_CNT_IDX_W-1:0] lv_csr_cnt_idx = lv_csr_addr_q[LV_CSR_CNT_IDX_W-1:0];
  wire lv_csr_wr = lv_csr_req_q && lv_csr_write_q;
  wire lv_csr_wr_ctl = lv_csr_wr && lv_csr_ctl_hit;
  wire [LV_CSR_CNT_N-1:0] lv_csr_wr_cnt = (lv_csr_wr && lv_csr_cnt_hit) ?
      ({{(LV_CSR_CNT_N - 1) {1'b0}}, 1'b1} << lv_csr_cnt_idx) : {LV_CSR_CNT_N{1'b0}};

  // ===========================================================================
  // Control registers
  // ===========================================================================

  // Clamp of a written value to the legal range of its field
  function [CLAMP_W-1:0] clamp;
    input [LV_CSR_DATA_W-1:0] value;
    input [CLAMP_W-1:0] low;
    input [CLAMP_W-1:0] high;
    begin
      if (value < {{(LV_CSR_DATA_W - CLAMP_W) {1'b0}}, low}) clamp = low;
      else if (value > {{(LV_CSR_DATA_W - CLAMP_W) {1'b0}}, high}) clamp = high;
      else clamp = value[CLAMP_W-1:0];
    end
  endfunction

  // Each field keeps only its own low bits of the eight-bit clamp
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CLAMP_W-1:0] lv_csr_body_max = clamp(
      lv_csr_wdata_q, LV_CTL_BODY_MAX_MIN, LV_CTL_BODY_MAX_MAX
  );
  wire [CLAMP_W-1:0] lv_csr_learn_win = clamp(
      lv_csr_wdata_q, LV_CTL_LEARN_WIN_MIN, LV_CTL_LEARN_WIN_MAX
  );
  wire [CLAMP_W-1:0] lv_csr_crit_win = clamp(
      lv_csr_wdata_q, LV_CTL_CRIT_WIN_MIN, LV_CTL_CRIT_WIN_MAX
  );
  wire [CLAMP_W-1:0] lv_csr_epoch_len = clamp(lv_csr_wdata_q, LV_CTL_EPOCH_MIN, LV_CTL_EPOCH_MAX);
  wire [CLAMP_W-1:0] lv_csr_thr_shift = clamp(
      lv_csr_wdata_q, LV_CTL_THR_SHIFT_MIN, LV_CTL_THR_SHIFT_MAX
  );
  wire [CLAMP_W-1:0] lv_csr_thr_period = clamp(
      lv_csr_wdata_q, LV_CTL_THR_PERIOD_MIN, LV_CTL_THR_PERIOD_MAX
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ctl_pred_en    <= LV_CTL_PRED_EN_RST;
      lv_ctl_body_max   <= LV_CTL_BODY_MAX_RST[LV_CTL_BODY_MAX_W-1:0];
      lv_ctl_learn_win  <= LV_CTL_LEARN_WIN_RST[LV_CTL_LEARN_WIN_W-1:0];
      lv_ctl_crit_win   <= LV_CTL_CRIT_WIN_RST[LV_CTL_CRIT_WIN_W-1:0];
      lv_ctl_epoch_len  <= LV_CTL_EPOCH_RST[LV_CTL_EPOCH_W-1:0];
      lv_ctl_thr_shift  <= LV_CTL_THR_SHIFT_RST[LV_CTL_THR_SHIFT_W-1:0];
      lv_ctl_thr_period <= LV_CTL_THR_PERIOD_RST[LV_CTL_THR_PERIOD_W-1:0];
      lv_ctl_uopc_en    <= LV_CTL_UOPC_EN_RST;
    end else if (lv_csr_wr_ctl) begin
      case (lv_csr_addr_q)
        LV_CSR_CTL_PRED_EN:    lv_ctl_pred_en <= lv_csr_wdata_q[0];
        LV_CSR_CTL_BODY_MAX:   lv_ctl_body_max <= lv_csr_body_max[LV_CTL_BODY_MAX_W-1:0];
        LV_CSR_CTL_LEARN_WIN:  lv_ctl_learn_win <= lv_csr_learn_win[LV_CTL_LEARN_WIN_W-1:0];
        LV_CSR_CTL_CRIT_WIN:   lv_ctl_crit_win <= lv_csr_crit_win[LV_CTL_CRIT_WIN_W-1:0];
        LV_CSR_CTL_EPOCH_LEN:  lv_ctl_epoch_len <= lv_csr_epoch_len[LV_CTL_EPOCH_W-1:0];
        LV_CSR_CTL_THR_SHIFT:  lv_ctl_thr_shift <= lv_csr_thr_shift[LV_CTL_THR_SHIFT_W-1:0];
        LV_CSR_CTL_THR_PERIOD: lv_ctl_thr_period <= lv_csr_thr_period[LV_CTL_THR_PERIOD_W-1:0];
        default:               lv_ctl_uopc_en <= lv_csr_wdata_q[0];
      endcase
    end
  end

  // ===========================================================================
  // Event registers
  // ===========================================================================

  reg [LV_CSR_CNT_N*INC_W-1:0] lv_csr_inc;
  reg [LV_CSR_CNT_N*INC_W-1:0] lv_csr_inc_q;

  always @(*) begin
    lv_csr_inc = {(LV_CSR_CNT_N * INC_W) {1'b0}};
    lv_csr_inc[LV_CSR_CNT_CYCLES*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, 1'b1};
    lv_csr_inc[LV_CSR_CNT_DISPATCHED*INC_W+:INC_W] = {
      {(INC_W - LV_CSR_EVT_UOP_W) {1'b0}}, lv_evt_dispatch
    };
    lv_csr_inc[LV_CSR_CNT_RETIRED*INC_W+:INC_W] = {
      {(INC_W - LV_CSR_EVT_UOP_W) {1'b0}}, lv_evt_retire
    };
    lv_csr_inc[LV_CSR_CNT_FETCH*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_fetch};
    lv_csr_inc[LV_CSR_CNT_MIS_COND*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_mis_cond};
    lv_csr_inc[LV_CSR_CNT_MIS_IND*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_mis_ind};
    lv_csr_inc[LV_CSR_CNT_MIS_RET*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_mis_ret};
    lv_csr_inc[LV_CSR_CNT_RDR_BE*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rdr_be};
    lv_csr_inc[LV_CSR_CNT_RDR_RES*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rdr_res};
    lv_csr_inc[LV_CSR_CNT_RDR_PD*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rdr_pd};
    lv_csr_inc[LV_CSR_CNT_RDR_P2*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rdr_p2};
    lv_csr_inc[LV_CSR_CNT_RDR_P1*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rdr_p1};
    lv_csr_inc[LV_CSR_CNT_FLUSH*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_flush};
    lv_csr_inc[LV_CSR_CNT_IC_MISS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_ic_miss};
    lv_csr_inc[LV_CSR_CNT_IC_PREFETCH*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_ic_pf};
    lv_csr_inc[LV_CSR_CNT_ITLB_MISS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_itlb_miss};
    lv_csr_inc[LV_CSR_CNT_STALL_BE*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_stall_be};
    lv_csr_inc[LV_CSR_CNT_STALL_PREG*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_stall_preg};
    lv_csr_inc[LV_CSR_CNT_STALL_CKPT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_stall_ckpt};
    lv_csr_inc[LV_CSR_CNT_STALL_GTAG*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_stall_gtag};
    lv_csr_inc[LV_CSR_CNT_RGN_OPEN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rgn_open};
    lv_csr_inc[LV_CSR_CNT_RGN_CLOSE*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rgn_close};
    lv_csr_inc[LV_CSR_CNT_RGN_DIV*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_rgn_div};
    lv_csr_inc[LV_CSR_CNT_FALSE_PATH*INC_W+:INC_W] = {
      {(INC_W - LV_CSR_EVT_UOP_W) {1'b0}}, lv_evt_false_path
    };
    lv_csr_inc[LV_CSR_CNT_FLUSH_AVOID*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_flush_avoid};
    lv_csr_inc[LV_CSR_CNT_THR_MOVE*INC_W+:INC_W] = lv_evt_thr_move;
    lv_csr_inc[LV_CSR_CNT_UC_HIT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_uc_hit};
    lv_csr_inc[LV_CSR_CNT_UC_MISS*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_uc_miss};
    lv_csr_inc[LV_CSR_CNT_UC_BLK_CACHE*INC_W+:INC_W] = {
      {(INC_W - LV_CSR_EVT_UOP_W) {1'b0}}, lv_evt_uc_blk_cache
    };
    lv_csr_inc[LV_CSR_CNT_UC_BLK_FETCH*INC_W+:INC_W] = {
      {(INC_W - LV_CSR_EVT_UOP_W) {1'b0}}, lv_evt_uc_blk_fetch
    };
    lv_csr_inc[LV_CSR_CNT_UC_BUILD*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_uc_build};
    lv_csr_inc[LV_CSR_CNT_UC_DROP*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_uc_drop};
    lv_csr_inc[LV_CSR_CNT_UC_INVAL*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lv_evt_uc_inval};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_csr_inc_q <= {(LV_CSR_CNT_N * INC_W) {1'b0}};
    end else begin
      lv_csr_inc_q <= lv_csr_inc;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  wire [LV_CSR_CNT_N*HALF_W-1:0] lv_csr_cnt_lo_q;
  wire [LV_CSR_CNT_N*HALF_W-1:0] lv_csr_cnt_hi_q;
  wire [LV_CSR_CNT_N-1:0] lv_csr_cnt_cy_q;

  genvar g;
  generate
    for (g = 0; g < LV_CSR_CNT_N; g = g + 1) begin : g_cnt
      lv_csr_cnt u_cnt (
          .clk         (clk),
          .rst_n       (rst_n),
          .lv_cnt_inc  (lv_csr_inc_q[g*INC_W+:INC_W]),
          .lv_cnt_wr   (lv_csr_wr_cnt[g]),
          .lv_cnt_wdata(lv_csr_wdata_q),
          .lv_cnt_lo_q (lv_csr_cnt_lo_q[g*HALF_W+:HALF_W]),
          .lv_cnt_hi_q (lv_csr_cnt_hi_q[g*HALF_W+:HALF_W]),
          .lv_cnt_cy_q (lv_csr_cnt_cy_q[g])
      );
    end
  endgenerate

  // ===========================================================================
  // Read and response
  // ===========================================================================

  reg [LV_CSR_DATA_W-1:0] lv_csr_ctl_rdata;

  always @(*) begin
    lv_csr_ctl_rdata = {LV_CSR_DATA_W{1'b0}};
    case (lv_csr_addr_q)
      LV_CSR_CTL_PRED_EN:    lv_csr_ctl_rdata[0] = lv_ctl_pred_en;
      LV_CSR_CTL_BODY_MAX:   lv_csr_ctl_rdata[LV_CTL_BODY_MAX_W-1:0] = lv_ctl_body_max;
      LV_CSR_CTL_LEARN_WIN:  lv_csr_ctl_rdata[LV_CTL_LEARN_WIN_W-1:0] = lv_ctl_learn_win;
      LV_CSR_CTL_CRIT_WIN:   lv_csr_ctl_rdata[LV_CTL_CRIT_WIN_W-1:0] = lv_ctl_crit_win;
      LV_CSR_CTL_EPOCH_LEN:  lv_csr_ctl_rdata[LV_CTL_EPOCH_W-1:0] = lv_ctl_epoch_len;
      LV_CSR_CTL_THR_SHIFT:  lv_csr_ctl_rdata[LV_CTL_THR_SHIFT_W-1:0] = lv_ctl_thr_shift;
      LV_CSR_CTL_THR_PERIOD: lv_csr_ctl_rdata[LV_CTL_THR_PERIOD_W-1:0] = lv_ctl_thr_period;
      LV_CSR_CTL_UOPC_EN:    lv_csr_ctl_rdata[0] = lv_ctl_uopc_en;
      default:               lv_csr_ctl_rdata = {LV_CSR_DATA_W{1'b0}};
    endcase
  end

  // Padded to a power of two, so an index past the last counter reads zero
  localparam SEL_N = 1 << LV_CSR_CNT_IDX_W;

  wire [SEL_N*HALF_W-1:0] lv_csr_lo_pad = {
    {((SEL_N - LV_CSR_CNT_N) * HALF_W) {1'b0}}, lv_csr_cnt_lo_q
  };
  wire [SEL_N*HALF_W-1:0] lv_csr_hi_pad = {
    {((SEL_N - LV_CSR_CNT_N) * HALF_W) {1'b0}}, lv_csr_cnt_hi_q
  };
  wire [SEL_N-1:0] lv_csr_cy_pad = {{(SEL_N - LV_CSR_CNT_N) {1'b0}}, lv_csr_cnt_cy_q};
  wire [HALF_W-1:0] lv_csr_sel_lo = lv_csr_lo_pad[lv_csr_cnt_idx*HALF_W+:HALF_W];
  wire [HALF_W-1:0] lv_csr_sel_hi = lv_csr_hi_pad[lv_csr_cnt_idx*HALF_W+:HALF_W];
  wire lv_csr_sel_cy = lv_csr_cy_pad[lv_csr_cnt_idx];

  // The pending carry goes through a prefix incrementer, because a ripple over the high half
  // after the 64-way select is the longest path of the unit
  wire [HALF_W-1:0] lv_csr_sel_hi_sum = lv_csr_sel_cy ? inc_hi(lv_csr_sel_hi) : lv_csr_sel_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_csr_resp_valid <= 1'b0;
      lv_csr_resp_rdata <= {LV_CSR_DATA_W{1'b0}};
      lv_csr_resp_err   <= 1'b0;
    end else begin
      lv_csr_resp_valid <= lv_csr_req_q;
      lv_csr_resp_err   <= lv_csr_req_q && !lv_csr_ctl_hit && !lv_csr_cnt_hit;
      if (!lv_csr_req_q || lv_csr_write_q) lv_csr_resp_rdata <= {LV_CSR_DATA_W{1'b0}};
      else if (lv_csr_ctl_hit) lv_csr_resp_rdata <= lv_csr_ctl_rdata;
      else if (lv_csr_cnt_hit) lv_csr_resp_rdata <= {lv_csr_sel_hi_sum, lv_csr_sel_lo};
      else lv_csr_resp_rdata <= {LV_CSR_DATA_W{1'b0}};
    end
  end

endmodule
