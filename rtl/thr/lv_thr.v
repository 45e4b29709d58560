// =============================================================================
// lv_thr.v : predication throttle over alternating epochs
// =============================================================================

module lv_thr (
    clk,
    rst_n,
    lv_ret_valid,
    lv_ret_false_path,
    lv_pred_new_valid,
    lv_pred_new_entry,
    lv_pred_inv_valid,
    lv_pred_inv_entry,
    lv_ctl_epoch_len,
    lv_ctl_thr_shift,
    lv_ctl_thr_period,
    lv_thr_allow,
    lv_thr_moves
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_pred.vh"
  `include "lv_ctl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_N = 1 << LV_PRED_IDX_W;
  localparam INV_W = 4;
  localparam CYC_W = 18;
  localparam PRE_W = 4;
  localparam INST_W = 17;
  localparam PAIR_W = LV_CTL_THR_PERIOD_MAX;
  localparam CNT_W = 3;
  localparam MOVE_W = 6;
  localparam EPOCH_BASE_W = 12;
  localparam [INV_W-1:0] INV_MAX = {INV_W{1'b1}};
  localparam [CYC_W-1:0] CYC_MAX = {CYC_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire [LV_RET_N-1:0] lv_ret_valid;
  input wire [LV_RET_N-1:0] lv_ret_false_path;
  input wire lv_pred_new_valid;
  input wire [LV_PRED_IDX_W-1:0] lv_pred_new_entry;
  input wire lv_pred_inv_valid;
  input wire [LV_PRED_IDX_W-1:0] lv_pred_inv_entry;
  input wire [LV_CTL_EPOCH_W-1:0] lv_ctl_epoch_len;
  input wire [LV_CTL_THR_SHIFT_W-1:0] lv_ctl_thr_shift;
  input wire [LV_CTL_THR_PERIOD_W-1:0] lv_ctl_thr_period;

  output reg [ENT_N-1:0] lv_thr_allow;
  output reg [MOVE_W-1:0] lv_thr_moves;

  integer i;

  // ===========================================================================
  // Registered inputs
  // ===========================================================================

  reg [CNT_W-1:0] lv_thr_ret;
  reg [CNT_W-1:0] lv_thr_ret_q;
  reg lv_thr_new_q;
  reg [LV_PRED_IDX_W-1:0] lv_thr_new_entry_q;
  reg lv_thr_inc_q;
  reg [LV_PRED_IDX_W-1:0] lv_thr_inc_entry_q;

  always @(*) begin
    lv_thr_ret = {CNT_W{1'b0}};
    for (i = 0; i < LV_RET_N; i = i + 1) begin
      lv_thr_ret = lv_thr_ret + {{(CNT_W - 1) {1'b0}}, lv_ret_valid[i] && !lv_ret_false_path[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_thr_ret_q       <= {CNT_W{1'b0}};
      lv_thr_new_q       <= 1'b0;
      lv_thr_new_entry_q <= {LV_PRED_IDX_W{1'b0}};
      lv_thr_inc_q       <= 1'b0;
      lv_thr_inc_entry_q <= {LV_PRED_IDX_W{1'b0}};
    end else begin
      lv_thr_ret_q       <= lv_thr_ret;
      lv_thr_new_q       <= lv_pred_new_valid;
      lv_thr_new_entry_q <= lv_pred_new_entry;
      lv_thr_inc_q       <= lv_pred_inv_valid;
      lv_thr_inc_entry_q <= lv_pred_inv_entry;
    end
  end

  // ===========================================================================
  // Epoch counters
  // ===========================================================================

  reg lv_thr_phase_q;
  reg [LV_CTL_EPOCH_W-1:0] lv_thr_code_q;
  reg [INST_W-1:0] lv_thr_inst_q;
  reg [PRE_W-1:0] lv_thr_pre_q;
  reg [CYC_W-1:0] lv_thr_cyc_q;
  reg [CYC_W-1:0] lv_thr_off_q;
  reg [CYC_W-1:0] lv_thr_on_q;
  reg lv_thr_go_q;

  wire [INST_W-1:0] lv_thr_inst_sum = lv_thr_inst_q + {{(INST_W - CNT_W) {1'b0}}, lv_thr_ret_q};
  wire [INST_W-1:0] lv_thr_len = {{(INST_W - 1) {1'b0}}, 1'b1} << (EPOCH_BASE_W + lv_thr_code_q);
  wire lv_thr_end = (lv_thr_inst_sum >= lv_thr_len);

  // The prescaler wraps at 2^code, so a code of 0 ticks every cycle
  wire [PRE_W-1:0] lv_thr_pre_mask = ~({PRE_W{1'b1}} << lv_thr_code_q);
  wire [PRE_W-1:0] lv_thr_pre_inc = (lv_thr_pre_q + 1'b1) & lv_thr_pre_mask;
  wire lv_thr_tick = (lv_thr_pre_inc == {PRE_W{1'b0}});
  wire [CYC_W-1:0] lv_thr_cyc_next = (lv_thr_tick && (lv_thr_cyc_q != CYC_MAX)) ? lv_thr_cyc_q + 1'b1 : lv_thr_cyc_q;

  wire [LV_CTL_EPOCH_W-1:0] lv_thr_code_new = (lv_ctl_epoch_len > LV_CTL_EPOCH_MAX) ?
      LV_CTL_EPOCH_MAX[LV_CTL_EPOCH_W-1:0] : lv_ctl_epoch_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_thr_phase_q <= 1'b0;
      lv_thr_code_q  <= LV_CTL_EPOCH_RST[LV_CTL_EPOCH_W-1:0];
      lv_thr_inst_q  <= {INST_W{1'b0}};
      lv_thr_pre_q   <= {PRE_W{1'b0}};
      lv_thr_cyc_q   <= {CYC_W{1'b0}};
      lv_thr_off_q   <= {CYC_W{1'b0}};
      lv_thr_on_q    <= {CYC_W{1'b0}};
      lv_thr_go_q    <= 1'b0;
    end else if (lv_thr_end) begin
      lv_thr_phase_q <= !lv_thr_phase_q;
      lv_thr_code_q  <= lv_thr_code_new;
      lv_thr_inst_q  <= {INST_W{1'b0}};
      lv_thr_pre_q   <= {PRE_W{1'b0}};
      lv_thr_cyc_q   <= {CYC_W{1'b0}};
      if (lv_thr_phase_q) lv_thr_on_q <= lv_thr_cyc_next;
      else lv_thr_off_q <= lv_thr_cyc_next;
      lv_thr_go_q <= lv_thr_phase_q;
    end else begin
      // The length follows the register until the epoch counts its first micro-op, so a
      // write after reset already sets the first epoch
      if (lv_thr_inst_q == {INST_W{1'b0}}) lv_thr_code_q <= lv_thr_code_new;
      lv_thr_inst_q <= lv_thr_inst_sum;
      lv_thr_pre_q  <= lv_thr_pre_inc;
      lv_thr_cyc_q  <= lv_thr_cyc_next;
      lv_thr_go_q   <= 1'b0;
    end
  end

  // ===========================================================================
  // Pair verdict
  // ===========================================================================

  reg lv_thr_cmp_q;
  reg lv_thr_bad_q;
  reg lv_thr_good_q;
  reg lv_thr_reset_q;
  reg [PAIR_W-1:0] lv_thr_pairs_q;

  wire [LV_CTL_THR_SHIFT_W-1:0] lv_thr_shift = (lv_ctl_thr_shift == {LV_CTL_THR_SHIFT_W{1'b0}}) ?
      LV_CTL_THR_SHIFT_MIN[LV_CTL_THR_SHIFT_W-1:0] : lv_ctl_thr_shift;
  wire [LV_CTL_THR_PERIOD_W-1:0] lv_thr_period = (lv_ctl_thr_period == {LV_CTL_THR_PERIOD_W{1'b0}}) ?
      LV_CTL_THR_PERIOD_MIN[LV_CTL_THR_PERIOD_W-1:0] : lv_ctl_thr_period;

  // The margin is registered every cycle, so the verdict uses the shift of the cycle before
  reg [CYC_W-1:0] lv_thr_margin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_thr_margin_q <= {CYC_W{1'b0}};
    end else begin
      lv_thr_margin_q <= lv_thr_off_q >> lv_thr_shift;
    end
  end

  wire [CYC_W:0] lv_thr_high = {1'b0, lv_thr_off_q} + {1'b0, lv_thr_margin_q};
  wire [CYC_W-1:0] lv_thr_low = lv_thr_off_q - lv_thr_margin_q;
  wire lv_thr_on_sat = (lv_thr_on_q == CYC_MAX);
  wire lv_thr_off_sat = (lv_thr_off_q == CYC_MAX);
  wire lv_thr_bad = lv_thr_on_sat ? !lv_thr_off_sat : ({1'b0, lv_thr_on_q} > lv_thr_high);
  wire lv_thr_good = !lv_thr_on_sat && (lv_thr_on_q < lv_thr_low);

  wire [PAIR_W-1:0] lv_thr_pairs_inc = lv_thr_pairs_q + 1'b1;
  wire [PAIR_W:0] lv_thr_pairs_len = {{PAIR_W{1'b0}}, 1'b1} << lv_thr_period;
  wire lv_thr_reset = ({1'b0, lv_thr_pairs_inc} >= lv_thr_pairs_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_thr_cmp_q   <= 1'b0;
      lv_thr_bad_q   <= 1'b0;
      lv_thr_good_q  <= 1'b0;
      lv_thr_reset_q <= 1'b0;
      lv_thr_pairs_q <= {PAIR_W{1'b0}};
    end else begin
      lv_thr_cmp_q <= lv_thr_go_q;
      if (lv_thr_go_q) begin
        lv_thr_bad_q   <= lv_thr_bad && !lv_thr_reset;
        lv_thr_good_q  <= lv_thr_good && !lv_thr_reset;
        lv_thr_reset_q <= lv_thr_reset;
        lv_thr_pairs_q <= lv_thr_reset ? {PAIR_W{1'b0}} : lv_thr_pairs_inc;
      end else begin
        lv_thr_bad_q   <= 1'b0;
        lv_thr_good_q  <= 1'b0;
        lv_thr_reset_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Entry states
  // ===========================================================================

  reg [ENT_N*LV_THR_W-1:0] lv_thr_state_q;
  reg [ENT_N*INV_W-1:0] lv_thr_inv_q;
  reg [ENT_N*LV_THR_W-1:0] lv_thr_state;
  reg [ENT_N*INV_W-1:0] lv_thr_inv;
  reg [ENT_N-1:0] lv_thr_moved;
  reg [LV_THR_W-1:0] lv_thr_cur;
  reg [LV_THR_W-1:0] lv_thr_nxt;
  reg [INV_W-1:0] lv_thr_count;

  always @(*) begin
    for (i = 0; i < ENT_N; i = i + 1) begin
      lv_thr_cur   = lv_thr_state_q[i*LV_THR_W+:LV_THR_W];
      lv_thr_nxt   = lv_thr_cur;
      lv_thr_count = lv_thr_inv_q[i*INV_W+:INV_W];

      // Step of the pair verdict
      if (lv_thr_count == INV_MAX) begin
        if (lv_thr_bad_q) begin
          case (lv_thr_cur)
            LV_THR_NEUTRAL: lv_thr_nxt = LV_THR_LBAD;
            LV_THR_LGOOD:   lv_thr_nxt = LV_THR_NEUTRAL;
            LV_THR_LBAD:    lv_thr_nxt = LV_THR_BAD;
            default:        lv_thr_nxt = lv_thr_cur;
          endcase
        end else if (lv_thr_good_q) begin
          case (lv_thr_cur)
            LV_THR_NEUTRAL: lv_thr_nxt = LV_THR_LGOOD;
            LV_THR_LGOOD:   lv_thr_nxt = LV_THR_GOOD;
            LV_THR_LBAD:    lv_thr_nxt = LV_THR_NEUTRAL;
            default:        lv_thr_nxt = lv_thr_cur;
          endcase
        end
      end
      lv_thr_moved[i] = (lv_thr_nxt != lv_thr_cur) && !(lv_thr_new_q && (lv_thr_new_entry_q == i[LV_PRED_IDX_W-1:0]));
      if (lv_thr_reset_q) lv_thr_nxt = LV_THR_NEUTRAL;

      // Involvement, cleared by each pair and counting on from there
      if (lv_thr_cmp_q) lv_thr_count = {INV_W{1'b0}};
      if (lv_thr_inc_q && (lv_thr_inc_entry_q == i[LV_PRED_IDX_W-1:0]) && (lv_thr_count != INV_MAX)) begin
        lv_thr_count = lv_thr_count + 1'b1;
      end

      // A new entry starts over
      if (lv_thr_new_q && (lv_thr_new_entry_q == i[LV_PRED_IDX_W-1:0])) begin
        lv_thr_nxt   = LV_THR_NEUTRAL;
        lv_thr_count = {INV_W{1'b0}};
      end

      lv_thr_state[i*LV_THR_W+:LV_THR_W] = lv_thr_nxt;
      lv_thr_inv[i*INV_W+:INV_W] = lv_thr_count;
    end
  end

  // Allow follows the next state and phase
  wire lv_thr_phase_next = lv_thr_end ? !lv_thr_phase_q : lv_thr_phase_q;
  reg [ENT_N-1:0] lv_thr_allow_next;

  always @(*) begin
    for (i = 0; i < ENT_N; i = i + 1) begin
      if (lv_thr_phase_next)
        lv_thr_allow_next[i] = (lv_thr_state[i*LV_THR_W+:LV_THR_W] != LV_THR_BAD);
      else lv_thr_allow_next[i] = (lv_thr_state[i*LV_THR_W+:LV_THR_W] == LV_THR_GOOD);
    end
  end

  reg [MOVE_W-1:0] lv_thr_move_cnt;

  always @(*) begin
    lv_thr_move_cnt = {MOVE_W{1'b0}};
    for (i = 0; i < ENT_N; i = i + 1) begin
      lv_thr_move_cnt = lv_thr_move_cnt + {{(MOVE_W - 1) {1'b0}}, lv_thr_moved[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_thr_state_q <= {(ENT_N * LV_THR_W) {1'b0}};
      lv_thr_inv_q   <= {(ENT_N * INV_W) {1'b0}};
      lv_thr_allow   <= {ENT_N{1'b0}};
      lv_thr_moves   <= {MOVE_W{1'b0}};
    end else begin
      lv_thr_state_q <= lv_thr_state;
      lv_thr_inv_q   <= lv_thr_inv;
      lv_thr_allow   <= lv_thr_allow_next;
      lv_thr_moves   <= lv_thr_move_cnt;
    end
  end

endmodule
