// =============================================================================
// lv_bpd.v : TAGE direction predictor with loop predictor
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
    lv_flush_all,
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
    lv_bpd_upd_taken,
    lv_bpd_upd_lost
);

  parameter TAGE_NUM = 8;

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTR_W = 2;
  localparam SET_W = LV_FB_SLOTS * CTR_W;
  localparam TCTR_W = LV_TAGE_CTR_W;
  localparam ENTRY_W = LV_TAGE_ENTRY_W;
  localparam LOOP_TAG_W = 14;
  localparam PROV_W = 4;
  localparam UA_W = 4;
  localparam LFSR_W = 16;
  localparam UPD_CNT_W = 18;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam [UA_W-1:0] UA_RESET = 4'd8;

  // Meta-data fields
  localparam META_IDX_LO = 0;
  localparam META_CTR_LO = LV_BIM_IDX_W;
  localparam META_TIDX_LO = META_CTR_LO + SET_W;
  localparam META_TTAG_LO = META_TIDX_LO + LV_TAGE_MAX * LV_TAGE_IDX_W;
  localparam META_SLOT_LO = META_TTAG_LO + LV_TAGE_MAX * LV_TAGE_TAG_W;
  localparam SLOT_META_W = 32;
  localparam SF_PROV_LO = 0;
  localparam SF_CTR_LO = PROV_W;
  localparam SF_ALT = SF_CTR_LO + TCTR_W;
  localparam SF_U_LO = SF_ALT + 1;
  localparam SF_TAGE = SF_U_LO + LV_TAGE_MAX;
  localparam SF_LOOP_USE = SF_TAGE + 1;
  localparam SF_LOOP_DIR = SF_TAGE + 2;

  // Counter values
  localparam [TCTR_W-1:0] TCTR_MAX = 3'b011;
  localparam [TCTR_W-1:0] TCTR_MIN = 3'b100;
  localparam [TCTR_W-1:0] TCTR_WEAK_T = 3'b000;
  localparam [TCTR_W-1:0] TCTR_WEAK_N = 3'b111;

  input wire clk;
  input wire rst_n;

  // Prediction
  input wire lv_bp_valid_p0;
  // The hashes take PC bits 24:1 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [LV_PATH_W-1:0] lv_bp_path_p0;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  output wire [LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  output wire [LV_BPD_META_W-1:0] lv_bpd_meta_p2;
  output wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  output wire lv_bpd_steal_p0;
  input wire lv_flush_all;

  // History update, repair and committed copy
  input wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  input wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  input wire lv_hist_path_valid_p2;
  input wire [LV_VA_W-1:0] lv_hist_path_tgt_p2;
  input wire lv_hist_fix_valid;
  input wire [LV_HIST_W-1:0] lv_hist_fix_state;
  input wire [LV_HIST_SHIFT_W-1:0] lv_hist_fix_shift;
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
  // The loop predictor takes PC bits 14:1 only, and the slot fields have
  // reserved upper bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bpd_upd_pc;
  input wire [LV_BPD_META_W-1:0] lv_bpd_upd_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_FB_SLOTS-1:0] lv_bpd_upd_cond;
  input wire [LV_FB_SLOTS-1:0] lv_bpd_upd_taken;
  input wire lv_bpd_upd_lost;

  function [TCTR_W-1:0] tctr_step;
    input [TCTR_W-1:0] ctr;
    input taken;
    begin
      if (taken) begin
        tctr_step = (ctr == TCTR_MAX) ? ctr : ctr + 1'b1;
      end else begin
        tctr_step = (ctr == TCTR_MIN) ? ctr : ctr - 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Histories
  // ===========================================================================

  wire [LV_GHR_STATE_W-1:0] lv_ghr_state;
  wire [ LV_HIST_OLD_W-1:0] lv_ghr_old;
  wire [LV_LOOP_CKPT_W-1:0] lv_loop_ckpt_p2;

  // Checkpoint fields, low first: history state, loop field, leaving bits
  localparam HIST_OLD_LO = LV_GHR_STATE_W + LV_LOOP_CKPT_W;

  assign lv_bpd_hist_p2 = {lv_ghr_old, lv_loop_ckpt_p2, lv_ghr_state};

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
      .lv_hist_fix_state     (lv_hist_fix_state[0+:LV_GHR_STATE_W]),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_hist_fix_old       (lv_hist_fix_state[HIST_OLD_LO+:LV_HIST_OLD_W]),
      .lv_hist_cmt_restore   (lv_hist_cmt_restore),
      .lv_hist_cmt_br        (lv_hist_cmt_br),
      .lv_hist_cmt_taken     (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt       (lv_hist_cmt_tgt),
      .lv_hist_state         (lv_ghr_state),
      .lv_hist_old           (lv_ghr_old),
      .lv_hist_path          (lv_bp_path_p0)
  );

  // ===========================================================================
  // Training decode
  // ===========================================================================

  wire lv_any_full;
  wire lv_upd_acc = lv_bpd_upd_valid && !lv_any_full;

  // The sweep after reset clears the useful bits before the first lookup and
  // holds p0 meanwhile, so no lookup reads a useful bit that was never written.
  // A full queue does not take p0 in the two cycles after a full flush, which
  // belong to the redirect target.
  reg  lv_sweep_init_q;
  reg  lv_flush_d1_q;
  reg  lv_flush_d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_flush_d1_q <= 1'b0;
      lv_flush_d2_q <= 1'b0;
    end else begin
      lv_flush_d1_q <= lv_flush_all;
      lv_flush_d2_q <= lv_flush_d1_q;
    end
  end

  assign lv_bpd_upd_ready = !lv_any_full;
  assign lv_bpd_steal_p0  = (lv_any_full && !lv_flush_d1_q && !lv_flush_d2_q) || lv_sweep_init_q;

  reg [UA_W-1:0] lv_use_alt_q;
  reg [LFSR_W-1:0] lv_lfsr_q;

  reg [PROV_W-1:0] lv_t_prov[0:LV_FB_SLOTS-1];
  reg [TCTR_W-1:0] lv_t_ctr[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_t_u[0:LV_FB_SLOTS-1];
  reg [LV_FB_SLOTS-1:0] lv_t_has;
  reg [LV_FB_SLOTS-1:0] lv_t_alt;
  reg [LV_FB_SLOTS-1:0] lv_t_tage;
  reg [LV_FB_SLOTS-1:0] lv_t_pdir;
  reg [LV_FB_SLOTS-1:0] lv_t_new;
  reg [LV_FB_SLOTS-1:0] lv_t_alloc;
  reg [LV_TAGE_MAX-1:0] lv_t_cand[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_t_first[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_t_second[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_t_pick[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_t_above[0:LV_FB_SLOTS-1];
  reg [SLOT_META_W-1:0] lv_t_field;
  integer slot;
  integer comp;

  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_t_field = lv_bpd_upd_meta[META_SLOT_LO+slot*SLOT_META_W+:SLOT_META_W];
      lv_t_prov[slot] = lv_t_field[SF_PROV_LO+:PROV_W];
      lv_t_ctr[slot] = lv_t_field[SF_CTR_LO+:TCTR_W];
      lv_t_u[slot] = lv_t_field[SF_U_LO+:LV_TAGE_MAX];
      lv_t_alt[slot] = lv_t_field[SF_ALT];
      lv_t_tage[slot] = lv_t_field[SF_TAGE];
      lv_t_has[slot] = (lv_t_prov[slot] != {PROV_W{1'b0}});
      lv_t_pdir[slot] = !lv_t_ctr[slot][TCTR_W-1];
      lv_t_new[slot] = ((lv_t_ctr[slot] == TCTR_WEAK_T) || (lv_t_ctr[slot] == TCTR_WEAK_N)) &&
          !lv_t_u[slot][lv_t_prov[slot][2:0]-3'd1];
      lv_t_alloc[slot] = lv_bpd_upd_cond[slot] && (lv_t_tage[slot] != lv_bpd_upd_taken[slot]) &&
          (!lv_t_has[slot] || ({{(32 - PROV_W) {1'b0}}, lv_t_prov[slot]} < TAGE_NUM));
      for (comp = 0; comp < LV_TAGE_MAX; comp = comp + 1) begin
        lv_t_above[slot][comp] = (comp < TAGE_NUM) &&
            (!lv_t_has[slot] || (comp >= {{(32 - PROV_W) {1'b0}}, lv_t_prov[slot]}));
      end
      lv_t_cand[slot] = lv_t_above[slot] & ~lv_t_u[slot];
      lv_t_first[slot] = lv_t_cand[slot] & (~lv_t_cand[slot] + 1'b1);
      lv_t_second[slot] = (lv_t_cand[slot] & ~lv_t_first[slot]) &
          (~(lv_t_cand[slot] & ~lv_t_first[slot]) + 1'b1);
      lv_t_pick[slot] = lv_lfsr_q[slot] ? (lv_t_first[slot] | lv_t_second[slot]) : lv_t_first[slot];
    end
  end

  // ===========================================================================
  // Writes of one update, gathered by component
  // ===========================================================================

  reg [LV_FB_SLOTS-1:0] lv_w_entry_we[0:LV_TAGE_MAX-1];
  reg [TCTR_W-1:0] lv_w_ctr[0:LV_TAGE_MAX-1][0:LV_FB_SLOTS-1];
  reg [LV_FB_SLOTS-1:0] lv_w_u_old[0:LV_TAGE_MAX-1];
  reg [LV_FB_SLOTS-1:0] lv_w_u[0:LV_TAGE_MAX-1];
  reg [TCTR_W-1:0] lv_w_step;
  reg lv_w_taken;

  always @(*) begin
    for (comp = 0; comp < LV_TAGE_MAX; comp = comp + 1) begin
      lv_w_entry_we[comp] = {LV_FB_SLOTS{1'b0}};
      for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
        lv_w_taken = lv_bpd_upd_taken[slot];
        lv_w_u_old[comp][slot] = lv_t_u[slot][comp];
        lv_w_u[comp][slot] = lv_t_u[slot][comp];
        lv_w_ctr[comp][slot] = lv_w_taken ? TCTR_WEAK_T : TCTR_WEAK_N;
        lv_w_step = tctr_step(lv_t_ctr[slot], lv_w_taken);
        if (lv_bpd_upd_cond[slot] && lv_t_has[slot] &&
            ({{(32 - PROV_W) {1'b0}}, lv_t_prov[slot]} == comp + 1)) begin
          lv_w_ctr[comp][slot] = lv_w_step;
          lv_w_entry_we[comp][slot] = (lv_w_step != lv_t_ctr[slot]);
          if (lv_t_pdir[slot] != lv_t_alt[slot]) begin
            lv_w_u[comp][slot] = (lv_t_pdir[slot] == lv_w_taken);
          end
        end
        if (lv_t_alloc[slot]) begin
          if (lv_t_cand[slot] == {LV_TAGE_MAX{1'b0}}) begin
            if (lv_t_above[slot][comp]) begin
              lv_w_u[comp][slot] = 1'b0;
            end
          end else if (lv_t_pick[slot][comp]) begin
            lv_w_entry_we[comp][slot] = 1'b1;
          end
        end
      end
    end
  end

  // Use-alternate counter, slot 0 before slot 1
  reg [UA_W-1:0] lv_use_alt_next;

  always @(*) begin
    lv_use_alt_next = lv_use_alt_q;
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      if (lv_bpd_upd_cond[slot] && lv_t_has[slot] && lv_t_new[slot] &&
          (lv_t_pdir[slot] != lv_t_alt[slot])) begin
        if (lv_t_alt[slot] == lv_bpd_upd_taken[slot]) begin
          lv_use_alt_next = (lv_use_alt_next == {UA_W{1'b1}}) ? lv_use_alt_next :
              lv_use_alt_next + 1'b1;
        end else begin
          lv_use_alt_next = (lv_use_alt_next == {UA_W{1'b0}}) ? lv_use_alt_next :
              lv_use_alt_next - 1'b1;
        end
      end
    end
  end

  // Periodic reset of the useful bits
  reg [UPD_CNT_W-1:0] lv_upd_cnt_q;
  reg lv_sweep_on_q;
  reg [LV_TAGE_IDX_W-1:0] lv_sweep_set_q;
  wire lv_queues_empty;
  wire lv_sweep_go = lv_sweep_on_q && !lv_bp_valid_p0 && lv_queues_empty;
  wire lv_upd_count = lv_upd_acc && (lv_bpd_upd_cond != {LV_FB_SLOTS{1'b0}});
  wire lv_upd_wrap = lv_upd_count && (lv_upd_cnt_q == {UPD_CNT_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_use_alt_q    <= UA_RESET;
      lv_lfsr_q       <= LFSR_SEED;
      lv_upd_cnt_q    <= {UPD_CNT_W{1'b0}};
      lv_sweep_on_q   <= 1'b1;
      lv_sweep_init_q <= 1'b1;
      lv_sweep_set_q  <= {LV_TAGE_IDX_W{1'b0}};
    end else begin
      if (lv_sweep_go && (lv_sweep_set_q == {LV_TAGE_IDX_W{1'b1}})) begin
        lv_sweep_init_q <= 1'b0;
      end
      if (lv_upd_acc) begin
        lv_use_alt_q <= lv_use_alt_next;
        lv_lfsr_q <= {
          lv_lfsr_q[LFSR_W-2:0], lv_lfsr_q[15] ^ lv_lfsr_q[13] ^ lv_lfsr_q[12] ^ lv_lfsr_q[10]
        };
      end
      if (lv_upd_count) begin
        lv_upd_cnt_q <= lv_upd_cnt_q + 1'b1;
      end
      if (lv_upd_wrap && !lv_sweep_on_q) begin
        lv_sweep_on_q  <= 1'b1;
        lv_sweep_set_q <= {LV_TAGE_IDX_W{1'b0}};
      end else if (lv_sweep_go) begin
        lv_sweep_on_q  <= (lv_sweep_set_q != {LV_TAGE_IDX_W{1'b1}});
        lv_sweep_set_q <= lv_sweep_set_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bimodal table
  // ===========================================================================

  wire [SET_W-1:0] lv_bim_ctr_p1;
  wire [LV_BIM_IDX_W-1:0] lv_bim_idx_p2;
  wire [SET_W-1:0] lv_bim_ctr_p2;
  wire lv_bim_full;
  wire lv_bim_empty;

  // Read only by bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire lv_obs_bim_we;
  wire [LV_BIM_IDX_W-1:0] lv_obs_bim_set;
  wire [SET_W-1:0] lv_obs_bim_data;
  /* verilator lint_on UNUSEDSIGNAL */

  lv_bpd_bim u_bim (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_bp_valid_p0 (lv_bp_valid_p0),
      .lv_bp_pc_p0    (lv_bp_pc_p0),
      .lv_bim_ctr_p1  (lv_bim_ctr_p1),
      .lv_bim_idx_p2  (lv_bim_idx_p2),
      .lv_bim_ctr_p2  (lv_bim_ctr_p2),
      .lv_upd_acc     (lv_upd_acc),
      .lv_upd_idx     (lv_bpd_upd_meta[META_IDX_LO+:LV_BIM_IDX_W]),
      .lv_upd_old     (lv_bpd_upd_meta[META_CTR_LO+:SET_W]),
      .lv_upd_cond    (lv_bpd_upd_cond),
      .lv_upd_taken   (lv_bpd_upd_taken),
      .lv_bim_full    (lv_bim_full),
      .lv_bim_empty   (lv_bim_empty),
      .lv_obs_bim_we  (lv_obs_bim_we),
      .lv_obs_bim_set (lv_obs_bim_set),
      .lv_obs_bim_data(lv_obs_bim_data)
  );

  genvar taken_slot;
  generate
    for (taken_slot = 0; taken_slot < LV_FB_SLOTS; taken_slot = taken_slot + 1) begin : g_bim_dir
      assign lv_bpd_taken_p1[taken_slot] = lv_bim_ctr_p1[taken_slot*CTR_W+CTR_W-1];
    end
  endgenerate

  // ===========================================================================
  // Tagged components
  // ===========================================================================

  wire [LV_TAGE_IDX_W-1:0] lv_pc_index_p0 = lv_bp_pc_p0[LV_TAGE_IDX_W:1] ^
      lv_bp_pc_p0[2*LV_TAGE_IDX_W:LV_TAGE_IDX_W+1];

  wire [LV_TAGE_MAX*LV_TAGE_IDX_W-1:0] lv_tidx_p0;
  wire [LV_TAGE_MAX*LV_TAGE_TAG_W-1:0] lv_ttag_p0;
  reg [LV_TAGE_MAX*LV_TAGE_IDX_W-1:0] lv_tidx_p1;
  reg [LV_TAGE_MAX*LV_TAGE_TAG_W-1:0] lv_ttag_p1;
  reg [LV_TAGE_MAX*LV_TAGE_IDX_W-1:0] lv_tidx_p2;
  reg [LV_TAGE_MAX*LV_TAGE_TAG_W-1:0] lv_ttag_p2;
  wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_thit_p1;
  wire [LV_TAGE_MAX*LV_FB_SLOTS*TCTR_W-1:0] lv_tctr_p1;
  wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_tu_p1;
  wire [LV_TAGE_MAX-1:0] lv_tq_full;
  wire [LV_TAGE_MAX-1:0] lv_tq_empty;

  // Observation point
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by bound checkers
  wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_obs_tage_we;
  wire [LV_TAGE_MAX*LV_TAGE_IDX_W-1:0] lv_obs_tage_set;
  wire [LV_TAGE_MAX*LV_FB_SLOTS*ENTRY_W-1:0] lv_obs_tage_data;
  wire [LV_TAGE_MAX-1:0] lv_obs_u_we;
  wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_obs_u_data;
  wire lv_obs_sweep = lv_sweep_go;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar tc;
  generate
    for (tc = 0; tc < LV_TAGE_MAX; tc = tc + 1) begin : g_tage
      if (tc < TAGE_NUM) begin : g_used
        localparam BASE = tc * LV_FOLD_W;
        wire [LV_TAGE_IDX_W-1:0] lv_fold_idx = lv_ghr_state[BASE+:LV_TAGE_IDX_W];
        wire [LV_TAGE_TAG_W-1:0] lv_fold_tag1 = lv_ghr_state[BASE+LV_TAGE_IDX_W+:LV_TAGE_TAG_W];
        wire [LV_TAGE_TAG_W-2:0] lv_fold_tag2 =
            lv_ghr_state[BASE+LV_TAGE_IDX_W+LV_TAGE_TAG_W+:LV_TAGE_TAG_W-1];
        wire lv_push = lv_upd_acc && ((lv_w_entry_we[tc] != {LV_FB_SLOTS{1'b0}}) ||
            (lv_w_u[tc] != lv_w_u_old[tc]));

        assign lv_tidx_p0[tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W] = lv_pc_index_p0 ^ lv_fold_idx;
        assign lv_ttag_p0[tc*LV_TAGE_TAG_W+:LV_TAGE_TAG_W] = lv_bp_pc_p0[LV_TAGE_TAG_W:1] ^
            lv_fold_tag1 ^ {lv_fold_tag2, 1'b0};

        lv_bpd_tage u_tage (
            .clk(clk),
            .rst_n(rst_n),
            .lv_rd_p0(lv_bp_valid_p0),
            .lv_idx_p0(lv_tidx_p0[tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W]),
            .lv_tag_p1(lv_ttag_p1[tc*LV_TAGE_TAG_W+:LV_TAGE_TAG_W]),
            .lv_hit_p1(lv_thit_p1[tc*LV_FB_SLOTS+:LV_FB_SLOTS]),
            .lv_ctr_p1(lv_tctr_p1[tc*LV_FB_SLOTS*TCTR_W+:LV_FB_SLOTS*TCTR_W]),
            .lv_u_p1(lv_tu_p1[tc*LV_FB_SLOTS+:LV_FB_SLOTS]),
            .lv_wq_push(lv_push),
            .lv_wq_set(lv_bpd_upd_meta[META_TIDX_LO+tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W]),
            .lv_wq_we({lv_w_u[tc] != lv_w_u_old[tc], lv_w_entry_we[tc]}),
            .lv_wq_entry0({
              lv_bpd_upd_meta[META_TTAG_LO+tc*LV_TAGE_TAG_W+:LV_TAGE_TAG_W], lv_w_ctr[tc][0]
            }),
            .lv_wq_entry1({
              lv_bpd_upd_meta[META_TTAG_LO+tc*LV_TAGE_TAG_W+:LV_TAGE_TAG_W], lv_w_ctr[tc][1]
            }),
            .lv_wq_u(lv_w_u[tc]),
            .lv_wq_full(lv_tq_full[tc]),
            .lv_wq_empty(lv_tq_empty[tc]),
            .lv_sweep_go(lv_sweep_go),
            .lv_sweep_set(lv_sweep_set_q),
            .lv_obs_entry_we(lv_obs_tage_we[tc*LV_FB_SLOTS+:LV_FB_SLOTS]),
            .lv_obs_set(lv_obs_tage_set[tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W]),
            .lv_obs_entry_data(lv_obs_tage_data[tc*LV_FB_SLOTS*ENTRY_W+:LV_FB_SLOTS*ENTRY_W]),
            .lv_obs_u_we(lv_obs_u_we[tc]),
            .lv_obs_u_data(lv_obs_u_data[tc*LV_FB_SLOTS+:LV_FB_SLOTS])
        );
      end else begin : g_unused
        assign lv_tidx_p0[tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W] = {LV_TAGE_IDX_W{1'b0}};
        assign lv_ttag_p0[tc*LV_TAGE_TAG_W+:LV_TAGE_TAG_W] = {LV_TAGE_TAG_W{1'b0}};
        assign lv_thit_p1[tc*LV_FB_SLOTS+:LV_FB_SLOTS] = {LV_FB_SLOTS{1'b0}};
        assign lv_tctr_p1[tc*LV_FB_SLOTS*TCTR_W+:LV_FB_SLOTS*TCTR_W] =
            {(LV_FB_SLOTS * TCTR_W) {1'b0}};
        assign lv_tu_p1[tc*LV_FB_SLOTS+:LV_FB_SLOTS] = {LV_FB_SLOTS{1'b0}};
        assign lv_tq_full[tc] = 1'b0;
        assign lv_tq_empty[tc] = 1'b1;
        assign lv_obs_tage_we[tc*LV_FB_SLOTS+:LV_FB_SLOTS] = {LV_FB_SLOTS{1'b0}};
        assign lv_obs_tage_set[tc*LV_TAGE_IDX_W+:LV_TAGE_IDX_W] = {LV_TAGE_IDX_W{1'b0}};
        assign lv_obs_tage_data[tc*LV_FB_SLOTS*ENTRY_W+:LV_FB_SLOTS*ENTRY_W] =
            {(LV_FB_SLOTS * ENTRY_W) {1'b0}};
        assign lv_obs_u_we[tc] = 1'b0;
        assign lv_obs_u_data[tc*LV_FB_SLOTS+:LV_FB_SLOTS] = {LV_FB_SLOTS{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    lv_tidx_p1 <= lv_tidx_p0;
    lv_ttag_p1 <= lv_ttag_p0;
    lv_tidx_p2 <= lv_tidx_p1;
    lv_ttag_p2 <= lv_ttag_p1;
  end

  assign lv_any_full = lv_bim_full || (lv_tq_full != {LV_TAGE_MAX{1'b0}});
  assign lv_queues_empty = lv_bim_empty && (lv_tq_empty == {LV_TAGE_MAX{1'b1}});

  // ===========================================================================
  // Loop predictor
  // ===========================================================================

  reg  [ LOOP_TAG_W-1:0] lv_loop_tag_p1;
  wire [LV_FB_SLOTS-1:0] lv_loop_use_p1;
  wire [LV_FB_SLOTS-1:0] lv_loop_dir_p1;
  reg  [LV_FB_SLOTS-1:0] lv_upd_tage_dir;
  reg  [LV_FB_SLOTS-1:0] lv_upd_loop_use;
  reg  [LV_FB_SLOTS-1:0] lv_upd_loop_dir;

  always @(posedge clk) begin
    lv_loop_tag_p1 <= lv_bp_pc_p0[LOOP_TAG_W:1];
  end

  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_upd_tage_dir[slot] = lv_bpd_upd_meta[META_SLOT_LO+slot*SLOT_META_W+SF_TAGE];
      lv_upd_loop_use[slot] = lv_bpd_upd_meta[META_SLOT_LO+slot*SLOT_META_W+SF_LOOP_USE];
      lv_upd_loop_dir[slot] = lv_bpd_upd_meta[META_SLOT_LO+slot*SLOT_META_W+SF_LOOP_DIR];
    end
  end

  lv_bpd_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_tag_p1       (lv_loop_tag_p1),
      .lv_use_p1       (lv_loop_use_p1),
      .lv_pdir_p1      (lv_loop_dir_p1),
      .lv_ckpt_p2      (lv_loop_ckpt_p2),
      .lv_hist_shift_p2(lv_hist_shift_p2),
      .lv_hist_bits_p2 (lv_hist_bits_p2),
      .lv_fix_valid    (lv_hist_fix_valid),
      .lv_fix_ckpt     (lv_hist_fix_state[LV_GHR_STATE_W+:LV_LOOP_CKPT_W]),
      .lv_fix_shift    (lv_hist_fix_shift),
      .lv_fix_bits     (lv_hist_fix_bits),
      .lv_cmt_restore  (lv_hist_cmt_restore),
      .lv_upd_valid    (lv_upd_acc),
      .lv_upd_tag      (lv_bpd_upd_pc[LOOP_TAG_W:1]),
      .lv_upd_cond     (lv_bpd_upd_cond),
      .lv_upd_taken    (lv_bpd_upd_taken),
      .lv_upd_tage_dir (lv_upd_tage_dir),
      .lv_upd_loop_use (lv_upd_loop_use),
      .lv_upd_loop_dir (lv_upd_loop_dir),
      .lv_upd_lost     (lv_bpd_upd_lost)
  );

  // ===========================================================================
  // Direction, formed at the end of p1
  // ===========================================================================

  wire [LV_FB_SLOTS-1:0] lv_final_p2;
  wire [SLOT_META_W*LV_FB_SLOTS-1:0] lv_slot_meta_p2;

  lv_bpd_sel u_sel (
      .clk            (clk),
      .lv_thit_p1     (lv_thit_p1),
      .lv_tctr_p1     (lv_tctr_p1),
      .lv_tu_p1       (lv_tu_p1),
      .lv_bim_taken_p1(lv_bpd_taken_p1),
      .lv_use_alt_p1  (lv_use_alt_q[UA_W-1]),
      .lv_loop_use_p1 (lv_loop_use_p1),
      .lv_loop_dir_p1 (lv_loop_dir_p1),
      .lv_final_p2    (lv_final_p2),
      .lv_slot_meta_p2(lv_slot_meta_p2)
  );

  assign lv_bpd_taken_p2 = lv_final_p2;
  assign lv_bpd_meta_p2  = {lv_slot_meta_p2, lv_ttag_p2, lv_tidx_p2, lv_bim_ctr_p2, lv_bim_idx_p2};

endmodule
