// =============================================================================
// lv_hist_chk.sv : repaired history against the retained branches
// =============================================================================

`default_nettype none

module lv_hist_chk #(
    parameter int TAGE_NUM = 8
) (
    input logic clk,
    input logic rst_n,

    // Dispatch
    input logic            lv_dis_valid,
    input logic            lv_dis_ready,
    input logic [     5:0] lv_dis_slot_valid,
    input logic [6*64-1:0] lv_dis_pc,
    input logic [ 6*3-1:0] lv_dis_cfi,
    input logic [ 6*2-1:0] lv_dis_br_slot,
    input logic [     5:0] lv_dis_pred_taken,
    input logic [6*64-1:0] lv_dis_pred_target,
    input logic [     5:0] lv_dis_ckpt_valid,
    input logic [ 6*4-1:0] lv_dis_ckpt,
    input logic [ 6*2-1:0] lv_dis_role,

    // Resolution
    input logic [     1:0] lv_res_valid,
    input logic [ 2*4-1:0] lv_res_ckpt,
    input logic [     1:0] lv_res_taken,
    input logic [2*64-1:0] lv_res_target,
    input logic [     1:0] lv_res_mispredict,
    input logic [     1:0] lv_res_diverged,

    // Retirement
    input logic [     5:0] lv_ret_valid,
    input logic [6*64-1:0] lv_ret_pc,
    input logic [ 6*3-1:0] lv_ret_cfi,
    input logic [ 6*2-1:0] lv_ret_br_slot,
    input logic [     5:0] lv_ret_taken,
    input logic [6*64-1:0] lv_ret_target,
    input logic [     5:0] lv_ret_false_path,
    input logic [ 6*2-1:0] lv_ret_role,

    // Back-end redirect
    input logic lv_bred_valid,

    // Observed history state
    input logic [  2047:0] lv_spec_ghr,
    input logic [    10:0] lv_spec_ptr,
    input logic [    15:0] lv_spec_path,
    input logic [8*33-1:0] lv_spec_fold,
    input logic [  2047:0] lv_cmt_ghr,
    input logic [    10:0] lv_cmt_ptr,
    input logic [    15:0] lv_cmt_path
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_tage_hist.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int HIST_N = LV_GHR_MAX_LEN;
  localparam int TAG2_W = LV_TAGE_TAG_W - 1;

  // A checkpoint holds the buffer pointer, not the bits, so a repair is exact
  // only while fewer than EXACT_SHIFTS bits were shifted after the checkpoint.
  // The shift count is bounded by the conditional branches alive at or after
  // the resolved one, plus the bits not yet dispatched: two per FTQ entry, one
  // in the dispatch register and two older slots of the resolved block.
  // Past EXACT_SHIFTS only the newest LV_GHR_N minus the bound bits are
  // compared, and the folded copies go unchecked until the next back-end
  // redirect. The path history is a register restored whole.
  localparam int EXACT_SHIFTS = LV_GHR_N - HIST_N;
  localparam int UNSEEN_SHIFTS = 2 * LV_FTQ_N + 1 + 2;

  typedef logic [HIST_N-1:0] lv_hist_t;

  // Dispatched control-flow micro-op, oldest at the front
  typedef struct {
    logic [63:0] pc;
    bit          cond;
    logic [1:0]  slot;
    bit          shifts;
    bit          dir;
    bit          path_upd;
    logic [63:0] target;
    bit          ckpt_valid;
    logic [3:0]  ckpt;
    int unsigned reach;
    bit          guard;
  } lv_br_t;

  // ===========================================================================
  // Reference functions
  // ===========================================================================

  function automatic logic [15:0] path_step(input logic [15:0] path, input logic [15:0] target);
    return {path[14:0], path[15]} ^ target;
  endfunction

  // Newest HIST_N bits of a circular buffer, age 0 in bit 0
  function automatic lv_hist_t newest(input logic [2047:0] ghr, input logic [10:0] ptr);
    logic [4095:0] twice;
    twice = {ghr, ghr} >> ptr;
    return twice[HIST_N-1:0];
  endfunction

  function automatic int hist_len(input int component);
    logic [LV_TAGE_MAX*LV_TAGE_LEN_W-1:0] row;
    case (TAGE_NUM)
      2: row = LV_TAGE_LEN_2;
      3: row = LV_TAGE_LEN_3;
      4: row = LV_TAGE_LEN_4;
      5: row = LV_TAGE_LEN_5;
      6: row = LV_TAGE_LEN_6;
      7: row = LV_TAGE_LEN_7;
      default: row = LV_TAGE_LEN_8;
    endcase
    return int'(row[component*LV_TAGE_LEN_W+:LV_TAGE_LEN_W]);
  endfunction

  // Bit age goes to bit age % width, so the window is folded a word of the
  // fold's width at a time
  function automatic logic [11:0] fold(input lv_hist_t hist, input int len, input int width);
    logic [11:0] value;
    logic [11:0] word;
    lv_hist_t    rest;
    rest  = hist & age_mask(len);
    word  = ~(12'hfff << width);
    value = '0;
    for (int base = 0; base < len; base += width) begin
      value ^= rest[11:0] & word;
      rest = rest >> width;
    end
    return value;
  endfunction

  // Folded copies of every component, unused components zero
  function automatic logic [8*33-1:0] fold_all(input lv_hist_t hist);
    logic [8*33-1:0] folds;
    logic [11:0] index;
    logic [11:0] tag1;
    logic [11:0] tag2;
    int len;
    folds = '0;
    for (int comp = 0; comp < TAGE_NUM; comp++) begin
      len = hist_len(comp);
      index = fold(hist, len, LV_TAGE_IDX_W);
      tag1 = fold(hist, len, LV_TAGE_TAG_W);
      tag2 = fold(hist, len, TAG2_W);
      folds[comp*33+:LV_TAGE_IDX_W] = index[LV_TAGE_IDX_W-1:0];
      folds[comp*33+LV_TAGE_IDX_W+:LV_TAGE_TAG_W] = tag1;
      folds[comp*33+LV_TAGE_IDX_W+LV_TAGE_TAG_W+:TAG2_W] = tag2[TAG2_W-1:0];
    end
    return folds;
  endfunction

  // Folds of components whose whole window lies inside the exact bits
  function automatic logic [8*33-1:0] fold_mask(input int window);
    logic [8*33-1:0] mask;
    mask = '0;
    for (int comp = 0; comp < LV_TAGE_MAX; comp++) begin
      if (comp >= TAGE_NUM || hist_len(comp) <= window) mask[comp*33+:33] = '1;
    end
    return mask;
  endfunction

  function automatic lv_hist_t age_mask(input int window);
    lv_hist_t ones;
    ones = '1;
    if (window <= 0) return '0;
    if (window >= HIST_N) return ones;
    return ~(ones << window);
  endfunction

  function automatic int first_age(input lv_hist_t diff);
    for (int age = 0; age < HIST_N; age++) if (diff[age]) return age;
    return -1;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  lv_br_t                 lv_br_q              [$];
  lv_hist_t               lv_cmt_hist_q;
  logic        [    15:0] lv_cmt_path_q;
  lv_hist_t               lv_base_hist_q;
  logic        [    15:0] lv_base_path_q;
  longint                 lv_cycle_q;
  int                     lv_exact_q;
  bit                     lv_fold_exact_q;
  bit                     lv_track_err_q;
  string                  lv_track_msg_q;

  // Back-end restore, bits in cycle 2 and folds in cycle 3
  bit                     lv_bred_wait_q;
  bit                     lv_bred_due_q;
  bit                     lv_bred_fold_due_q;
  lv_hist_t               lv_bred_hist_q;
  logic        [    15:0] lv_bred_path_q;
  logic        [8*33-1:0] lv_bred_fold_q;

  // Resolution repair, applied in cycle 1 and checked in cycle 2
  bit                     lv_res_pend_q;
  bit                     lv_res_due_q;
  lv_hist_t               lv_res_pend_hist_q;
  lv_hist_t               lv_res_hist_q;
  logic        [    15:0] lv_res_pend_path_q;
  logic        [    15:0] lv_res_path_q;
  logic        [8*33-1:0] lv_res_pend_fold_q;
  logic        [8*33-1:0] lv_res_fold_q;
  logic        [8*33-1:0] lv_res_pend_fmask_q;
  logic        [8*33-1:0] lv_res_fmask_q;
  int                     lv_res_pend_window_q;
  int                     lv_res_window_q;
  int                     lv_res_pend_ckpt_q;
  int                     lv_res_ckpt_q;
  logic        [     1:0] lv_res_pend_kind_q;
  logic        [     1:0] lv_res_kind_q;
  bit                     lv_res_pend_guard_q;
  bit                     lv_res_guard_q;

  // Counts for the end-of-run line
  int unsigned            lv_bred_checks_q;
  int unsigned            lv_res_checks_q;
  int unsigned            lv_res_full_checks_q;
  int unsigned            lv_res_deepest_q;
  int unsigned            lv_res_kind_checks_q [4];
  int unsigned            lv_res_guard_checks_q;

  logic        [     1:0] lv_res_flush;
  logic                   lv_any_flush;
  logic                   lv_xfer;

  assign lv_res_flush = lv_res_valid & (lv_res_mispredict | lv_res_diverged);
  assign lv_any_flush = lv_bred_valid || (lv_res_flush != 2'b00);
  assign lv_xfer      = lv_dis_valid && lv_dis_ready && !lv_any_flush;

  function automatic int find_ckpt(input logic [3:0] ckpt);
    int found;
    found = -1;
    foreach (lv_br_q[i]) if (lv_br_q[i].ckpt_valid && lv_br_q[i].ckpt == ckpt) found = i;
    return found;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_br_q.delete();
      lv_cmt_hist_q        <= '0;
      lv_cmt_path_q        <= '0;
      lv_base_hist_q       <= '0;
      lv_base_path_q       <= '0;
      lv_cycle_q           <= 0;
      lv_exact_q           <= HIST_N;
      lv_fold_exact_q      <= 1'b1;
      lv_track_err_q       <= 1'b0;
      lv_bred_wait_q       <= 1'b0;
      lv_bred_due_q        <= 1'b0;
      lv_bred_fold_due_q   <= 1'b0;
      lv_res_pend_q        <= 1'b0;
      lv_res_due_q         <= 1'b0;
      lv_res_pend_guard_q  <= 1'b0;
      lv_res_guard_q       <= 1'b0;
      lv_bred_checks_q     <= 0;
      lv_res_checks_q      <= 0;
      lv_res_full_checks_q <= 0;
      lv_res_deepest_q     <= 0;
      lv_res_kind_checks_q <= '{default: 0};
      lv_res_guard_checks_q <= 0;
    end else begin
      lv_hist_t           hist;
      logic        [15:0] path;
      lv_hist_t           base_hist;
      logic        [15:0] base_path;
      int                 exact;
      bit                 fold_exact;
      int                 winner;
      int                 found;
      int                 distance;
      int                 window;
      int unsigned        younger;
      lv_br_t             entry;
      logic        [ 2:0] cfi;

      lv_cycle_q     <= lv_cycle_q + 1;
      lv_track_err_q <= 1'b0;
      exact      = lv_exact_q;
      fold_exact = lv_fold_exact_q;

      // Retirement into the committed history and the speculative base.
      // A repair starts from the base, which keeps every retired micro-op as
      // the front end shifted it, false-path body branches and a jumper's
      // substituted target included. The committed copy leaves those out, so
      // the two differ after a region until the next back-end redirect.
      hist       = lv_cmt_hist_q;
      path       = lv_cmt_path_q;
      base_hist  = lv_base_hist_q;
      base_path  = lv_base_path_q;
      for (int slot = 0; slot < LV_RET_N; slot++) begin
        if (lv_ret_valid[slot]) begin
          cfi = lv_ret_cfi[slot*3+:3];
          if (cfi != LV_CFI_NONE) begin
            if (lv_br_q.size() == 0 || lv_br_q[0].pc != lv_ret_pc[slot*64+:64]) begin
              lv_track_err_q <= 1'b1;
              lv_track_msg_q <= $sformatf(
                  "retired control-flow micro-op at pc 0x%h is not the oldest dispatched one",
                  lv_ret_pc[slot*64+:64]
              );
              lv_br_q.delete();
            end else begin
              entry = lv_br_q.pop_front();
              if (entry.shifts) base_hist = {base_hist[HIST_N-2:0], entry.dir};
              if (entry.path_upd) base_path = path_step(base_path, entry.target[LV_PATH_W:1]);
            end
          end
          // A false-path micro-op and a guard change neither committed copy
          if (!lv_ret_false_path[slot] && lv_ret_role[slot*2+:2] != LV_ROLE_GUARD) begin
            if (cfi == LV_CFI_BR &&
                (lv_ret_br_slot[slot*2+:2] != 2'd3 || lv_ret_taken[slot])) begin
              hist = {hist[HIST_N-2:0], lv_ret_taken[slot]};
            end
            if (cfi != LV_CFI_NONE && lv_ret_taken[slot]) begin
              path = path_step(path, lv_ret_target[slot*64+1+:LV_PATH_W]);
            end
          end
        end
      end
      lv_cmt_hist_q      <= hist;
      lv_cmt_path_q      <= path;
      lv_base_hist_q     <= base_hist;
      lv_base_path_q     <= base_path;

      // Pending checks move on, a back-end redirect cancels a pending repair
      lv_res_due_q       <= lv_res_pend_q && !lv_bred_valid;
      lv_res_hist_q      <= lv_res_pend_hist_q;
      lv_res_path_q      <= lv_res_pend_path_q;
      lv_res_fold_q      <= lv_res_pend_fold_q;
      lv_res_fmask_q     <= lv_res_pend_fmask_q;
      lv_res_window_q    <= lv_res_pend_window_q;
      lv_res_ckpt_q      <= lv_res_pend_ckpt_q;
      lv_res_kind_q      <= lv_res_pend_kind_q;
      lv_res_guard_q     <= lv_res_pend_guard_q;
      lv_res_pend_q      <= 1'b0;
      lv_bred_wait_q     <= 1'b0;
      lv_bred_due_q      <= lv_bred_wait_q && !lv_bred_valid;
      lv_bred_fold_due_q <= lv_bred_due_q && !lv_bred_valid;
      if (lv_res_due_q) lv_res_checks_q <= lv_res_checks_q + 1;
      if (lv_res_due_q)
        lv_res_kind_checks_q[lv_res_kind_q] <= lv_res_kind_checks_q[lv_res_kind_q] + 1;
      if (lv_res_due_q && lv_res_guard_q) lv_res_guard_checks_q <= lv_res_guard_checks_q + 1;
      if (lv_res_due_q && lv_res_window_q == HIST_N)
        lv_res_full_checks_q <= lv_res_full_checks_q + 1;
      if (lv_bred_due_q) lv_bred_checks_q <= lv_bred_checks_q + 1;

      // A resolution releases its checkpoint index, held by the youngest match
      if (!lv_bred_valid) begin
        for (int port = 0; port < LV_RES_N; port++) begin
          if (lv_res_valid[port] && !lv_res_flush[port]) begin
            found = find_ckpt(lv_res_ckpt[port*4+:4]);
            if (found >= 0) lv_br_q[found].ckpt_valid = 1'b0;
          end
        end
      end

      if (lv_bred_valid) begin
        // Restore from the committed copy, same-cycle retirements included
        lv_br_q.delete();
        lv_base_hist_q <= hist;
        lv_base_path_q <= path;
        exact      = HIST_N;
        fold_exact = 1'b1;
        lv_bred_wait_q <= 1'b1;
        lv_bred_hist_q <= hist;
        lv_bred_path_q <= path;
        lv_bred_fold_q <= fold_all(hist);
      end else if (lv_res_flush != 2'b00) begin
        // Flushing resolution, slot 0 before slot 1
        winner = lv_res_flush[0] ? 0 : 1;
        found  = find_ckpt(lv_res_ckpt[winner*4+:4]);
        hist   = base_hist;
        path   = base_path;
        if (found < 0) begin
          lv_track_err_q <= 1'b1;
          lv_track_msg_q <= $sformatf(
              "flushing resolution names checkpoint %0d, held by no dispatched micro-op",
              lv_res_ckpt[winner*4+:4]
          );
          lv_br_q.delete();
        end else begin
          for (int i = 0; i < found; i++) begin
            if (lv_br_q[i].shifts) hist = {hist[HIST_N-2:0], lv_br_q[i].dir};
            if (lv_br_q[i].path_upd) path = path_step(path, lv_br_q[i].target[LV_PATH_W:1]);
          end

          entry = lv_br_q[found];
          if (entry.cond) begin
            hist         = {hist[HIST_N-2:0], lv_res_taken[winner]};
            entry.shifts = 1'b1;
            entry.dir    = lv_res_taken[winner];
          end
          entry.path_upd = lv_res_taken[winner] && !entry.guard;
          entry.target   = lv_res_target[winner*64+:64];
          if (entry.path_upd) path = path_step(path, entry.target[LV_PATH_W:1]);
          entry.ckpt_valid = 1'b0;
          lv_br_q[found]   = entry;
          while (lv_br_q.size() > found + 1) void'(lv_br_q.pop_back());

          // Exact window from the shifts that may have followed the checkpoint
          distance = int'(entry.reach) + UNSEEN_SHIFTS;
          window   = (LV_GHR_N - distance < exact) ? LV_GHR_N - distance : exact;
          if (window < 0) window = 0;
          if (distance >= EXACT_SHIFTS) begin
            exact      = window;
            fold_exact = 1'b0;
          end
          if (distance > int'(lv_res_deepest_q)) lv_res_deepest_q <= distance;

          lv_res_pend_q        <= 1'b1;
          lv_res_pend_hist_q   <= hist;
          lv_res_pend_path_q   <= path;
          lv_res_pend_fold_q   <= fold_all(hist);
          lv_res_pend_fmask_q  <= fold_exact ? fold_mask(window) : '0;
          lv_res_pend_window_q <= window;
          lv_res_pend_ckpt_q   <= int'(lv_res_ckpt[winner*4+:4]);
          lv_res_pend_kind_q   <= entry.cond ? entry.slot : 2'd2;
          lv_res_pend_guard_q  <= entry.guard;
        end
      end else if (lv_xfer) begin
        // Dispatch transfer in program order
        for (int slot = 0; slot < LV_DISP_N; slot++) begin
          cfi = lv_dis_cfi[slot*3+:3];
          if (lv_dis_slot_valid[slot] && cfi != LV_CFI_NONE) begin
            entry.pc         = lv_dis_pc[slot*64+:64];
            // A guard enters neither the history nor the path, even when forced taken
            entry.cond       = (cfi == LV_CFI_BR) && (lv_dis_role[slot*2+:2] != LV_ROLE_GUARD);
            entry.slot       = lv_dis_br_slot[slot*2+:2];
            entry.shifts     = entry.cond && (entry.slot != 2'd3);
            entry.dir        = lv_dis_pred_taken[slot];
            entry.path_upd   = lv_dis_pred_taken[slot] && (lv_dis_role[slot*2+:2] != LV_ROLE_GUARD);
            entry.target     = lv_dis_pred_target[slot*64+:64];
            entry.ckpt_valid = lv_dis_ckpt_valid[slot];
            entry.ckpt       = lv_dis_ckpt[slot*4+:4];
            entry.reach      = 0;
            entry.guard      = lv_dis_role[slot*2+:2] == LV_ROLE_GUARD;
            lv_br_q.push_back(entry);
          end
        end

        // Most conditional branches ever alive at or after each checkpoint
        younger = 0;
        for (int i = lv_br_q.size() - 1; i >= 0; i--) begin
          if (lv_br_q[i].cond) younger++;
          if (lv_br_q[i].ckpt_valid && lv_br_q[i].reach < younger) lv_br_q[i].reach = younger;
        end
      end

      lv_exact_q      <= exact;
      lv_fold_exact_q <= fold_exact;
    end
  end

  // ===========================================================================
  // Observed state
  // ===========================================================================

  lv_hist_t lv_spec_seen;
  lv_hist_t lv_cmt_seen;
  lv_hist_t lv_res_diff;
  lv_hist_t lv_bred_diff;
  lv_hist_t lv_cmt_diff;

  assign lv_spec_seen = newest(lv_spec_ghr, lv_spec_ptr);
  assign lv_cmt_seen  = newest(lv_cmt_ghr, lv_cmt_ptr);
  assign lv_res_diff  = (lv_res_hist_q ^ lv_spec_seen) & age_mask(lv_res_window_q);
  assign lv_bred_diff = lv_bred_hist_q ^ lv_spec_seen;
  assign lv_cmt_diff  = lv_cmt_hist_q ^ lv_cmt_seen;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A back-end redirect in cycle 0 loads the committed copy at the end of
  // cycle 1, after the retirements of cycle 0 have passed their register, so
  // bits and path are compared in cycle 2
  a_bred_hist :
  assert property (@(posedge clk) disable iff (!rst_n) lv_bred_due_q |-> lv_bred_diff == '0)
  else
    $error("cycle %0d: restored history differs at age %0d, %0d bits expected %h seen %h",
           $sampled(lv_cycle_q), first_age($sampled(lv_bred_diff)), HIST_N,
           $sampled(lv_bred_hist_q), $sampled(lv_spec_seen));

  a_bred_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_bred_due_q |-> lv_spec_path == lv_bred_path_q)
  else
    $error("cycle %0d: restored path history expected %h seen %h", $sampled(lv_cycle_q),
           $sampled(lv_bred_path_q), $sampled(lv_spec_path));

  // The folded copies are recomputed in cycle 2 and compared in cycle 3
  a_bred_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_bred_fold_due_q |-> lv_spec_fold == lv_bred_fold_q)
  else
    $error("cycle %0d: restored folded copies expected %h seen %h", $sampled(lv_cycle_q),
           $sampled(lv_bred_fold_q), $sampled(lv_spec_fold));

  // A flushing resolution in cycle 0 reads its snapshot in cycle 0 and is
  // applied at the end of cycle 1, so it is compared in cycle 2. A back-end
  // redirect in cycle 1 cancels it.
  a_res_hist :
  assert property (@(posedge clk) disable iff (!rst_n) lv_res_due_q |-> lv_res_diff == '0)
  else
    $error("cycle %0d: repair of checkpoint %0d differs at age %0d, %0d bits expected %h seen %h",
           $sampled(lv_cycle_q), $sampled(lv_res_ckpt_q), first_age($sampled(lv_res_diff)),
           $sampled(lv_res_window_q), $sampled(lv_res_hist_q), $sampled(lv_spec_seen));

  a_res_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_res_due_q |-> lv_spec_path == lv_res_path_q)
  else
    $error("cycle %0d: path after repair of checkpoint %0d expected %h seen %h",
           $sampled(lv_cycle_q), $sampled(lv_res_ckpt_q), $sampled(lv_res_path_q),
           $sampled(lv_spec_path));

  a_res_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_res_due_q |-> ((lv_spec_fold ^ lv_res_fold_q) & lv_res_fmask_q) == '0)
  else
    $error("cycle %0d: folds after repair of checkpoint %0d expected %h seen %h, mask %h",
           $sampled(lv_cycle_q), $sampled(lv_res_ckpt_q), $sampled(lv_res_fold_q),
           $sampled(lv_spec_fold), $sampled(lv_res_fmask_q));

  // Committed copy after the retirements of every cycle. The design applies
  // a retirement a cycle after the port, so its copy is observed with the
  // registered retirements applied, as a restore reads it.
  a_cmt_hist :
  assert property (@(posedge clk) disable iff (!rst_n) lv_cmt_diff == '0)
  else
    $error("cycle %0d: committed history differs at age %0d, %0d bits expected %h seen %h",
           $sampled(lv_cycle_q), first_age($sampled(lv_cmt_diff)), HIST_N,
           $sampled(lv_cmt_hist_q), $sampled(lv_cmt_seen));

  a_cmt_path :
  assert property (@(posedge clk) disable iff (!rst_n) lv_cmt_path == lv_cmt_path_q)
  else
    $error("cycle %0d: committed path history expected %h seen %h", $sampled(lv_cycle_q),
           $sampled(lv_cmt_path_q), $sampled(lv_cmt_path));

  // The port sequence must stay consistent with the model
  a_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_track_err_q)
  else $error("cycle %0d: %s", $sampled(lv_cycle_q), lv_track_msg_q);

  // Repairs by kind of resolved micro-op
  final begin
    $display("lv_hist_chk: since reset %0d restores and %0d repairs checked, %0d over %0d bits",
             lv_bred_checks_q, lv_res_checks_q, lv_res_full_checks_q, HIST_N);
    $display("lv_hist_chk: largest shift bound %0d", lv_res_deepest_q);
    $display("lv_hist_chk: repairs of slot 0 %0d, slot 1 %0d, slotless %0d, jumps %0d",
             lv_res_kind_checks_q[0], lv_res_kind_checks_q[1], lv_res_kind_checks_q[3],
             lv_res_kind_checks_q[2]);
    $display("lv_hist_chk: repairs at diverged guards %0d", lv_res_guard_checks_q);
  end

endmodule

// Parameters of a bind resolve in lv_fe_top, so the checker follows the build
bind lv_fe_top lv_hist_chk #(
    .TAGE_NUM(TAGE_NUM)
) u_lv_hist_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lv_dis_valid      (lv_dis_valid),
    .lv_dis_ready      (lv_dis_ready),
    .lv_dis_slot_valid (lv_dis_slot_valid),
    .lv_dis_pc         (lv_dis_pc),
    .lv_dis_cfi        (lv_dis_cfi),
    .lv_dis_br_slot    (lv_dis_br_slot),
    .lv_dis_pred_taken (lv_dis_pred_taken),
    .lv_dis_pred_target(lv_dis_pred_target),
    .lv_dis_ckpt_valid (lv_dis_ckpt_valid),
    .lv_dis_ckpt       (lv_dis_ckpt),
    .lv_dis_role       (lv_dis_role),
    .lv_res_valid      (lv_res_valid),
    .lv_res_ckpt       (lv_res_ckpt),
    .lv_res_taken      (lv_res_taken),
    .lv_res_target     (lv_res_target),
    .lv_res_mispredict (lv_res_mispredict),
    .lv_res_diverged   (lv_res_diverged),
    .lv_ret_valid      (lv_ret_valid),
    .lv_ret_pc         (lv_ret_pc),
    .lv_ret_cfi        (lv_ret_cfi),
    .lv_ret_br_slot    (lv_ret_br_slot),
    .lv_ret_taken      (lv_ret_taken),
    .lv_ret_target     (lv_ret_target),
    .lv_ret_false_path (lv_ret_false_path),
    .lv_ret_role       (lv_ret_role),
    .lv_bred_valid     (lv_bred_valid),
    .lv_spec_ghr       (u_bpd.u_hist.lv_obs_spec_ghr),
    .lv_spec_ptr       (u_bpd.u_hist.lv_spec_ptr_q),
    .lv_spec_path      (u_bpd.u_hist.lv_spec_path_q),
    .lv_spec_fold      (u_bpd.u_hist.lv_spec_fold_q),
    .lv_cmt_ghr        (u_bpd.u_hist.lv_cmt_ghr_next),
    .lv_cmt_ptr        (u_bpd.u_hist.lv_cmt_ptr_next),
    .lv_cmt_path       (u_bpd.u_hist.lv_cmt_path_next)
);

`default_nettype wire
