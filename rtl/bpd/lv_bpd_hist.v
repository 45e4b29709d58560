// =============================================================================
// lv_bpd_hist.v : global and path history with folded copies
// =============================================================================

module lv_bpd_hist (
    clk,
    rst_n,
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
    lv_hist_fix_old,
    lv_hist_cmt_restore,
    lv_hist_cmt_br,
    lv_hist_cmt_taken,
    lv_hist_cmt_tgt,
    lv_hist_state,
    lv_hist_old,
    lv_hist_path
);

  parameter TAGE_NUM = 8;

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_tage_hist.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FOLDS_W = LV_TAGE_MAX * LV_FOLD_W;
  localparam PATH_LO = FOLDS_W;
  localparam PTR_LO = FOLDS_W + LV_PATH_W;
  localparam STEP_N = LV_FB_SLOTS + 1;
  localparam OLD_W = LV_TAGE_MAX * STEP_N;
  localparam TAG1_W = LV_TAGE_TAG_W;
  localparam TAG2_W = LV_TAGE_TAG_W - 1;

  input wire clk;
  input wire rst_n;

  // Speculative update in p2
  input wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  input wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  input wire lv_hist_path_valid_p2;
  // Path history takes target bits LV_PATH_W:1 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Repair
  input wire lv_hist_fix_valid;
  input wire [LV_GHR_STATE_W-1:0] lv_hist_fix_state;
  input wire [LV_HIST_SHIFT_W-1:0] lv_hist_fix_shift;
  input wire [LV_FB_SLOTS:0] lv_hist_fix_bits;
  input wire lv_hist_fix_path_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_hist_fix_path_tgt;
  /* verilator lint_on UNUSEDSIGNAL */
  // With fewer than LV_TAGE_MAX components the upper fields are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [OLD_W-1:0] lv_hist_fix_old;
  /* verilator lint_on UNUSEDSIGNAL */

  // Committed copy
  input wire lv_hist_cmt_restore;
  input wire [LV_RET_N-1:0] lv_hist_cmt_br;
  input wire [LV_RET_N-1:0] lv_hist_cmt_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Current speculative state
  output wire [LV_GHR_STATE_W-1:0] lv_hist_state;
  output wire [OLD_W-1:0] lv_hist_old;
  output wire [LV_PATH_W-1:0] lv_hist_path;

  function [LV_PATH_W-1:0] path_step;
    input [LV_PATH_W-1:0] path;
    input [LV_PATH_W-1:0] target;
    begin
      path_step = {path[LV_PATH_W-2:0], path[LV_PATH_W-1]} ^ target;
    end
  endfunction

  function integer hist_len;
    input integer component;
    reg [LV_TAGE_MAX*LV_TAGE_LEN_W-1:0] row;
    begin
      case (TAGE_NUM)
        2: row = LV_TAGE_LEN_2;
        3: row = LV_TAGE_LEN_3;
        4: row = LV_TAGE_LEN_4;
        5: row = LV_TAGE_LEN_5;
        6: row = LV_TAGE_LEN_6;
        7: row = LV_TAGE_LEN_7;
        default: row = LV_TAGE_LEN_8;
      endcase
      hist_len = {{(32 - LV_TAGE_LEN_W) {1'b0}}, row[component*LV_TAGE_LEN_W+:LV_TAGE_LEN_W]};
    end
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  reg [LV_GHR_N-1:0] lv_spec_ghr_q;
  reg [LV_GHR_PTR_W-1:0] lv_spec_ptr_q;
  reg [LV_PATH_W-1:0] lv_spec_path_q;
  reg [FOLDS_W-1:0] lv_spec_fold_q;
  reg [LV_GHR_N-1:0] lv_cmt_ghr_q;
  reg [LV_GHR_PTR_W-1:0] lv_cmt_ptr_q;
  reg [LV_PATH_W-1:0] lv_cmt_path_q;
  reg lv_refold_q;

  // Bits of the last update, written into the buffer one cycle late
  reg [LV_HIST_SHIFT_W-1:0] lv_pend_shift_q;
  reg [STEP_N-1:0] lv_pend_we_q;
  reg [LV_GHR_PTR_W-1:0] lv_pend_ptr_q;
  reg [LV_FB_SLOTS:0] lv_pend_bits_q;

  assign lv_hist_state = {lv_spec_ptr_q, lv_spec_path_q, lv_spec_fold_q};
  assign lv_hist_path  = lv_spec_path_q;

  // ===========================================================================
  // Base state and shift, repair before p2
  // ===========================================================================

  wire [LV_GHR_PTR_W-1:0] lv_fix_ptr;
  wire [LV_GHR_PTR_W-1:0] lv_base_ptr;
  wire [LV_PATH_W-1:0] lv_base_path;
  // With fewer than LV_TAGE_MAX components the upper fields are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FOLDS_W-1:0] lv_fix_fold;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] lv_base_shift;
  wire [LV_FB_SLOTS:0] lv_base_bits;
  wire lv_base_path_valid;
  wire [LV_PATH_W-1:0] lv_base_path_tgt;

  assign lv_fix_ptr = lv_hist_fix_state[PTR_LO+:LV_GHR_PTR_W];
  assign lv_fix_fold = lv_hist_fix_state[0+:FOLDS_W];
  assign lv_base_ptr = lv_hist_fix_valid ? lv_fix_ptr : lv_spec_ptr_q;
  assign lv_base_path = lv_hist_fix_valid ? lv_hist_fix_state[PATH_LO+:LV_PATH_W] : lv_spec_path_q;
  assign lv_base_shift = lv_hist_fix_valid ? lv_hist_fix_shift : lv_hist_shift_p2;
  assign lv_base_bits = lv_hist_fix_valid ? lv_hist_fix_bits : {1'b0, lv_hist_bits_p2};
  assign lv_base_path_valid = lv_hist_fix_valid ? lv_hist_fix_path_valid : lv_hist_path_valid_p2;
  assign lv_base_path_tgt = lv_hist_fix_valid ? lv_hist_fix_path_tgt[LV_PATH_W:1] :
      lv_hist_path_tgt_p2[LV_PATH_W:1];

  // New bits go below the pointer, the newest at the lowest position. They
  // are written from registers in the next cycle, so that the late shift and
  // repair do not fan out to every bit of the buffer. Until then they are
  // the newest bits of the state and are forwarded from the registers.
  integer step;
  reg [STEP_N-1:0] lv_pend_we;
  reg [LV_GHR_N-1:0] lv_spec_ghr_next;
  reg [LV_GHR_PTR_W-1:0] lv_spec_pos;

  // Write enable of each step, registered with the bits
  always @(*) begin
    lv_pend_we = {STEP_N{1'b0}};
    for (step = 0; step < STEP_N; step = step + 1) begin
      if (step < lv_base_shift) begin
        lv_pend_we[step] = 1'b1;
      end
    end
  end

  always @(*) begin
    lv_spec_ghr_next = lv_spec_ghr_q;
    for (step = 0; step < STEP_N; step = step + 1) begin
      lv_spec_pos = lv_pend_ptr_q - step[LV_GHR_PTR_W-1:0] - 1'b1;
      if (lv_pend_we_q[step]) begin
        lv_spec_ghr_next[lv_spec_pos] = lv_pend_bits_q[step];
      end
    end
  end

  wire [LV_GHR_PTR_W-1:0] lv_spec_ptr_next = lv_base_ptr - {{(LV_GHR_PTR_W - 2) {1'b0}}, lv_base_shift};
  wire [LV_PATH_W-1:0] lv_spec_path_next = lv_base_path_valid ? path_step(
      lv_base_path, lv_base_path_tgt
  ) : lv_base_path;

  // ===========================================================================
  // Folded copies
  // ===========================================================================

  wire [2*LV_GHR_N-1:0] lv_ghr_twice = {lv_spec_ghr_q, lv_spec_ghr_q};
  // Only the newest LV_GHR_MAX_LEN bits of the rotated copy are folded
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*LV_GHR_N-1:0] lv_ghr_rotated = lv_ghr_twice >> lv_spec_ptr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // The bit of step s of the last update is at age shift - 1 - s
  reg [LV_GHR_MAX_LEN-1:0] lv_ghr_newest;
  integer age;

  always @(*) begin
    lv_ghr_newest = lv_ghr_rotated[LV_GHR_MAX_LEN-1:0];
    for (age = 0; age < STEP_N; age = age + 1) begin
      if (age < lv_pend_shift_q) begin
        lv_ghr_newest[age] = lv_pend_bits_q[lv_pend_shift_q-age[LV_HIST_SHIFT_W-1:0]-1'b1];
      end
    end
  end
  wire [FOLDS_W-1:0] lv_fold_next;
  wire [FOLDS_W-1:0] lv_fold_direct;

  genvar comp;
  genvar old_step;
  generate
    for (comp = 0; comp < LV_TAGE_MAX; comp = comp + 1) begin : g_comp
      if (comp < TAGE_NUM) begin : g_used
        localparam LEN = hist_len(comp);
        localparam BASE = comp * LV_FOLD_W;
        wire [LV_FB_SLOTS:0] lv_spec_old;
        wire [LV_FB_SLOTS:0] lv_fix_old = lv_hist_fix_old[comp*STEP_N+:STEP_N];

        // Bits that leave the window of this component, one for each step,
        // taken from the rotated copy of the buffer. The checkpoint carries
        // them, so a repair reads no buffer bit.
        for (old_step = 0; old_step < STEP_N; old_step = old_step + 1) begin : g_old
          assign lv_spec_old[old_step] = lv_ghr_newest[LEN-1-old_step];
        end
        assign lv_hist_old[comp*STEP_N+:STEP_N] = lv_spec_old;

        lv_bpd_fold #(
            .LEN  (LEN),
            .WIDTH(LV_TAGE_IDX_W)
        ) u_fold_idx (
            .lv_fold_base  (lv_spec_fold_q[BASE+:LV_TAGE_IDX_W]),
            .lv_fold_shift (lv_hist_shift_p2),
            .lv_fold_bits  ({1'b0, lv_hist_bits_p2}),
            .lv_fold_old   (lv_spec_old),
            .lv_fix_valid  (lv_hist_fix_valid),
            .lv_fix_base   (lv_fix_fold[BASE+:LV_TAGE_IDX_W]),
            .lv_fix_shift  (lv_hist_fix_shift),
            .lv_fix_bits   (lv_hist_fix_bits),
            .lv_fix_old    (lv_fix_old),
            .lv_fold_hist  (lv_ghr_newest),
            .lv_fold_next  (lv_fold_next[BASE+:LV_TAGE_IDX_W]),
            .lv_fold_direct(lv_fold_direct[BASE+:LV_TAGE_IDX_W])
        );

        lv_bpd_fold #(
            .LEN  (LEN),
            .WIDTH(TAG1_W)
        ) u_fold_tag1 (
            .lv_fold_base  (lv_spec_fold_q[BASE+LV_TAGE_IDX_W+:TAG1_W]),
            .lv_fold_shift (lv_hist_shift_p2),
            .lv_fold_bits  ({1'b0, lv_hist_bits_p2}),
            .lv_fold_old   (lv_spec_old),
            .lv_fix_valid  (lv_hist_fix_valid),
            .lv_fix_base   (lv_fix_fold[BASE+LV_TAGE_IDX_W+:TAG1_W]),
            .lv_fix_shift  (lv_hist_fix_shift),
            .lv_fix_bits   (lv_hist_fix_bits),
            .lv_fix_old    (lv_fix_old),
            .lv_fold_hist  (lv_ghr_newest),
            .lv_fold_next  (lv_fold_next[BASE+LV_TAGE_IDX_W+:TAG1_W]),
            .lv_fold_direct(lv_fold_direct[BASE+LV_TAGE_IDX_W+:TAG1_W])
        );

        lv_bpd_fold #(
            .LEN  (LEN),
            .WIDTH(TAG2_W)
        ) u_fold_tag2 (
            .lv_fold_base  (lv_spec_fold_q[BASE+LV_TAGE_IDX_W+TAG1_W+:TAG2_W]),
            .lv_fold_shift (lv_hist_shift_p2),
            .lv_fold_bits  ({1'b0, lv_hist_bits_p2}),
            .lv_fold_old   (lv_spec_old),
            .lv_fix_valid  (lv_hist_fix_valid),
            .lv_fix_base   (lv_fix_fold[BASE+LV_TAGE_IDX_W+TAG1_W+:TAG2_W]),
            .lv_fix_shift  (lv_hist_fix_shift),
            .lv_fix_bits   (lv_hist_fix_bits),
            .lv_fix_old    (lv_fix_old),
            .lv_fold_hist  (lv_ghr_newest),
            .lv_fold_next  (lv_fold_next[BASE+LV_TAGE_IDX_W+TAG1_W+:TAG2_W]),
            .lv_fold_direct(lv_fold_direct[BASE+LV_TAGE_IDX_W+TAG1_W+:TAG2_W])
        );
      end else begin : g_unused
        assign lv_hist_old[comp*STEP_N+:STEP_N] = {STEP_N{1'b0}};
        assign lv_fold_next[comp*LV_FOLD_W+:LV_FOLD_W] = {LV_FOLD_W{1'b0}};
        assign lv_fold_direct[comp*LV_FOLD_W+:LV_FOLD_W] = {LV_FOLD_W{1'b0}};
      end
    end
  endgenerate

  // ===========================================================================
  // Retirement register
  // ===========================================================================

  // Retirements reach the committed copy a cycle after the port, and a
  // committed restore follows its redirect by the same cycle, so the restore
  // still sees every retirement up to and including the redirect cycle.
  integer slot;
  reg lv_restore_q;
  reg [LV_RET_N-1:0] lv_ret_br_q;
  reg [LV_RET_N-1:0] lv_ret_taken_q;
  reg [LV_RET_N*LV_PATH_W-1:0] lv_ret_tgt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_restore_q   <= 1'b0;
      lv_ret_br_q    <= {LV_RET_N{1'b0}};
      lv_ret_taken_q <= {LV_RET_N{1'b0}};
    end else begin
      lv_restore_q   <= lv_hist_cmt_restore;
      lv_ret_br_q    <= lv_hist_cmt_br;
      lv_ret_taken_q <= lv_hist_cmt_taken;
    end
  end

  // Target bits of the path history, not reset
  always @(posedge clk) begin
    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      lv_ret_tgt_q[slot*LV_PATH_W+:LV_PATH_W] <= lv_hist_cmt_tgt[slot*LV_VA_W+1+:LV_PATH_W];
    end
  end

  // ===========================================================================
  // Committed copy, advanced from retirement in program order
  // ===========================================================================

  reg [LV_GHR_N-1:0] lv_cmt_ghr_next;
  reg [LV_GHR_PTR_W-1:0] lv_cmt_ptr_next;
  reg [LV_PATH_W-1:0] lv_cmt_path_next;

  always @(*) begin
    lv_cmt_ghr_next  = lv_cmt_ghr_q;
    lv_cmt_ptr_next  = lv_cmt_ptr_q;
    lv_cmt_path_next = lv_cmt_path_q;
    for (slot = 0; slot < LV_RET_N; slot = slot + 1) begin
      if (lv_ret_br_q[slot]) begin
        lv_cmt_ptr_next = lv_cmt_ptr_next - 1'b1;
        lv_cmt_ghr_next[lv_cmt_ptr_next] = lv_ret_taken_q[slot];
      end
      if (lv_ret_taken_q[slot]) begin
        lv_cmt_path_next = path_step(lv_cmt_path_next, lv_ret_tgt_q[slot*LV_PATH_W+:LV_PATH_W]);
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // A committed restore loads pointer and bits at once and refolds in the
  // next cycle. No block reaches p2 and no repair arrives in either cycle,
  // because the redirect before them emptied the pipeline.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_spec_ghr_q  <= {LV_GHR_N{1'b0}};
      lv_spec_ptr_q  <= {LV_GHR_PTR_W{1'b0}};
      lv_spec_path_q <= {LV_PATH_W{1'b0}};
      lv_spec_fold_q <= {FOLDS_W{1'b0}};
      lv_refold_q    <= 1'b0;
      lv_pend_shift_q <= {LV_HIST_SHIFT_W{1'b0}};
      lv_pend_we_q   <= {STEP_N{1'b0}};
    end else if (lv_restore_q) begin
      lv_spec_ghr_q  <= lv_cmt_ghr_next;
      lv_spec_ptr_q  <= lv_cmt_ptr_next;
      lv_spec_path_q <= lv_cmt_path_next;
      lv_refold_q    <= 1'b1;
      lv_pend_shift_q <= {LV_HIST_SHIFT_W{1'b0}};
      lv_pend_we_q   <= {STEP_N{1'b0}};
    end else if (lv_refold_q) begin
      lv_spec_fold_q <= lv_fold_direct;
      lv_refold_q    <= 1'b0;
      lv_pend_shift_q <= {LV_HIST_SHIFT_W{1'b0}};
      lv_pend_we_q   <= {STEP_N{1'b0}};
    end else begin
      lv_spec_ghr_q <= lv_spec_ghr_next;
      lv_spec_ptr_q <= lv_spec_ptr_next;
      lv_spec_path_q <= lv_spec_path_next;
      lv_spec_fold_q <= lv_fold_next;
      lv_pend_shift_q <= lv_base_shift;
      lv_pend_we_q <= lv_pend_we;
    end
  end

  // Position and bits of the last update, not reset
  always @(posedge clk) begin
    lv_pend_ptr_q  <= lv_base_ptr;
    lv_pend_bits_q <= lv_base_bits;
  end

  // Buffer with the last update written, read only by bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LV_GHR_N-1:0] lv_obs_spec_ghr = lv_spec_ghr_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cmt_ghr_q  <= {LV_GHR_N{1'b0}};
      lv_cmt_ptr_q  <= {LV_GHR_PTR_W{1'b0}};
      lv_cmt_path_q <= {LV_PATH_W{1'b0}};
    end else begin
      lv_cmt_ghr_q  <= lv_cmt_ghr_next;
      lv_cmt_ptr_q  <= lv_cmt_ptr_next;
      lv_cmt_path_q <= lv_cmt_path_next;
    end
  end

endmodule
