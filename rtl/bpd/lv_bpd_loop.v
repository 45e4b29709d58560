// =============================================================================
// lv_bpd_loop.v : loop predictor with speculative and committed counts
// =============================================================================

module lv_bpd_loop (
    clk,
    rst_n,
    lv_tag_p1,
    lv_use_p1,
    lv_pdir_p1,
    lv_ckpt_p2,
    lv_hist_shift_p2,
    lv_hist_bits_p2,
    lv_fix_valid,
    lv_fix_ckpt,
    lv_fix_shift,
    lv_fix_bits,
    lv_cmt_restore,
    lv_upd_valid,
    lv_upd_tag,
    lv_upd_cond,
    lv_upd_taken,
    lv_upd_tage_dir,
    lv_upd_loop_use,
    lv_upd_loop_dir,
    lv_upd_lost
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_LOOP_N;
  localparam ENT_W = 5;
  localparam TAG_W = 14;
  localparam ITER_W = 10;
  localparam CONF_W = 2;
  localparam AGE_W = 3;
  localparam [ITER_W-1:0] ITER_MAX = {ITER_W{1'b1}};
  localparam [ITER_W-1:0] ITER_UNKNOWN = ITER_MAX;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [ITER_W-1:0] ITER_ONE = {{(ITER_W - 1) {1'b0}}, 1'b1};
  localparam [LV_HIST_SHIFT_W-1:0] SHIFT_NONE = {LV_HIST_SHIFT_W{1'b0}};
  localparam [LV_HIST_SHIFT_W-1:0] SHIFT_ONE = {{(LV_HIST_SHIFT_W - 1) {1'b0}}, 1'b1};

  localparam SEQ_W = 10;
  localparam [SEQ_W-1:0] SEQ_HALF = {1'b1, {(SEQ_W - 1) {1'b0}}};

  // Checkpoint field
  localparam CK_SEQ_LO = 0;
  localparam CK_GEN = SEQ_W;
  localparam CK_ITER_LO = CK_GEN + 1;
  localparam CK_SLOT = CK_ITER_LO + ITER_W;
  localparam CK_HIT = CK_SLOT + 1;
  localparam CK_ENT_LO = CK_HIT + 1;

  input wire clk;
  input wire rst_n;

  // Lookup in p1, result in p2
  input wire [TAG_W-1:0] lv_tag_p1;
  output reg [LV_FB_SLOTS-1:0] lv_use_p1;
  output reg [LV_FB_SLOTS-1:0] lv_pdir_p1;
  output wire [LV_LOOP_CKPT_W-1:0] lv_ckpt_p2;
  input wire [LV_HIST_SHIFT_W-1:0] lv_hist_shift_p2;
  input wire [LV_FB_SLOTS-1:0] lv_hist_bits_p2;

  // Repair and restore
  input wire lv_fix_valid;
  input wire [LV_LOOP_CKPT_W-1:0] lv_fix_ckpt;
  input wire [LV_HIST_SHIFT_W-1:0] lv_fix_shift;
  input wire [LV_FB_SLOTS:0] lv_fix_bits;
  input wire lv_cmt_restore;

  // Training
  input wire lv_upd_valid;
  input wire [TAG_W-1:0] lv_upd_tag;
  input wire [LV_FB_SLOTS-1:0] lv_upd_cond;
  input wire [LV_FB_SLOTS-1:0] lv_upd_taken;
  input wire [LV_FB_SLOTS-1:0] lv_upd_tage_dir;
  input wire [LV_FB_SLOTS-1:0] lv_upd_loop_use;
  input wire [LV_FB_SLOTS-1:0] lv_upd_loop_dir;
  input wire lv_upd_lost;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [N-1:0] lv_loop_valid_q;
  reg [N*TAG_W-1:0] lv_loop_tag_q;
  reg [N-1:0] lv_loop_slot_q;
  reg [N-1:0] lv_loop_dir_q;
  reg [N*ITER_W-1:0] lv_loop_trip_q;
  reg [N*ITER_W-1:0] lv_loop_spec_q;
  reg [N*ITER_W-1:0] lv_loop_cmt_q;
  reg [N*CONF_W-1:0] lv_loop_conf_q;
  reg [N*AGE_W-1:0] lv_loop_age_q;

  // cmt counts every execution since the last exit, and the allocation parity
  reg [N-1:0] lv_loop_sync_q;
  reg [N-1:0] lv_loop_gen_q;

  reg [ENT_W-1:0] lv_track_ent_q;

  // Block sequence number, advanced by every p2 block that shifts, and the
  // number at each entry's last speculative step
  reg [SEQ_W-1:0] lv_seq_q;
  reg [N*SEQ_W-1:0] lv_loop_seq_q;

  function [ITER_W-1:0] iter_step;
    input [ITER_W-1:0] iter;
    input exit;
    begin
      if (exit) begin
        iter_step = {ITER_W{1'b0}};
      end else begin
        iter_step = (iter == ITER_MAX) ? iter : iter + 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Search in p1
  // ===========================================================================

  reg [LV_FB_SLOTS-1:0] lv_hit_p1;
  reg [ENT_W-1:0] lv_ent_p1[0:LV_FB_SLOTS-1];
  reg [N-1:0] lv_match_p1[0:LV_FB_SLOTS-1];
  reg [LV_FB_SLOTS-1:0] lv_hit_p2;
  reg [ENT_W-1:0] lv_ent_p2[0:LV_FB_SLOTS-1];
  reg [N-1:0] lv_match_p2[0:LV_FB_SLOTS-1];
  reg [ITER_W-1:0] lv_iter_p2[0:LV_FB_SLOTS-1];
  reg [LV_FB_SLOTS-1:0] lv_gen_p2;
  reg [LV_FB_SLOTS-1:0] lv_live_p2;
  integer entry;
  integer slot;

  // Every entry's direction and use for the three counts a lookup can see:
  // the count as it stands, after a continue and after an exit of the p2
  // block. They depend on flops only and are ready when the tag compare is.
  // A count of 1,023 is unknown and is never used.
  reg [N-1:0] lv_pred_stay;
  reg [N-1:0] lv_pred_next;
  reg [N-1:0] lv_pred_zero;
  reg [N-1:0] lv_conf_full;
  reg [N-1:0] lv_use_stay;
  reg [N-1:0] lv_use_next;
  reg [ITER_W:0] lv_trip_wide;
  reg [ITER_W:0] lv_spec_wide;
  reg [ITER_W:0] lv_next_wide;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      lv_trip_wide = {1'b0, lv_loop_trip_q[entry*ITER_W+:ITER_W]};
      lv_spec_wide = {1'b0, lv_loop_spec_q[entry*ITER_W+:ITER_W]};
      lv_next_wide = {1'b0, iter_step(lv_loop_spec_q[entry*ITER_W+:ITER_W], 1'b0)};
      lv_pred_stay[entry] = lv_loop_dir_q[entry] ~^ (lv_spec_wide + 1'b1 == lv_trip_wide);
      lv_pred_next[entry] = lv_loop_dir_q[entry] ~^ (lv_next_wide + 1'b1 == lv_trip_wide);
      lv_pred_zero[entry] = lv_loop_dir_q[entry] ~^ (lv_trip_wide == {{ITER_W{1'b0}}, 1'b1});
      lv_conf_full[entry] = (lv_loop_conf_q[entry*CONF_W+:CONF_W] == CONF_MAX);
      lv_use_stay[entry] = lv_conf_full[entry] &&
          (lv_loop_spec_q[entry*ITER_W+:ITER_W] != ITER_UNKNOWN);
      lv_use_next[entry] = lv_conf_full[entry] &&
          (iter_step(lv_loop_spec_q[entry*ITER_W+:ITER_W], 1'b0) != ITER_UNKNOWN);
    end
  end

  // Training never leaves two valid entries with one tag and slot, so at
  // most one bit of a match vector is set
  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        lv_match_p1[slot][entry] = lv_loop_valid_q[entry] &&
            (lv_loop_slot_q[entry] == slot[0]) &&
            (lv_loop_tag_q[entry*TAG_W+:TAG_W] == lv_tag_p1);
      end
      lv_hit_p1[slot] = (lv_match_p1[slot] != {N{1'b0}});
      lv_ent_p1[slot] = {ENT_W{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (lv_match_p1[slot][entry]) begin
          lv_ent_p1[slot] = lv_ent_p1[slot] | entry[ENT_W-1:0];
        end
      end
    end
  end

  // A p2 hit whose entry was allocated again since p1 steps nothing
  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_live_p2[slot] = lv_hit_p2[slot] && (lv_gen_p2[slot] == lv_loop_gen_q[lv_ent_p2[slot]]);
    end
  end

  // The p2 block updates the count at the end of this cycle, and its late
  // shift bits only select between the precomputed directions
  reg [ITER_W-1:0] lv_base_p1;
  reg lv_dir_p1;
  reg lv_step_p1;
  reg lv_exit_p1;
  reg [ITER_W-1:0] lv_iter_p1[0:LV_FB_SLOTS-1];

  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_base_p1 = lv_loop_spec_q[lv_ent_p1[slot]*ITER_W+:ITER_W];
      lv_dir_p1 = |(lv_match_p1[slot] & lv_loop_dir_q);
      lv_step_p1 = lv_live_p2[slot] && ((lv_match_p1[slot] & lv_match_p2[slot]) != {N{1'b0}}) &&
          (lv_hist_shift_p2 > slot[LV_HIST_SHIFT_W-1:0]);
      lv_exit_p1 = (lv_hist_bits_p2[slot] == lv_dir_p1);
      lv_iter_p1[slot] = lv_step_p1 ? iter_step(lv_base_p1, lv_exit_p1) : lv_base_p1;
      if (!lv_step_p1) begin
        lv_use_p1[slot]  = |(lv_match_p1[slot] & lv_use_stay);
        lv_pdir_p1[slot] = |(lv_match_p1[slot] & lv_pred_stay);
      end else if (lv_exit_p1) begin
        lv_use_p1[slot]  = |(lv_match_p1[slot] & lv_conf_full);
        lv_pdir_p1[slot] = |(lv_match_p1[slot] & lv_pred_zero);
      end else begin
        lv_use_p1[slot]  = |(lv_match_p1[slot] & lv_use_next);
        lv_pdir_p1[slot] = |(lv_match_p1[slot] & lv_pred_next);
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_ent_p2[slot]   <= lv_ent_p1[slot];
      lv_match_p2[slot] <= lv_match_p1[slot];
      lv_iter_p2[slot]  <= lv_iter_p1[slot];
      lv_gen_p2[slot]   <= |(lv_match_p1[slot] & lv_loop_gen_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_hit_p2 <= {LV_FB_SLOTS{1'b0}};
    end else begin
      lv_hit_p2 <= lv_hit_p1;
    end
  end

  // ===========================================================================
  // Checkpoint of the p2 block
  // ===========================================================================

  wire lv_ck_hit = |lv_hit_p2;
  wire lv_ck_slot = !lv_hit_p2[0];
  wire [ENT_W-1:0] lv_ck_ent = lv_ck_hit ? lv_ent_p2[lv_ck_slot] : lv_track_ent_q;
  wire [ITER_W-1:0] lv_ck_iter = lv_ck_hit ? lv_iter_p2[lv_ck_slot] :
      lv_loop_spec_q[lv_track_ent_q*ITER_W+:ITER_W];
  wire lv_ck_gen = lv_ck_hit ? lv_gen_p2[lv_ck_slot] : lv_loop_gen_q[lv_track_ent_q];

  assign lv_ckpt_p2 = {lv_ck_ent, lv_ck_hit, lv_ck_slot, lv_ck_iter, lv_ck_gen, lv_seq_q};

  // ===========================================================================
  // Training
  // ===========================================================================

  reg [N-1:0] lv_upd_hit;
  reg [LV_FB_SLOTS-1:0] lv_upd_slot_hit;
  reg [N-1:0] lv_valid_t;
  reg [N*ITER_W-1:0] lv_trip_t;
  reg [N*ITER_W-1:0] lv_cmt_t;
  reg [N*CONF_W-1:0] lv_conf_t;
  reg [N*AGE_W-1:0] lv_age_t;
  reg [N-1:0] lv_sync_t;
  reg [N-1:0] lv_dir_t;
  reg [N-1:0] lv_flip_t;
  reg [ITER_W-1:0] lv_next_iter;
  reg lv_outcome;
  reg lv_exit;
  reg lv_loop_dir_t;
  reg lv_wrong_use;

  always @(*) begin
    lv_valid_t = lv_loop_valid_q;
    lv_trip_t = lv_loop_trip_q;
    lv_cmt_t = lv_loop_cmt_q;
    lv_conf_t = lv_loop_conf_q;
    lv_age_t = lv_loop_age_q;
    lv_dir_t = lv_loop_dir_q;
    lv_flip_t = {N{1'b0}};
    lv_sync_t = (lv_upd_valid && lv_upd_lost) ? {N{1'b0}} : lv_loop_sync_q;
    lv_upd_slot_hit = {LV_FB_SLOTS{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      lv_upd_hit[entry] = lv_loop_valid_q[entry] &&
          (lv_loop_tag_q[entry*TAG_W+:TAG_W] == lv_upd_tag);
      lv_outcome = lv_upd_taken[lv_loop_slot_q[entry]];
      lv_wrong_use = lv_upd_loop_use[lv_loop_slot_q[entry]] &&
          (lv_upd_loop_dir[lv_loop_slot_q[entry]] != lv_outcome);
      lv_next_iter = lv_loop_cmt_q[entry*ITER_W+:ITER_W] + 1'b1;
      lv_exit = (lv_outcome == lv_loop_dir_q[entry]);
      lv_loop_dir_t = (lv_next_iter == lv_loop_trip_q[entry*ITER_W+:ITER_W]) ?
          lv_loop_dir_q[entry] : !lv_loop_dir_q[entry];
      if (lv_upd_hit[entry]) begin
        lv_upd_slot_hit[lv_loop_slot_q[entry]] = 1'b1;
      end
      // A used loop direction that proves wrong invalidates the entry, in or
      // out of sync. An entry out of sync only counts until its next exit,
      // because its cmt lacks executions that never reached training.
      if (lv_upd_valid && lv_upd_hit[entry] && lv_upd_cond[lv_loop_slot_q[entry]]) begin
        if (lv_wrong_use) begin
          lv_valid_t[entry] = 1'b0;
        end else if (!lv_sync_t[entry]) begin
          if (lv_exit) begin
            lv_cmt_t[entry*ITER_W+:ITER_W] = {ITER_W{1'b0}};
            lv_sync_t[entry] = 1'b1;
          end else if (lv_next_iter == ITER_MAX) begin
            lv_valid_t[entry] = 1'b0;
          end else begin
            lv_cmt_t[entry*ITER_W+:ITER_W] = lv_next_iter;
          end
        end else if ((lv_loop_conf_q[entry*CONF_W+:CONF_W] == CONF_MAX) &&
                     (lv_loop_dir_t != lv_outcome)) begin
          lv_valid_t[entry] = 1'b0;
        end else if (lv_exit) begin
          lv_cmt_t[entry*ITER_W+:ITER_W] = {ITER_W{1'b0}};

          // Two exits in a row: dir is the body direction, and this
          // execution is the first iteration of the other. Counts taken
          // under the old dir die with it, as at an allocation.
          if (lv_next_iter == ITER_ONE) begin
            lv_dir_t[entry] = !lv_loop_dir_q[entry];
            lv_flip_t[entry] = 1'b1;
            lv_cmt_t[entry*ITER_W+:ITER_W] = ITER_ONE;
            lv_trip_t[entry*ITER_W+:ITER_W] = {ITER_W{1'b0}};
            lv_conf_t[entry*CONF_W+:CONF_W] = {CONF_W{1'b0}};
          end else if (lv_next_iter == lv_loop_trip_q[entry*ITER_W+:ITER_W]) begin
            if (lv_loop_conf_q[entry*CONF_W+:CONF_W] != CONF_MAX) begin
              lv_conf_t[entry*CONF_W+:CONF_W] = lv_loop_conf_q[entry*CONF_W+:CONF_W] + 1'b1;
            end
            lv_age_t[entry*AGE_W+:AGE_W] = AGE_MAX;
          end else begin
            lv_trip_t[entry*ITER_W+:ITER_W] = lv_next_iter;
            lv_conf_t[entry*CONF_W+:CONF_W] = {CONF_W{1'b0}};
          end
        end else if (lv_next_iter == ITER_MAX) begin
          lv_valid_t[entry] = 1'b0;
        end else begin
          lv_cmt_t[entry*ITER_W+:ITER_W] = lv_next_iter;
        end
      end
    end
  end

  // Allocation for the lower mispredicted slot without an entry
  wire [LV_FB_SLOTS-1:0] lv_alloc_want = lv_upd_cond & ~lv_upd_slot_hit &
      (lv_upd_tage_dir ^ lv_upd_taken);
  wire lv_alloc_slot = !lv_alloc_want[0];
  wire lv_alloc_req = lv_upd_valid && (lv_alloc_want != {LV_FB_SLOTS{1'b0}});

  reg lv_free_found;
  reg [ENT_W-1:0] lv_free_ent;
  reg lv_old_found;
  reg [ENT_W-1:0] lv_old_ent;

  always @(*) begin
    lv_free_found = 1'b0;
    lv_free_ent = {ENT_W{1'b0}};
    lv_old_found = 1'b0;
    lv_old_ent = {ENT_W{1'b0}};
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (!lv_valid_t[entry]) begin
        lv_free_found = 1'b1;
        lv_free_ent   = entry[ENT_W-1:0];
      end
      if (lv_age_t[entry*AGE_W+:AGE_W] == {AGE_W{1'b0}}) begin
        lv_old_found = 1'b1;
        lv_old_ent   = entry[ENT_W-1:0];
      end
    end
  end

  wire lv_victim_found = lv_free_found || lv_old_found;
  wire [ENT_W-1:0] lv_victim = lv_free_found ? lv_free_ent : lv_old_ent;
  wire lv_alloc = lv_alloc_req && lv_victim_found;
  wire lv_age_down = lv_alloc_req && !lv_victim_found;

  // ===========================================================================
  // Speculative counts
  // ===========================================================================

  wire [ENT_W-1:0] lv_fix_ent = lv_fix_ckpt[CK_ENT_LO+:ENT_W];
  wire lv_fix_slot = lv_fix_ckpt[CK_SLOT];
  wire lv_fix_step = lv_fix_ckpt[CK_HIT] && (lv_fix_shift > {1'b0, lv_fix_slot});
  wire [ITER_W-1:0] lv_fix_iter = lv_fix_ckpt[CK_ITER_LO+:ITER_W];
  wire lv_fix_exit = (lv_fix_bits[{1'b0, lv_fix_slot}] == lv_loop_dir_q[lv_fix_ent]);
  wire lv_fix_same = (lv_fix_ckpt[CK_GEN] == lv_loop_gen_q[lv_fix_ent]);

  // A confident loop direction from a known count that the repair proves
  // wrong clears conf, which no lost training can then hold back
  wire [ITER_W:0] lv_fix_iter_wide = {1'b0, lv_fix_iter};
  wire [ITER_W:0] lv_fix_trip_wide = {1'b0, lv_loop_trip_q[lv_fix_ent*ITER_W+:ITER_W]};
  wire lv_fix_pred_exit = (lv_fix_iter_wide + 1'b1 == lv_fix_trip_wide);
  wire lv_fix_wrong = lv_fix_valid && !lv_cmt_restore && lv_fix_same && lv_fix_step &&
      lv_conf_full[lv_fix_ent] && (lv_fix_iter != ITER_UNKNOWN) && (lv_fix_pred_exit != lv_fix_exit);

  wire [SEQ_W-1:0] lv_fix_seq = lv_fix_ckpt[CK_SEQ_LO+:SEQ_W];
  wire [SEQ_W-1:0] lv_fix_older = lv_fix_seq - 1'b1;
  wire lv_p2_shift_any = (lv_hist_shift_p2 != SHIFT_NONE);

  reg [N*ITER_W-1:0] lv_spec_next;
  reg [N*SEQ_W-1:0] lv_loop_seq_next;
  reg [SEQ_W-1:0] lv_seq_next;
  reg [SEQ_W-1:0] lv_seq_age;
  reg lv_seq_exit;

  // A repair restores the tracked entry from the checkpoint. Any other entry
  // stepped by the repaired block or a younger one, and every entry at a
  // committed restore, loses its count, because cmt lacks the older
  // executions not yet trained and, out of sync, lost ones. An entry last
  // stepped by the repaired block itself needs no count for an exit there.
  always @(*) begin
    lv_spec_next = lv_loop_spec_q;
    lv_loop_seq_next = lv_loop_seq_q;
    lv_seq_next = lv_seq_q;
    lv_seq_age = {SEQ_W{1'b0}};
    lv_seq_exit = 1'b0;
    if (lv_cmt_restore) begin
      lv_spec_next = {N{ITER_UNKNOWN}};
    end else if (lv_fix_valid) begin
      lv_seq_next = lv_fix_seq + {{(SEQ_W - 1) {1'b0}}, lv_fix_shift != SHIFT_NONE};
      for (entry = 0; entry < N; entry = entry + 1) begin
        lv_seq_age = lv_loop_seq_q[entry*SEQ_W+:SEQ_W] - lv_fix_seq;
        lv_seq_exit = (lv_fix_shift > {1'b0, lv_loop_slot_q[entry]}) &&
            (lv_fix_bits[{1'b0, lv_loop_slot_q[entry]}] == lv_loop_dir_q[entry]);
        if ((lv_seq_age == {SEQ_W{1'b0}}) && lv_seq_exit) begin
          lv_spec_next[entry*ITER_W+:ITER_W]   = {ITER_W{1'b0}};
          lv_loop_seq_next[entry*SEQ_W+:SEQ_W] = lv_fix_seq;
        end else if (lv_seq_age < SEQ_HALF) begin
          lv_spec_next[entry*ITER_W+:ITER_W]   = ITER_UNKNOWN;
          lv_loop_seq_next[entry*SEQ_W+:SEQ_W] = lv_fix_older;
        end
      end
      if (lv_fix_same) begin
        lv_spec_next[lv_fix_ent*ITER_W+:ITER_W] = lv_fix_step ?
            iter_step(lv_fix_iter, lv_fix_exit) : lv_fix_iter;
        lv_loop_seq_next[lv_fix_ent*SEQ_W+:SEQ_W] = lv_fix_step ? lv_fix_seq : lv_fix_older;
      end
    end else begin
      if (lv_p2_shift_any) begin
        lv_seq_next = lv_seq_q + 1'b1;
      end
      for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
        if (lv_live_p2[slot] && (lv_hist_shift_p2 > slot[LV_HIST_SHIFT_W-1:0])) begin
          lv_spec_next[lv_ent_p2[slot]*ITER_W+:ITER_W] =
              iter_step(lv_iter_p2[slot], lv_hist_bits_p2[slot] == lv_loop_dir_q[lv_ent_p2[slot]]);
          lv_loop_seq_next[lv_ent_p2[slot]*SEQ_W+:SEQ_W] = lv_seq_q;
        end
      end
    end
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (lv_flip_t[entry]) begin
        lv_spec_next[entry*ITER_W+:ITER_W] = ITER_UNKNOWN;
      end
    end
    if (lv_alloc) begin
      lv_spec_next[lv_victim*ITER_W+:ITER_W] = ITER_UNKNOWN;
    end
  end

  wire lv_p2_shifted = (lv_hit_p2[0] && (lv_hist_shift_p2 != SHIFT_NONE)) ||
      (lv_hit_p2[1] && (lv_hist_shift_p2 > SHIFT_ONE));

  // ===========================================================================
  // Registers
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_loop_valid_q <= {N{1'b0}};
      lv_loop_tag_q   <= {(N * TAG_W) {1'b0}};
      lv_loop_slot_q  <= {N{1'b0}};
      lv_loop_dir_q   <= {N{1'b0}};
      lv_loop_trip_q  <= {(N * ITER_W) {1'b0}};
      lv_loop_spec_q  <= {(N * ITER_W) {1'b0}};
      lv_loop_cmt_q   <= {(N * ITER_W) {1'b0}};
      lv_loop_conf_q  <= {(N * CONF_W) {1'b0}};
      lv_loop_age_q   <= {(N * AGE_W) {1'b0}};
      lv_loop_sync_q  <= {N{1'b0}};
      lv_loop_gen_q   <= {N{1'b0}};
      lv_track_ent_q  <= {ENT_W{1'b0}};
      lv_seq_q        <= {SEQ_W{1'b0}};
      lv_loop_seq_q   <= {(N * SEQ_W) {1'b0}};
    end else begin
      lv_seq_q        <= lv_seq_next;
      lv_loop_seq_q   <= lv_loop_seq_next;
      lv_loop_valid_q <= lv_valid_t;
      lv_loop_dir_q   <= lv_dir_t;
      lv_loop_sync_q  <= lv_sync_t;
      lv_loop_trip_q  <= lv_trip_t;
      lv_loop_cmt_q   <= lv_cmt_t;
      lv_loop_conf_q  <= lv_conf_t;
      lv_loop_gen_q   <= lv_loop_gen_q ^ lv_flip_t;
      lv_loop_age_q   <= lv_age_t;
      lv_loop_spec_q  <= lv_spec_next;
      if (lv_fix_wrong) begin
        lv_loop_conf_q[lv_fix_ent*CONF_W+:CONF_W] <= {CONF_W{1'b0}};
      end
      if (lv_alloc) begin
        lv_loop_valid_q[lv_victim]               <= 1'b1;
        lv_loop_tag_q[lv_victim*TAG_W+:TAG_W]    <= lv_upd_tag;
        lv_loop_slot_q[lv_victim]                <= lv_alloc_slot;
        lv_loop_dir_q[lv_victim]                 <= lv_upd_taken[lv_alloc_slot];
        lv_loop_trip_q[lv_victim*ITER_W+:ITER_W] <= {ITER_W{1'b0}};
        lv_loop_cmt_q[lv_victim*ITER_W+:ITER_W]  <= {ITER_W{1'b0}};
        lv_loop_conf_q[lv_victim*CONF_W+:CONF_W] <= {CONF_W{1'b0}};
        lv_loop_age_q[lv_victim*AGE_W+:AGE_W]    <= AGE_MAX;
        lv_loop_sync_q[lv_victim]                <= 1'b1;
        lv_loop_gen_q[lv_victim]                 <= !lv_loop_gen_q[lv_victim];
      end else if (lv_age_down) begin
        for (entry = 0; entry < N; entry = entry + 1) begin
          if (lv_valid_t[entry] && (lv_age_t[entry*AGE_W+:AGE_W] != {AGE_W{1'b0}})) begin
            lv_loop_age_q[entry*AGE_W+:AGE_W] <= lv_age_t[entry*AGE_W+:AGE_W] - 1'b1;
          end
        end
      end
      if (lv_fix_valid && !lv_cmt_restore) begin
        lv_track_ent_q <= lv_fix_ent;
      end else if (lv_p2_shifted && !lv_cmt_restore) begin
        lv_track_ent_q <= lv_ck_ent;
      end
    end
  end

endmodule
