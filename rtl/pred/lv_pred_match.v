// =============================================================================
// lv_pred_match.v : guard match of the prediction block, p0 to p2
// =============================================================================

module lv_pred_match (
    clk,
    rst_n,
    lv_bp_pc_p0,
    lv_valid,
    lv_conf_ok,
    lv_tfirst,
    lv_pc,
    lv_kill,
    lv_thr_allow,
    lv_ctl_pred_en,
    lv_slot_p1,
    lv_hit_p2,
    lv_sel_p2,
    lv_appl_p2,
    lv_tfirst_p2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_PRED_N;
  localparam PC_W = LV_PRED_PC_W;
  localparam HI_W = PC_W - LV_FB_HW_W;
  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [N-1:0] lv_valid;
  input wire [N-1:0] lv_conf_ok;
  input wire [N-1:0] lv_tfirst;
  input wire [N*PC_W-1:0] lv_pc;
  input wire [N-1:0] lv_kill;
  input wire [N-1:0] lv_thr_allow;
  input wire lv_ctl_pred_en;

  // Slots of the p1 block, and the match of each slot in p2 as a one-hot entry vector
  input wire [SLOTS_W-1:0] lv_slot_p1;
  output wire [LV_FB_SLOTS-1:0] lv_hit_p2;
  output wire [LV_FB_SLOTS*N-1:0] lv_sel_p2;
  output wire [LV_FB_SLOTS-1:0] lv_appl_p2;
  output wire [LV_FB_SLOTS-1:0] lv_tfirst_p2;

  // PC incrementer
  `include "lv_pc_inc.vh"

  // ===========================================================================
  // p0, guard PCs in the block's 32-byte window
  // ===========================================================================

  wire [HI_W-1:0] lv_blk_hi_p0 = lv_bp_pc_p0[LV_VA_W-1:LV_FB_HW_W+1];
  wire [LV_FB_HW_W-1:0] lv_blk_lo_p0 = lv_bp_pc_p0[LV_FB_HW_W:1];

  reg [N-1:0] lv_same_p0;
  reg [N-1:0] lv_ge_p0;
  reg [N*LV_FB_HW_W-1:0] lv_off_p0;
  reg [PC_W-1:0] lv_epc;
  integer i;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      lv_epc = lv_pc[i*PC_W+:PC_W];
      lv_same_p0[i] = lv_valid[i] && (lv_epc[PC_W-1:LV_FB_HW_W] == lv_blk_hi_p0);
      lv_ge_p0[i] = lv_epc[LV_FB_HW_W-1:0] >= lv_blk_lo_p0;
      lv_off_p0[i*LV_FB_HW_W+:LV_FB_HW_W] = lv_epc[LV_FB_HW_W-1:0] - lv_blk_lo_p0;
    end
  end

  // ===========================================================================
  // p1, guard PCs in the next window, cleared for an entry the learner writes
  // ===========================================================================

  reg [N-1:0] lv_same_p1;
  reg [N-1:0] lv_live_p1;
  reg [N-1:0] lv_ge_p1;
  reg [N*LV_FB_HW_W-1:0] lv_off_p1;
  reg [HI_W-1:0] lv_blk_hi1_p1;

  // A learner write changes its entry at the end of its cycle and is masked a
  // cycle later from a register, which keeps the entry search out of these bits.
  // A block in p1 or p2 then drops every entry written while it was in p0 or p1.
  reg [N-1:0] lv_kill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_same_p1 <= {N{1'b0}};
      lv_live_p1 <= {N{1'b0}};
      lv_kill_q  <= {N{1'b0}};
    end else begin
      lv_same_p1 <= lv_same_p0;
      lv_live_p1 <= lv_valid;
      lv_kill_q  <= lv_kill;
    end
  end

  always @(posedge clk) begin
    lv_ge_p1      <= lv_ge_p0;
    lv_off_p1     <= lv_off_p0;
    lv_blk_hi1_p1 <= inc_hi(lv_blk_hi_p0);
  end

  reg [N-1:0] lv_in_p1;
  integer j;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      lv_in_p1[j] = !lv_kill_q[j] && ((lv_same_p1[j] && lv_ge_p1[j]) || (lv_live_p1[j] &&
          !lv_ge_p1[j] && (lv_pc[j*PC_W+LV_FB_HW_W+:HI_W] == lv_blk_hi1_p1)));
    end
  end

  // ===========================================================================
  // p1, slot compare
  // ===========================================================================

  // The slot offsets are compared with the guard offsets in p1, so that p2
  // only masks the result with the window, kill and confidence bits.
  reg [LV_FB_SLOTS*N-1:0] lv_same_off_p1;
  reg [LV_FB_SLOTS-1:0] lv_cond_p1;
  integer s1;
  integer e1;

  always @(*) begin
    for (s1 = 0; s1 < LV_FB_SLOTS; s1 = s1 + 1) begin
      lv_cond_p1[s1] = lv_slot_p1[s1*LV_SI_W+LV_SI_VALID] &&
          (lv_slot_p1[s1*LV_SI_W+LV_SI_CFI_LO+:LV_CFI_W] == LV_CFI_BR);
      for (e1 = 0; e1 < N; e1 = e1 + 1) begin
        lv_same_off_p1[s1*N+e1] = lv_off_p1[e1*LV_FB_HW_W+:LV_FB_HW_W] ==
            lv_slot_p1[s1*LV_SI_W+LV_SI_OFF_LO+:LV_FB_HW_W];
      end
    end
  end

  // ===========================================================================
  // p2 registers
  // ===========================================================================

  reg [N-1:0] lv_in_p2;
  reg [N-1:0] lv_ok_p2;
  reg [N-1:0] lv_tf_p2;
  reg [LV_FB_SLOTS*N-1:0] lv_same_off_p2;
  reg [LV_FB_SLOTS-1:0] lv_cond_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_in_p2 <= {N{1'b0}};
      lv_ok_p2 <= {N{1'b0}};
    end else begin
      lv_in_p2 <= lv_in_p1;
      lv_ok_p2 <= lv_in_p1 & lv_conf_ok & lv_thr_allow & {N{lv_ctl_pred_en}};
    end
  end

  always @(posedge clk) begin
    lv_tf_p2       <= lv_tfirst;
    lv_same_off_p2 <= lv_same_off_p1;
    lv_cond_p2     <= lv_cond_p1;
  end

  // ===========================================================================
  // p2, slot match
  // ===========================================================================

  genvar s;
  generate
    for (s = 0; s < LV_FB_SLOTS; s = s + 1) begin : g_slot
      wire lv_cond = lv_cond_p2[s];
      wire [N-1:0] lv_eq = lv_in_p2 & ~lv_kill_q & lv_same_off_p2[s*N+:N];
      assign lv_sel_p2[s*N+:N] = lv_cond ? lv_eq : {N{1'b0}};
      assign lv_hit_p2[s] = lv_cond && (|lv_eq);
      assign lv_appl_p2[s] = lv_cond && (|(lv_eq & lv_ok_p2));
      assign lv_tfirst_p2[s] = |(lv_eq & lv_tf_p2);
    end
  endgenerate

endmodule
