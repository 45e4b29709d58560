// =============================================================================
// lv_pred_table.v : predication table, learner writes and confidence
// =============================================================================

module lv_pred_table (
    clk,
    rst_n,
    lv_conv_wr_valid,
    lv_conv_wr_pc,
    lv_conv_wr_type,
    lv_conv_wr_backward,
    lv_conv_wr_target,
    lv_conv_wr_reconv,
    lv_conv_wr_size,
    lv_pred_new_valid,
    lv_pred_new_entry,
    lv_pred_trn_valid,
    lv_pred_trn_pc,
    lv_pred_trn_slot,
    lv_pred_trn_cond,
    lv_pred_trn_taken,
    lv_pred_trn_meta,
    lv_pred_trn_div,
    lv_pred_inv_valid,
    lv_pred_inv_entry,
    lv_pred_flush_avoid,
    lv_div_valid,
    lv_div_pc,
    lv_kill,
    lv_valid,
    lv_conf_ok,
    lv_tfirst,
    lv_pc,
    lv_target,
    lv_reconv,
    lv_type,
    lv_back
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_PRED_N;
  localparam IDX_W = LV_PRED_IDX_W;
  localparam PC_W = LV_PRED_PC_W;
  localparam CONF_W = LV_PRED_CONF_W;
  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam HI_W = PC_W - LV_FB_HW_W;

  input wire clk;
  input wire rst_n;

  // Learner write
  input wire lv_conv_wr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_conv_wr_pc;
  input wire [LV_VA_W-1:0] lv_conv_wr_target;
  input wire [LV_VA_W-1:0] lv_conv_wr_reconv;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_CONV_W-1:0] lv_conv_wr_type;
  input wire lv_conv_wr_backward;
  input wire [LV_SIZE_W-1:0] lv_conv_wr_size;
  output reg lv_pred_new_valid;
  output reg [IDX_W-1:0] lv_pred_new_entry;

  // Training, one retired block a cycle
  input wire lv_pred_trn_valid;
  // Only the slot offsets locate the slots, and bit 0 of a PC is zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_pred_trn_pc;
  input wire [SLOTS_W-1:0] lv_pred_trn_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_FB_SLOTS-1:0] lv_pred_trn_cond;
  input wire [LV_FB_SLOTS-1:0] lv_pred_trn_taken;
  input wire [LV_PRED_META_W-1:0] lv_pred_trn_meta;
  input wire lv_pred_trn_div;
  output wire lv_pred_inv_valid;
  output wire [IDX_W-1:0] lv_pred_inv_entry;
  output wire lv_pred_flush_avoid;

  // Diverged guard resolution
  input wire lv_div_valid;
  input wire [PC_W-1:0] lv_div_pc;

  // Table contents for the match, the region and the read ports
  output wire [N-1:0] lv_kill;
  output wire [N-1:0] lv_valid;
  output wire [N-1:0] lv_conf_ok;
  output wire [N-1:0] lv_tfirst;
  output wire [N*PC_W-1:0] lv_pc;
  output wire [N*PC_W-1:0] lv_target;
  output wire [N*PC_W-1:0] lv_reconv;
  output wire [N*LV_CONV_W-1:0] lv_type;
  output wire [N-1:0] lv_back;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [N-1:0] lv_tab_valid_q;
  reg [PC_W-1:0] lv_tab_pc_q[0:N-1];
  reg [PC_W-1:0] lv_tab_target_q[0:N-1];
  reg [PC_W-1:0] lv_tab_reconv_q[0:N-1];
  reg [LV_CONV_W-1:0] lv_tab_type_q[0:N-1];
  reg [N-1:0] lv_tab_back_q;
  reg [LV_SIZE_W-1:0] lv_tab_size_q[0:N-1];
  reg [CONF_W-1:0] lv_tab_conf_q[0:N-1];

  reg [LV_PRED_LFSR_W-1:0] lv_lfsr_q;
  reg [IDX_W-1:0] lv_repl_q;

  // Observation point, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [N-1:0] lv_obs_mask_q;
  reg [N-1:0] lv_obs_learn_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_out
      assign lv_pc[g*PC_W+:PC_W] = lv_tab_pc_q[g];
      assign lv_target[g*PC_W+:PC_W] = lv_tab_target_q[g];
      assign lv_reconv[g*PC_W+:PC_W] = lv_tab_reconv_q[g];
      assign lv_type[g*LV_CONV_W+:LV_CONV_W] = lv_tab_type_q[g];
      assign lv_conf_ok[g] = lv_tab_conf_q[g] >= LV_PRED_CONF_HALF[CONF_W-1:0];
      assign lv_tfirst[g] = lv_tab_back_q[g] || (lv_tab_type_q[g] == LV_CONV_TYPE3);
    end
  endgenerate

  assign lv_valid = lv_tab_valid_q;
  assign lv_back  = lv_tab_back_q;

  // ===========================================================================
  // Arrival registers
  // ===========================================================================

  // The learner write, the training block and the divergence are applied in
  // the cycle after they arrive, so that the searches start from flops.
  reg lv_wr_valid_q;
  reg [PC_W-1:0] lv_wr_pc_q;
  reg [PC_W-1:0] lv_wr_target_q;
  reg [PC_W-1:0] lv_wr_reconv_q;
  reg [LV_CONV_W-1:0] lv_wr_type_q;
  reg lv_wr_back_q;
  reg [LV_SIZE_W-1:0] lv_wr_size_q;
  reg lv_trn_valid_q;
  reg [PC_W-1:0] lv_trn_pc_q;
  reg [LV_FB_SLOTS*LV_FB_HW_W-1:0] lv_trn_off_q;
  reg [LV_FB_SLOTS-1:0] lv_trn_cond_q;
  reg [LV_FB_SLOTS-1:0] lv_trn_taken_q;
  reg [LV_PRED_META_W-1:0] lv_trn_meta_q;
  reg lv_trn_div_q;
  reg lv_div_valid_q;
  reg [PC_W-1:0] lv_div_pc_q;

  wire [LV_FB_SLOTS*LV_FB_HW_W-1:0] lv_trn_off_in = {
    lv_pred_trn_slot[LV_SI_W+LV_SI_OFF_LO+:LV_FB_HW_W], lv_pred_trn_slot[LV_SI_OFF_LO+:LV_FB_HW_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wr_valid_q  <= 1'b0;
      lv_trn_valid_q <= 1'b0;
      lv_div_valid_q <= 1'b0;
    end else begin
      lv_wr_valid_q  <= lv_conv_wr_valid;
      lv_trn_valid_q <= lv_pred_trn_valid;
      lv_div_valid_q <= lv_div_valid;
    end
  end

  always @(posedge clk) begin
    if (lv_conv_wr_valid) begin
      lv_wr_pc_q     <= lv_conv_wr_pc[LV_VA_W-1:1];
      lv_wr_target_q <= lv_conv_wr_target[LV_VA_W-1:1];
      lv_wr_reconv_q <= lv_conv_wr_reconv[LV_VA_W-1:1];
      lv_wr_type_q   <= lv_conv_wr_type;
      lv_wr_back_q   <= lv_conv_wr_backward;
      lv_wr_size_q   <= lv_conv_wr_size;
    end
    if (lv_pred_trn_valid) begin
      lv_trn_pc_q    <= lv_pred_trn_pc[LV_VA_W-1:1];
      lv_trn_off_q   <= lv_trn_off_in;
      lv_trn_cond_q  <= lv_pred_trn_cond;
      lv_trn_taken_q <= lv_pred_trn_taken;
      lv_trn_meta_q  <= lv_pred_trn_meta;
      lv_trn_div_q   <= lv_pred_trn_div;
    end
    if (lv_div_valid) begin
      lv_div_pc_q <= lv_div_pc;
    end
  end

  // ===========================================================================
  // Learner write, entry choice
  // ===========================================================================

  // The same-PC search runs in the arrival cycle against the table as it is
  // before the previous write, which is then folded in.
  reg [N-1:0] lv_same_in;
  reg [N-1:0] lv_same_q;
  reg [N-1:0] lv_prev_q;
  reg lv_eq_prev_q;
  reg [N-1:0] lv_low;
  reg [N-1:0] lv_low_up;
  integer i;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      lv_same_in[i] = lv_tab_valid_q[i] && (lv_tab_pc_q[i] == lv_conv_wr_pc[LV_VA_W-1:1]);
      lv_low[i]     = lv_tab_conf_q[i] < LV_PRED_CONF_HALF[CONF_W-1:0];
      lv_low_up[i]  = lv_low[i] && (i >= lv_repl_q);
    end
  end

  wire [N-1:0] lv_same = (lv_same_q & ~lv_prev_q) | (lv_eq_prev_q ? lv_prev_q : {N{1'b0}});

  // Lowest set bit as a one-hot vector, found in groups of eight so that no
  // priority chain runs over all 32 entries
  function [N-1:0] first_one;
    input [N-1:0] vec;
    reg [N/8-1:0] any;
    reg [N/8-1:0] lower;
    reg seen;
    integer grp;
    integer k;
    begin
      for (grp = 0; grp < N / 8; grp = grp + 1) begin
        any[grp] = |vec[grp*8+:8];
      end
      for (grp = 0; grp < N / 8; grp = grp + 1) begin
        lower[grp] = 1'b0;
        for (k = 0; k < grp; k = k + 1) begin
          lower[grp] = lower[grp] | any[k];
        end
      end
      for (grp = 0; grp < N / 8; grp = grp + 1) begin
        seen = lower[grp];
        for (k = 0; k < 8; k = k + 1) begin
          first_one[grp*8+k] = vec[grp*8+k] && !seen;
          seen = seen | vec[grp*8+k];
        end
      end
    end
  endfunction

  function [IDX_W-1:0] one_hot_index;
    input [N-1:0] vec;
    integer k;
    begin
      one_hot_index = {IDX_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (vec[k]) one_hot_index = one_hot_index | k[IDX_W-1:0];
      end
    end
  endfunction

  // Guard PCs are unique, so the same-PC vector is one-hot. The other
  // candidates come from flops and are decoded while the search settles.
  wire lv_hit_same = |lv_same;
  wire lv_has_free = !(&lv_tab_valid_q);
  wire lv_has_low_up = |lv_low_up;
  wire lv_has_low = |lv_low;
  wire [N-1:0] lv_free_one = first_one(~lv_tab_valid_q);
  wire [N-1:0] lv_low_up_one = first_one(lv_low_up);
  wire [N-1:0] lv_low_one = first_one(lv_low);
  wire [N-1:0] lv_repl_one = {{(N - 1) {1'b0}}, 1'b1} << lv_repl_q;
  wire [N-1:0] lv_alloc_one = lv_has_free ? lv_free_one : lv_has_low_up ? lv_low_up_one :
      lv_has_low ? lv_low_one : lv_repl_one;
  wire [N-1:0] lv_wr_one = lv_hit_same ? lv_same : lv_alloc_one;
  wire [IDX_W-1:0] lv_wr_idx = one_hot_index(lv_wr_one);

  wire lv_wr_alloc = lv_wr_valid_q && !lv_hit_same;
  wire lv_wr_replace = lv_wr_alloc && !lv_has_free;

  assign lv_kill = lv_wr_valid_q ? lv_wr_one : {N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_same_q    <= {N{1'b0}};
      lv_prev_q    <= {N{1'b0}};
      lv_eq_prev_q <= 1'b0;
    end else begin
      lv_same_q    <= lv_same_in;
      lv_prev_q    <= lv_kill;
      lv_eq_prev_q <= lv_wr_valid_q && (lv_wr_pc_q == lv_conv_wr_pc[LV_VA_W-1:1]);
    end
  end

  // ===========================================================================
  // Confidence training
  // ===========================================================================

  function [LV_PRED_LFSR_W-1:0] lfsr_next;
    input [LV_PRED_LFSR_W-1:0] s;
    begin
      lfsr_next = {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
    end
  endfunction

  function [LV_PRED_DRAW_W-1:0] draw_limit;
    input [LV_SIZE_W-1:0] size;
    begin
      case (size)
        2'd0: draw_limit = LV_PRED_DRAW_K0[LV_PRED_DRAW_W-1:0];
        2'd1: draw_limit = LV_PRED_DRAW_K1[LV_PRED_DRAW_W-1:0];
        2'd2: draw_limit = LV_PRED_DRAW_K2[LV_PRED_DRAW_W-1:0];
        default: draw_limit = LV_PRED_DRAW_K3[LV_PRED_DRAW_W-1:0];
      endcase
    end
  endfunction

  // PC incrementer
  `include "lv_pc_inc.vh"

  // Slot PCs in halfwords, the block start plus the slot offset. They are
  // formed from the arrival registers beside the table read of the slot entry.
  wire [HI_W-1:0] lv_trn_hi = lv_trn_pc_q[PC_W-1:LV_FB_HW_W];
  wire [HI_W-1:0] lv_trn_hi1 = inc_hi(lv_trn_hi);
  reg [LV_FB_SLOTS*PC_W-1:0] lv_trn_spc;
  reg [LV_FB_HW_W:0] lv_trn_low;
  integer p;

  always @(*) begin
    for (p = 0; p < LV_FB_SLOTS; p = p + 1) begin
      lv_trn_low = {1'b0, lv_trn_pc_q[LV_FB_HW_W-1:0]} + {1'b0, lv_trn_off_q[p*LV_FB_HW_W+:LV_FB_HW_W]};
      lv_trn_spc[p*PC_W+:PC_W] = {
        (lv_trn_low[LV_FB_HW_W] ? lv_trn_hi1 : lv_trn_hi), lv_trn_low[LV_FB_HW_W-1:0]
      };
    end
  end

  reg [LV_FB_SLOTS-1:0] lv_ev;
  reg [LV_FB_SLOTS-1:0] lv_up;
  reg [LV_FB_SLOTS-1:0] lv_down;
  reg [IDX_W*LV_FB_SLOTS-1:0] lv_ev_idx;
  reg [LV_PRED_LFSR_W-1:0] lv_draw_state;
  reg [LV_PRED_SM_W-1:0] lv_sm;
  reg [IDX_W-1:0] lv_se;
  integer s;

  // Slot 0 draws first, and each event moves the LFSR by one step
  always @(*) begin
    lv_draw_state = lv_lfsr_q;
    for (s = 0; s < LV_FB_SLOTS; s = s + 1) begin
      lv_sm = lv_trn_meta_q[s*LV_PRED_SM_W+:LV_PRED_SM_W];
      lv_se = lv_sm[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO];
      lv_ev[s] = lv_trn_valid_q && lv_trn_cond_q[s] && lv_sm[LV_PRED_SM_HIT] &&
          lv_tab_valid_q[lv_se] && (lv_tab_pc_q[lv_se] == lv_trn_spc[s*PC_W+:PC_W]);
      lv_ev_idx[s*IDX_W+:IDX_W] = lv_se;
      lv_up[s] = lv_ev[s] && (lv_sm[LV_PRED_SM_DIR] != lv_trn_taken_q[s]);
      lv_down[s] = lv_ev[s] && (lv_sm[LV_PRED_SM_DIR] == lv_trn_taken_q[s]) &&
          (lv_draw_state[LV_PRED_DRAW_W-1:0] < draw_limit(lv_tab_size_q[lv_se]));
      if (lv_ev[s]) lv_draw_state = lfsr_next(lv_draw_state);
    end
  end

  // Divergence search, at most one entry holds the guard's PC
  reg [N-1:0] lv_div_hit;
  integer d;

  always @(*) begin
    for (d = 0; d < N; d = d + 1) begin
      lv_div_hit[d] = lv_div_valid_q && lv_tab_valid_q[d] && (lv_tab_pc_q[d] == lv_div_pc_q);
    end
  end

  // The events are registered and the counters written a cycle later. An
  // entry that the learner allocated in between takes no update, as if the
  // training had come first and the write had overwritten it.
  reg [LV_FB_SLOTS-1:0] lv_up_q;
  reg [LV_FB_SLOTS-1:0] lv_down_q;
  reg [LV_FB_SLOTS-1:0] lv_ev_q;
  reg [IDX_W*LV_FB_SLOTS-1:0] lv_ev_idx_q;
  reg [N-1:0] lv_div_q;
  reg [N-1:0] lv_alloc_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ev_q         <= {LV_FB_SLOTS{1'b0}};
      lv_div_q        <= {N{1'b0}};
      lv_alloc_prev_q <= {N{1'b0}};
    end else begin
      lv_ev_q         <= lv_ev;
      lv_div_q        <= lv_div_hit;
      lv_alloc_prev_q <= lv_wr_alloc ? lv_kill : {N{1'b0}};
    end
  end

  always @(posedge clk) begin
    lv_up_q     <= lv_up;
    lv_down_q   <= lv_down;
    lv_ev_idx_q <= lv_ev_idx;
  end

  // Two slots of one block never name the same entry. A divergence comes
  // after the events of its cycle and clears the counter.
  reg [CONF_W-1:0] lv_conf_trained[0:N-1];
  reg [N-1:0] lv_trained;
  integer e;
  integer t;

  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      lv_conf_trained[e] = lv_tab_conf_q[e];
      lv_trained[e] = 1'b0;
      for (t = 0; t < LV_FB_SLOTS; t = t + 1) begin
        if (lv_ev_q[t] && !lv_alloc_prev_q[e] && (lv_ev_idx_q[t*IDX_W+:IDX_W] == e[IDX_W-1:0])) begin
          lv_trained[e] = 1'b1;
          if (lv_up_q[t] && (lv_tab_conf_q[e] != LV_PRED_CONF_MAX[CONF_W-1:0])) begin
            lv_conf_trained[e] = lv_tab_conf_q[e] + 1'b1;
          end else if (lv_down_q[t] && (lv_tab_conf_q[e] != {CONF_W{1'b0}})) begin
            lv_conf_trained[e] = lv_tab_conf_q[e] - 1'b1;
          end
        end
      end
      if (lv_div_q[e] && !lv_alloc_prev_q[e]) begin
        lv_trained[e] = 1'b1;
        lv_conf_trained[e] = {CONF_W{1'b0}};
      end
    end
  end


  // Involvement and avoided flush of a retired predicated guard
  wire [LV_PRED_SM_W-1:0] lv_sm0 = lv_trn_meta_q[0+:LV_PRED_SM_W];
  wire [LV_PRED_SM_W-1:0] lv_sm1 = lv_trn_meta_q[LV_PRED_SM_W+:LV_PRED_SM_W];
  wire lv_inv0 = lv_trn_cond_q[0] && lv_sm0[LV_PRED_SM_GUARD];
  wire lv_inv1 = lv_trn_cond_q[1] && lv_sm1[LV_PRED_SM_GUARD];
  wire lv_avoid0 = lv_inv0 && (lv_sm0[LV_PRED_SM_DIR] != lv_trn_taken_q[0]);
  wire lv_avoid1 = lv_inv1 && (lv_sm1[LV_PRED_SM_DIR] != lv_trn_taken_q[1]);

  assign lv_pred_inv_valid = lv_trn_valid_q && (lv_inv0 || lv_inv1);
  assign lv_pred_inv_entry = lv_inv0 ? lv_sm0[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO] :
      lv_sm1[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO];
  // A diverged instance still counts its involvement, but its guard flushed
  assign lv_pred_flush_avoid = lv_trn_valid_q && !lv_trn_div_q && (lv_avoid0 || lv_avoid1);

  // ===========================================================================
  // Registers
  // ===========================================================================

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_tab_valid_q    <= {N{1'b0}};
      lv_tab_back_q     <= {N{1'b0}};
      lv_lfsr_q         <= LV_PRED_LFSR_SEED;
      lv_repl_q         <= {IDX_W{1'b0}};
      lv_obs_mask_q     <= {N{1'b0}};
      lv_obs_learn_q    <= {N{1'b0}};
      lv_pred_new_valid <= 1'b0;
      lv_pred_new_entry <= {IDX_W{1'b0}};
      for (r = 0; r < N; r = r + 1) begin
        lv_tab_pc_q[r]     <= {PC_W{1'b0}};
        lv_tab_target_q[r] <= {PC_W{1'b0}};
        lv_tab_reconv_q[r] <= {PC_W{1'b0}};
        lv_tab_type_q[r]   <= LV_CONV_NONE;
        lv_tab_size_q[r]   <= {LV_SIZE_W{1'b0}};
        lv_tab_conf_q[r]   <= {CONF_W{1'b0}};
      end
    end else begin
      lv_lfsr_q <= lv_draw_state;

      for (r = 0; r < N; r = r + 1) begin
        lv_tab_conf_q[r] <= lv_conf_trained[r];
      end

      for (r = 0; r < N; r = r + 1) begin
        if (lv_kill[r]) begin
          lv_tab_valid_q[r]  <= 1'b1;
          lv_tab_pc_q[r]     <= lv_wr_pc_q;
          lv_tab_target_q[r] <= lv_wr_target_q;
          lv_tab_reconv_q[r] <= lv_wr_reconv_q;
          lv_tab_type_q[r]   <= lv_wr_type_q;
          lv_tab_back_q[r]   <= lv_wr_back_q;
          lv_tab_size_q[r]   <= lv_wr_size_q;
          if (!lv_hit_same) begin
            lv_tab_conf_q[r] <= {CONF_W{1'b0}};
          end
        end
      end

      if (lv_wr_replace) begin
        lv_repl_q <= lv_wr_idx + 1'b1;
      end

      lv_obs_mask_q     <= lv_trained | lv_kill;
      lv_obs_learn_q    <= lv_kill;
      lv_pred_new_valid <= lv_wr_alloc;
      lv_pred_new_entry <= lv_wr_idx;
    end
  end

endmodule
