// =============================================================================
// lv_ftq_fix.v : checkpoint tables and history repair
// =============================================================================

module lv_ftq_fix (
    clk,
    rst_n,
    lv_wr_valid_p2,
    lv_wr_idx_p2,
    lv_bpd_hist_p2,
    lv_ras_ckpt_p2,
    lv_snap_valid_r2,
    lv_snap_ftq_r2,
    lv_snap_ckpt_r2,
    lv_snap_pc_r2,
    lv_snap_rvc_r2,
    lv_snap_cfi_r2,
    lv_snap_older_r2,
    lv_snap_guard_r2,
    lv_bred_valid,
    lv_pd_win,
    lv_pd_idx_f2,
    lv_pd_fix_cond,
    lv_pd_fix_own,
    lv_pd_fix_path_valid,
    lv_pd_target_f2,
    lv_pd_ras_push,
    lv_pd_ras_pop,
    lv_pd_end,
    lv_fix_idx,
    lv_fix_start,
    lv_res_win,
    lv_res_win_ckpt,
    lv_res_win_taken,
    lv_res_win_target,
    lv_hist_fix_valid,
    lv_hist_fix_state,
    lv_hist_fix_shift,
    lv_hist_fix_bits,
    lv_hist_fix_path_valid,
    lv_hist_fix_path_tgt,
    lv_ras_fix_valid,
    lv_ras_fix_ckpt,
    lv_ras_fix_push,
    lv_ras_fix_pop,
    lv_ras_fix_addr
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry checkpoint word, and snapshot word with its repair fields
  // decoded on the write, low fields first
  localparam CK_W = LV_HIST_W + LV_RAS_CKPT_W;
  localparam SN_RET_LO = CK_W;
  localparam SN_SHIFT_LO = SN_RET_LO + LV_VA_W;
  localparam SN_BIT_LO = SN_SHIFT_LO + LV_HIST_SHIFT_W;
  localparam SN_PUSH = SN_BIT_LO + LV_FB_SLOTS + 1;
  localparam SN_POP = SN_PUSH + 1;
  localparam SN_GUARD = SN_POP + 1;
  localparam SN_W = SN_GUARD + 1;
  localparam FIELD_W = LV_VA_W + LV_CFI_W + LV_HIST_SHIFT_W + 1;

  input wire clk;
  input wire rst_n;

  // Entry checkpoint written in p2
  input wire lv_wr_valid_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_wr_idx_p2;
  input wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  input wire [LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  // Snapshot request from r2
  input wire lv_snap_valid_r2;
  input wire [LV_FTQ_IDX_W-1:0] lv_snap_ftq_r2;
  input wire [LV_CKPT_IDX_W-1:0] lv_snap_ckpt_r2;
  input wire [LV_VA_W-1:0] lv_snap_pc_r2;
  input wire lv_snap_rvc_r2;
  input wire [LV_CFI_W-1:0] lv_snap_cfi_r2;
  input wire [LV_HIST_SHIFT_W-1:0] lv_snap_older_r2;
  input wire lv_snap_guard_r2;

  // Winning redirect
  input wire lv_bred_valid;
  input wire lv_pd_win;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_FB_SLOTS-1:0] lv_pd_fix_cond;
  input wire lv_pd_fix_own;
  input wire lv_pd_fix_path_valid;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;
  input wire lv_pd_ras_push;
  input wire lv_pd_ras_pop;
  input wire [LV_FB_END_W-1:0] lv_pd_end;
  output wire [LV_FTQ_IDX_W-1:0] lv_fix_idx;
  input wire [LV_VA_W-1:0] lv_fix_start;
  input wire lv_res_win;
  input wire [LV_CKPT_IDX_W-1:0] lv_res_win_ckpt;
  input wire lv_res_win_taken;
  input wire [LV_VA_W-1:0] lv_res_win_target;

  // Repair outputs
  output wire lv_hist_fix_valid;
  output wire [LV_HIST_W-1:0] lv_hist_fix_state;
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_fix_shift;
  output wire [LV_FB_SLOTS:0] lv_hist_fix_bits;
  output wire lv_hist_fix_path_valid;
  output wire [LV_VA_W-1:0] lv_hist_fix_path_tgt;
  output wire lv_ras_fix_valid;
  output wire [LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  output wire lv_ras_fix_push;
  output wire lv_ras_fix_pop;
  output wire [LV_VA_W-1:0] lv_ras_fix_addr;

  // ===========================================================================
  // Entry checkpoints, one copy for r2 and one for predecode
  // ===========================================================================

  wire [CK_W-1:0] lv_ck_wdata = {lv_ras_ckpt_p2, lv_bpd_hist_p2};
  wire [CK_W-1:0] lv_ck_r2_rdata;
  wire [CK_W-1:0] lv_ck_pd_rdata;

  lv_ram_1r1w #(
      .DEPTH(LV_FTQ_N),
      .WIDTH(CK_W)
  ) u_ck_r2 (
      .clk     (clk),
      .lv_ren  (lv_snap_valid_r2),
      .lv_raddr(lv_snap_ftq_r2),
      .lv_rdata(lv_ck_r2_rdata),
      .lv_wen  (lv_wr_valid_p2),
      .lv_waddr(lv_wr_idx_p2),
      .lv_wdata(lv_ck_wdata)
  );

  lv_ram_1r1w #(
      .DEPTH(LV_FTQ_N),
      .WIDTH(CK_W)
  ) u_ck_pd (
      .clk     (clk),
      .lv_ren  (lv_pd_win),
      .lv_raddr(lv_pd_idx_f2),
      .lv_rdata(lv_ck_pd_rdata),
      .lv_wen  (lv_wr_valid_p2),
      .lv_waddr(lv_wr_idx_p2),
      .lv_wdata(lv_ck_wdata)
  );

  // ===========================================================================
  // Branch snapshot table, written the cycle after r2
  // ===========================================================================

  reg lv_sn_wen_q;
  reg [LV_CKPT_IDX_W-1:0] lv_sn_waddr_q;
  reg [CK_W+FIELD_W-1:CK_W] lv_sn_fields_q;
  reg lv_sn_rvc_q;
  reg lv_sn_fwd_q;
  reg [CK_W-1:0] lv_sn_fwd_ck_q;

  // A block renamed in its own p2 cycle reads the checkpoint being written
  wire lv_sn_fwd = lv_snap_valid_r2 && lv_wr_valid_p2 && (lv_wr_idx_p2 == lv_snap_ftq_r2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_sn_wen_q <= 1'b0;
    end else begin
      lv_sn_wen_q <= lv_snap_valid_r2 && !lv_bred_valid;
    end
  end

  always @(posedge clk) begin
    lv_sn_waddr_q <= lv_snap_ckpt_r2;
    lv_sn_fields_q[CK_W+FIELD_W-1:CK_W] <= {
      lv_snap_guard_r2, lv_snap_older_r2, lv_snap_cfi_r2, lv_snap_pc_r2
    };
    lv_sn_rvc_q <= lv_snap_rvc_r2;
    lv_sn_fwd_q <= lv_sn_fwd;
    lv_sn_fwd_ck_q <= lv_ck_wdata;
  end

  // The table holds the return address rather than the PC, to keep the add
  // out of the repair path. It is formed here from the registered PC, which
  // keeps it off the path from rename.
  wire [LV_VA_W-1:0] lv_sn_ret = lv_sn_fields_q[CK_W+:LV_VA_W] +
      (lv_sn_rvc_q ? {{(LV_VA_W - 3) {1'b0}}, 3'd2} : {{(LV_VA_W - 3) {1'b0}}, 3'd4});

  // Resolution repair fields. Older shifted slots replay as zeros and a
  // branch appends, except a guard, which leaves the history and path alone.
  wire [LV_CFI_W-1:0] lv_sn_cfi = lv_sn_fields_q[CK_W+LV_VA_W+:LV_CFI_W];
  wire [1:0] lv_sn_older = lv_sn_fields_q[CK_W+LV_VA_W+LV_CFI_W+:LV_HIST_SHIFT_W];
  wire lv_sn_guard = lv_sn_fields_q[CK_W+FIELD_W-1];
  wire lv_sn_is_br = (lv_sn_cfi == LV_CFI_BR) && !lv_sn_guard;
  wire [1:0] lv_sn_shift = lv_sn_older + {1'b0, lv_sn_is_br};
  wire [LV_FB_SLOTS:0] lv_sn_bit = lv_sn_is_br ? ({{LV_FB_SLOTS{1'b0}}, 1'b1} << lv_sn_older) :
      {(LV_FB_SLOTS + 1) {1'b0}};
  wire lv_sn_push = (lv_sn_cfi == LV_CFI_CALL) || (lv_sn_cfi == LV_CFI_ICALL) ||
      (lv_sn_cfi == LV_CFI_SWAP);
  wire lv_sn_pop = (lv_sn_cfi == LV_CFI_RET) || (lv_sn_cfi == LV_CFI_SWAP);

  wire [CK_W-1:0] lv_sn_ck = lv_sn_fwd_q ? lv_sn_fwd_ck_q : lv_ck_r2_rdata;
  wire [SN_W-1:0] lv_sn_wdata = {
    lv_sn_guard, lv_sn_pop, lv_sn_push, lv_sn_bit, lv_sn_shift, lv_sn_ret, lv_sn_ck
  };
  wire [SN_W-1:0] lv_sn_rdata;

  lv_ram_1r1w #(
      .DEPTH(LV_CKPT_N),
      .WIDTH(SN_W)
  ) u_snap (
      .clk     (clk),
      .lv_ren  (lv_res_win),
      .lv_raddr(lv_res_win_ckpt),
      .lv_rdata(lv_sn_rdata),
      .lv_wen  (lv_sn_wen_q),
      .lv_waddr(lv_sn_waddr_q),
      .lv_wdata(lv_sn_wdata)
  );

  // ===========================================================================
  // Repair, read in the redirect cycle and applied in the next
  // ===========================================================================

  // A snapshot written in the redirect cycle returns old data, so that write
  // is caught here and used instead. The entry checkpoint needs no such
  // bypass, because a predecode report never names the block in its p2 cycle.
  wire lv_fwd_res = lv_res_win && lv_sn_wen_q && (lv_sn_waddr_q == lv_res_win_ckpt);

  reg lv_fix_q;
  reg lv_fix_pd_q;
  reg lv_sel_fwd_q;
  reg lv_sel_sn_q;
  reg lv_sel_ck_q;
  reg [SN_W-1:0] lv_fix_word_q;
  reg [LV_FB_SLOTS-1:0] lv_fix_cond_q;
  reg lv_fix_own_q;
  reg lv_fix_path_valid_q;
  reg [LV_VA_W-1:0] lv_fix_target_q;
  reg lv_fix_push_q;
  reg lv_fix_pop_q;
  reg [LV_FTQ_IDX_W-1:0] lv_fix_idx_q;
  reg [LV_FB_END_W-1:0] lv_fix_end_q;
  reg lv_fix_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_fix_q <= 1'b0;
    end else begin
      lv_fix_q <= (lv_pd_win || lv_res_win) && !lv_bred_valid;
    end
  end

  always @(posedge clk) begin
    lv_fix_pd_q <= !lv_res_win;
    lv_sel_fwd_q <= lv_fwd_res;
    lv_sel_sn_q <= lv_res_win && !lv_fwd_res;
    lv_sel_ck_q <= !lv_res_win;
    lv_fix_word_q <= lv_sn_wdata;
    lv_fix_cond_q <= lv_pd_fix_cond;
    lv_fix_own_q <= lv_pd_fix_own;
    lv_fix_path_valid_q <= lv_res_win ? lv_res_win_taken : lv_pd_fix_path_valid;
    lv_fix_target_q <= lv_res_win ? lv_res_win_target : lv_pd_target_f2;
    lv_fix_push_q <= lv_pd_ras_push;
    lv_fix_pop_q <= lv_pd_ras_pop;
    lv_fix_idx_q <= lv_pd_idx_f2;
    lv_fix_end_q <= lv_pd_end;
    lv_fix_taken_q <= lv_res_win_taken;
  end

  // One-hot source select. The snapshot fields of a predecode word are zero,
  // so they need no select of their own.
  wire [SN_W-1:0] lv_ck_pd_word = {{(SN_W - CK_W) {1'b0}}, lv_ck_pd_rdata};
  wire [SN_W-1:0] lv_word = ({SN_W{lv_sel_fwd_q}} & lv_fix_word_q) |
      ({SN_W{lv_sel_sn_q}} & lv_sn_rdata) | ({SN_W{lv_sel_ck_q}} & lv_ck_pd_word);

  wire lv_res_guard = lv_word[SN_GUARD];
  wire [LV_FB_SLOTS:0] lv_res_bits = lv_word[SN_BIT_LO+:LV_FB_SLOTS+1] &
      {(LV_FB_SLOTS + 1) {lv_fix_taken_q}};

  // Predecode, the count of older conditional slots is taken after the
  // register to keep the redirect path from f2 short
  wire [1:0] lv_pd_older = {1'b0, lv_fix_cond_q[0]} + {1'b0, lv_fix_cond_q[1]};
  wire [1:0] lv_pd_shift = lv_pd_older + {1'b0, lv_fix_own_q};
  wire [LV_FB_SLOTS:0] lv_pd_bits = lv_fix_own_q ? ({{LV_FB_SLOTS{1'b0}}, 1'b1} << lv_pd_older) :
      {(LV_FB_SLOTS + 1) {1'b0}};

  // The return address of a predecode call is formed here too. The entry
  // start is read again by the registered index, which holds because p0
  // never writes a live entry and the redirecting entry stays live. The
  // return stack takes the pushed address one cycle after the repair, so it
  // leaves from a register.
  assign lv_fix_idx = lv_fix_idx_q;
  wire [LV_VA_W-1:0] lv_fix_addr = lv_fix_start +
      {{(LV_VA_W - LV_FB_END_W - 1) {1'b0}}, lv_fix_end_q, 1'b0};

  reg [LV_VA_W-1:0] lv_ret_addr_q;

  always @(posedge clk) begin
    lv_ret_addr_q <= lv_word[SN_RET_LO+:LV_VA_W] | ({LV_VA_W{lv_fix_pd_q}} & lv_fix_addr);
  end

  // A back-end redirect in the apply cycle does not hold the repair back,
  // which keeps the redirect port off the repair valid. The committed restore
  // in the next cycle overwrites everything the repair changed.
  wire lv_apply = lv_fix_q;

  assign lv_hist_fix_valid = lv_apply;
  assign lv_hist_fix_state = lv_word[0+:LV_HIST_W];
  assign lv_hist_fix_shift = lv_word[SN_SHIFT_LO+:LV_HIST_SHIFT_W] |
      ({LV_HIST_SHIFT_W{lv_fix_pd_q}} & lv_pd_shift);
  assign lv_hist_fix_bits = lv_res_bits | ({(LV_FB_SLOTS + 1) {lv_fix_pd_q}} & lv_pd_bits);
  assign lv_hist_fix_path_valid = lv_fix_path_valid_q && !lv_res_guard;
  assign lv_hist_fix_path_tgt = lv_fix_target_q;
  assign lv_ras_fix_valid = lv_apply;
  assign lv_ras_fix_ckpt = lv_word[LV_HIST_W+:LV_RAS_CKPT_W];
  assign lv_ras_fix_push = lv_word[SN_PUSH] || (lv_fix_pd_q && lv_fix_push_q);
  assign lv_ras_fix_pop = lv_word[SN_POP] || (lv_fix_pd_q && lv_fix_pop_q);
  assign lv_ras_fix_addr = lv_ret_addr_q;

endmodule
