// =============================================================================
// tb_loop.sv : loop predictor testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

// =============================================================================
// Reference model, from the loop-predictor section of the datasheet
// =============================================================================

class loop_model;
    localparam int ITER_MAX = 1023;
    localparam int UNKNOWN  = 1023;
    localparam int SEQ_MASK = 1023;
    localparam int SEQ_HALF = 512;

    // What last made a count unknown
    localparam int CAUSE_NONE     = 0;
    localparam int CAUSE_ALLOC    = 1;
    localparam int CAUSE_REPAIR   = 2;
    localparam int CAUSE_RESTORE  = 3;
    localparam int CAUSE_SATURATE = 4;
    localparam int CAUSE_CKPT     = 5;
    localparam int CAUSE_INVERT   = 6;
    localparam int CAUSES         = 7;

    int  n;
    bit  valid [];
    int  tag [];
    bit  slot [];
    bit  dir [];
    int  trip [];
    int  spec [];
    int  cmt [];
    int  conf [];
    int  age [];
    bit  sync [];
    bit  gen [];
    int  seq [];
    int  seq_num;
    int  track;

    // Cover bookkeeping per entry
    int  cause [];
    bit  revived [];
    bit  inverted [];
    bit  exit_fixed [];

    // Lookup of the block now in p2, as it stood in p1
    bit  p2_hit [2];
    int  p2_entry [2];
    bit  p2_gen [2];
    int  p2_spec [2];

    // Events of this run
    int  allocs, lost_allocs, exit_inverts, conf_kills, overflow_kills, age_decays;
    int  repairs, gen_repairs, upd_repairs, fix_steps, reloads, restores, resets;
    int  steps, gen_skips, bypasses, conf_lookups, exit_lookups, spec_saturations;
    int  pair_steps, stale_steps, restore_repairs;
    int  blocked [CAUSES];
    int  unknown_lookups [CAUSES];
    int  known_exits, revived_uses, repair_drops, restore_drops;
    int  wrong_use_sync, wrong_use_unsync, right_uses, own_wrong_sync, own_wrong_unsync;
    int  seq_exits, tracked_seq_exits, seq_exit_uses;
    int  conf_clears, live_clears, conf_agrees, unknown_keeps, restore_clears;
    int  invert_repairs, invert_known_repairs, invert_allocs, stale_keeps;
    int  wrap_lookups, trained_lookups;

    // The meta-data bits of this cycle's update are random, not from a lookup
    bit  meta_random;

    // Entries as they stood at the start of the cycle
    bit  start_gen [];
    bit  start_dir [];
    bit  start_slot [];
    int  start_trip [];
    int  start_conf [];

    // Entry allocated by the update of this cycle, -1 for none, and the
    // entries that it inverted
    int  new_entry;
    int  inverted_now [$];

    // The repair of this cycle cleared conf of a valid entry at conf 3
    bit  cleared;

    function new(input int entries);
        n          = entries;
        valid      = new[n];
        tag        = new[n];
        slot       = new[n];
        dir        = new[n];
        trip       = new[n];
        spec       = new[n];
        cmt        = new[n];
        conf       = new[n];
        age        = new[n];
        sync       = new[n];
        gen        = new[n];
        seq        = new[n];
        cause      = new[n];
        revived    = new[n];
        inverted   = new[n];
        exit_fixed = new[n];
        reset();
    endfunction

    function void reset();
        for (int e = 0; e < n; e++) begin
            valid[e]   = 0;
            tag[e]     = 0;
            slot[e]    = 0;
            dir[e]     = 0;
            trip[e]    = 0;
            spec[e]    = 0;
            cmt[e]     = 0;
            conf[e]    = 0;
            age[e]     = 0;
            sync[e]    = 0;
            gen[e]     = 0;
            seq[e]     = 0;
            cause[e]      = CAUSE_NONE;
            revived[e]    = 0;
            inverted[e]   = 0;
            exit_fixed[e] = 0;
        end
        seq_num = 0;
        track   = 0;
        for (int s = 0; s < 2; s++) begin
            p2_hit[s]   = 0;
            p2_entry[s] = 0;
            p2_gen[s]   = 0;
            p2_spec[s]  = 0;
        end
    endfunction

    // Entry hit by a tag and slot, -1 for none
    function int search(input int t, input int s);
        int found = -1;
        for (int e = 0; e < n; e++)
            if (valid[e] && tag[e] == t && slot[e] == s) begin
                if (found >= 0)
                    $display("ERROR model: entries %0d and %0d both hold tag %h slot %0d", found, e, t, s);
                else
                    found = e;
            end
        return found;
    endfunction

    // An exit clears the count, known or not, and an iteration saturates at
    // the unknown value
    function int next_spec(input bit d, input int v, input bit b);
        if (b == d)
            return 0;
        return (v < ITER_MAX) ? v + 1 : ITER_MAX;
    endfunction

    function void forget(input int e, input int why);
        spec[e]       = UNKNOWN;
        cause[e]      = why;
        revived[e]    = 0;
        exit_fixed[e] = 0;
    endfunction

    // Cover bookkeeping after a speculative step of entry e
    function void note_step(input int e, input int old_spec);
        exit_fixed[e] = 0;
        if (old_spec == UNKNOWN && spec[e] != UNKNOWN) begin
            known_exits++;
            cause[e]   = CAUSE_NONE;
            revived[e] = 1;
        end else if (old_spec != UNKNOWN && spec[e] == UNKNOWN) begin
            spec_saturations++;
            cause[e]   = CAUSE_SATURATE;
            revived[e] = 0;
        end
    endfunction

    function bit p2_steps(input int s, input int shift);
        return p2_hit[s] && shift > s && gen[p2_entry[s]] == p2_gen[s];
    endfunction

    // Speculative count of an entry after the p2 step of this cycle
    function int spec_seen(input int e, input int shift, input bit [1:0] bits);
        int v = spec[e];
        for (int s = 0; s < 2; s++)
            if (p2_steps(s, shift) && p2_entry[s] == e)
                v = next_spec(dir[e], v, bits[s]);
        return v;
    endfunction

    // p1 lookup, before the clock edge. The direction is used only from a
    // known count.
    function void lookup(input int t, input int shift, input bit [1:0] bits, output bit hit [2],
                         output int entry [2], output bit hit_gen [2], output int hit_spec [2],
                         output bit [1:0] use_dir, output bit [1:0] loop_dir);
        for (int s = 0; s < 2; s++) begin
            int e = search(t, s);
            hit[s]      = e >= 0;
            entry[s]    = hit[s] ? e : 0;
            hit_gen[s]  = hit[s] ? gen[e] : 0;
            hit_spec[s] = hit[s] ? spec_seen(e, shift, bits) : 0;
            use_dir[s]  = hit[s] && conf[e] == 3 && hit_spec[s] != UNKNOWN;
            loop_dir[s] = hit[s] ? ((hit_spec[s] + 1 == trip[e]) ? dir[e] : !dir[e]) : 0;
        end
    endfunction

    // Loop field of the checkpoint of the p2 block
    function bit [27:0] ckpt();
        bit [27:0] f;
        int        s;
        if (p2_hit[0] || p2_hit[1]) begin
            s = p2_hit[0] ? 0 : 1;
            f[27:23] = p2_entry[s];
            f[22]    = 1'b1;
            f[21]    = s[0];
            f[20:11] = p2_spec[s];
            f[10]    = p2_gen[s];
        end else begin
            f[27:23] = track;
            f[22]    = 1'b0;
            f[21]    = 1'b0;
            f[20:11] = spec[track];
            f[10]    = gen[track];
        end
        f[9:0] = seq_num;
        return f;
    endfunction

    // Runs after the training update of the same cycle. Every compare reads
    // the entries as they stood at the start of the cycle.
    function void repair(input bit [27:0] f, input int fix_shift, input bit [2:0] fix_bits);
        int S     = f[9:0];
        int e     = f[27:23];
        int sl    = f[21];
        int prior = (S - 1) & SEQ_MASK;
        bit same  = f[10] == start_gen[e];

        repairs++;

        // Entries stepped by the repaired block or a younger one
        for (int k = 0; k < n; k++) begin
            int old_spec = spec[k];
            if (((seq[k] - S) & SEQ_MASK) >= SEQ_HALF)
                continue;
            if (seq[k] == S && fix_shift > start_slot[k] && fix_bits[start_slot[k]] == start_dir[k]) begin
                if (same && k == e)
                    tracked_seq_exits++;
                else if (valid[k])
                    seq_exits++;
                spec[k] = 0;
                seq[k]  = S;
                note_step(k, old_spec);
                exit_fixed[k] = 1;
                continue;
            end
            reloads++;
            if (spec[k] != UNKNOWN)
                repair_drops++;
            forget(k, CAUSE_REPAIR);
            seq[k] = prior;
        end

        // Tracked entry
        if (same) begin
            spec[e]       = f[20:11];
            seq[e]        = prior;
            cause[e]      = (spec[e] == UNKNOWN) ? CAUSE_CKPT : CAUSE_NONE;
            revived[e]    = 0;
            exit_fixed[e] = 0;
            if (f[22] && fix_shift > sl) begin
                int old_spec = spec[e];
                fix_steps++;
                spec[e] = next_spec(start_dir[e], spec[e], fix_bits[sl]);
                note_step(e, old_spec);
                seq[e] = S;
                check_conf(e, f[20:11], fix_bits[sl]);
            end
        end else begin
            gen_repairs++;
            if (f[22] && fix_shift > sl && start_conf[e] == 3 && f[20:11] != UNKNOWN &&
                ((f[20:11] + 1 == start_trip[e]) ? start_dir[e] : !start_dir[e]) != fix_bits[sl])
                stale_keeps++;
            if (inverted[e]) begin
                invert_repairs++;
                if (f[20:11] != UNKNOWN)
                    invert_known_repairs++;
            end
        end

        track   = e;
        seq_num = (S + (fix_shift != 0)) & SEQ_MASK;
    endfunction

    // Loop direction of the tracked entry from the checkpoint's count against
    // the repaired bit
    function void check_conf(input int e, input int count, input bit b);
        bit loop_dir = (count + 1 == start_trip[e]) ? start_dir[e] : !start_dir[e];
        if (start_conf[e] != 3)
            return;
        if (count == UNKNOWN) begin
            if (b == start_dir[e])
                unknown_keeps++;
            return;
        end
        if (loop_dir == b) begin
            conf_agrees++;
            return;
        end
        conf_clears++;
        if (valid[e] && conf[e] == 3) begin
            live_clears++;
            cleared = 1;
        end
        conf[e] = 0;
    endfunction

    // The same check for a repair that a committed restore cancels
    function bit would_clear(input bit [27:0] f, input int fix_shift, input bit [2:0] fix_bits);
        int e     = f[27:23];
        int sl    = f[21];
        int count = f[20:11];
        if (f[10] != start_gen[e] || !f[22] || fix_shift <= sl || start_conf[e] != 3 || count == UNKNOWN)
            return 0;
        return valid[e] && conf[e] == 3 &&
               ((count + 1 == start_trip[e]) ? start_dir[e] : !start_dir[e]) != fix_bits[sl];
    endfunction

    function void p2_step(input int shift, input bit [1:0] bits);
        bit tracked = 0;
        if (p2_hit[0] && p2_hit[1] && shift == 2)
            pair_steps++;
        for (int s = 0; s < 2; s++) begin
            if (p2_hit[s] && shift > s) begin
                if (!tracked)
                    track = p2_entry[s];
                tracked = 1;
                if (p2_steps(s, shift)) begin
                    int e      = p2_entry[s];
                    int old_spec = spec[e];
                    steps++;
                    if (!valid[e])
                        stale_steps++;
                    spec[e] = next_spec(dir[e], spec[e], bits[s]);
                    note_step(e, old_spec);
                    seq[e] = seq_num;
                end else begin
                    gen_skips++;
                end
            end
        end
        if (shift != 0)
            seq_num = (seq_num + 1) & SEQ_MASK;
    endfunction

    // A used loop direction that proves wrong invalidates the entry before
    // any other rule, in sync or not
    function void train_slot(input int e, input bit t, input bit used, input bit used_dir);
        int n_exec = cmt[e] + 1;
        if (used && used_dir != t) begin
            if (sync[e])
                wrong_use_sync++;
            else
                wrong_use_unsync++;
            if (!meta_random && sync[e])
                own_wrong_sync++;
            else if (!meta_random)
                own_wrong_unsync++;
            valid[e] = 0;
            return;
        end
        if (used)
            right_uses++;

        if (!sync[e]) begin
            if (t == dir[e]) begin
                cmt[e]  = 0;
                sync[e] = 1;
            end else if (n_exec == ITER_MAX) begin
                overflow_kills++;
                valid[e] = 0;
            end else begin
                cmt[e] = n_exec;
            end
        end else if (conf[e] == 3 && ((n_exec == trip[e]) ? dir[e] : !dir[e]) != t) begin
            conf_kills++;
            valid[e] = 0;
        end else if (t == dir[e]) begin
            cmt[e] = 0;
            if (n_exec == 1) begin
                exit_inverts++;
                dir[e]      = !dir[e];
                cmt[e]      = 1;
                trip[e]     = 0;
                conf[e]     = 0;
                gen[e]      = !gen[e];
                inverted[e] = 1;
                inverted_now.push_back(e);
            end else if (n_exec == trip[e]) begin
                if (conf[e] < 3)
                    conf[e]++;
                age[e] = 7;
            end else begin
                trip[e] = n_exec;
                conf[e] = 0;
            end
        end else if (n_exec == ITER_MAX) begin
            overflow_kills++;
            valid[e] = 0;
        end else begin
            cmt[e] = n_exec;
        end
    endfunction

    function void train(input int t, input bit [1:0] cond, input bit [1:0] taken, input bit [1:0] tage_dir,
                        input bit [1:0] use_bits, input bit [1:0] dir_bits, input bit lost);
        int hit_entry [2];
        int ask    = -1;
        int victim = -1;
        bit was_inverted;

        if (lost)
            for (int e = 0; e < n; e++)
                sync[e] = 0;

        for (int s = 0; s < 2; s++)
            hit_entry[s] = search(t, s);
        for (int s = 0; s < 2; s++)
            if (cond[s] && hit_entry[s] >= 0)
                train_slot(hit_entry[s], taken[s], use_bits[s], dir_bits[s]);

        // Allocation
        for (int s = 1; s >= 0; s--)
            if (cond[s] && hit_entry[s] < 0 && tage_dir[s] != taken[s])
                ask = s;
        if (ask < 0)
            return;
        for (int e = n - 1; e >= 0; e--)
            if (!valid[e])
                victim = e;
        if (victim < 0)
            for (int e = n - 1; e >= 0; e--)
                if (age[e] == 0)
                    victim = e;
        if (victim < 0) begin
            age_decays++;
            for (int e = 0; e < n; e++)
                if (valid[e] && age[e] > 0)
                    age[e]--;
            return;
        end
        allocs++;
        new_entry = victim;
        if (lost)
            lost_allocs++;
        was_inverted = 0;
        foreach (inverted_now[i])
            if (inverted_now[i] == victim) begin
                invert_allocs++;
                was_inverted = 1;
            end
        valid[victim]    = 1;
        tag[victim]      = t;
        slot[victim]     = ask[0];
        dir[victim]      = taken[ask];
        trip[victim]     = 0;
        conf[victim]     = 0;
        cmt[victim]      = 0;
        age[victim]      = 7;
        sync[victim]     = 1;
        // Allocation inverts gen as it stood before this update
        if (!was_inverted)
            gen[victim] = !gen[victim];
        inverted[victim] = 0;
        forget(victim, CAUSE_ALLOC);
    endfunction

    // One clock edge, from the inputs of the cycle that ends
    function void step(input int tag_p1, input int shift, input bit [1:0] bits, input bit fix,
                       input bit [27:0] fix_ckpt, input int fix_shift, input bit [2:0] fix_bits,
                       input bit restore, input bit upd, input int upd_tag, input bit [1:0] cond,
                       input bit [1:0] taken, input bit [1:0] tage_dir, input bit [1:0] use_bits,
                       input bit [1:0] dir_bits, input bit lost);
        bit       hit [2];
        int       entry [2];
        bit       hit_gen [2];
        int       hit_spec [2];
        bit [1:0] use_dir;
        bit [1:0] loop_dir;

        lookup(tag_p1, shift, bits, hit, entry, hit_gen, hit_spec, use_dir, loop_dir);

        // A repair or a committed restore takes the place of the p2 step
        start_gen  = gen;
        start_dir  = dir;
        start_slot = slot;
        start_trip = trip;
        start_conf = conf;
        if (!fix && !restore)
            p2_step(shift, bits);

        new_entry = -1;
        cleared   = 0;
        inverted_now.delete();
        if (upd)
            train(upd_tag, cond, taken, tage_dir, use_bits, dir_bits, lost);

        // The lookup of this cycle saw the entries before this training
        if (!fix && !restore)
            for (int s = 0; s < 2; s++)
                if (hit[s] && (!valid[entry[s]] || dir[entry[s]] != start_dir[entry[s]] ||
                               trip[entry[s]] != start_trip[entry[s]] || conf[entry[s]] != start_conf[entry[s]]))
                    trained_lookups++;

        if (fix && restore) begin
            restore_repairs++;
            if (would_clear(fix_ckpt, fix_shift, fix_bits))
                restore_clears++;
        end else if (fix) begin
            if (upd)
                upd_repairs++;
            repair(fix_ckpt, fix_shift, fix_bits);
            if (new_entry >= 0)
                forget(new_entry, CAUSE_ALLOC);
        end

        // An inversion forgets the count after any step or repair
        foreach (inverted_now[i])
            if (inverted_now[i] != new_entry)
                forget(inverted_now[i], CAUSE_INVERT);

        if (restore) begin
            restores++;
            for (int e = 0; e < n; e++) begin
                if (valid[e] && spec[e] != UNKNOWN)
                    restore_drops++;
                forget(e, CAUSE_RESTORE);
            end
        end

        p2_hit   = hit;
        p2_entry = entry;
        p2_gen   = hit_gen;
        p2_spec  = hit_spec;
    endfunction
endclass

module tb;

`include "lv_params.vh"

localparam TAG_W   = 14;
localparam CKPT_W  = LV_LOOP_CKPT_W;
localparam SLOTS   = LV_FB_SLOTS;
localparam RECORDS = LV_FTQ_N;

string   test_name = "unit_loop";
string   mode      = "rand";
int      seed      = 1;
longint  cycles    = 100000;
int      trace     = 0;
int      watch     = -1;
int      observe   = 1;
longint  cycle     = 0;

// =============================================================================
// Block under test
// =============================================================================

reg                      clk = 1'b0;
reg                      rst_n = 1'b0;
reg  [TAG_W-1:0]         tag_p1;
wire [SLOTS-1:0]         use_p1;
wire [SLOTS-1:0]         pdir_p1;
wire [CKPT_W-1:0]        ckpt_p2;
reg  [1:0]               shift_p2;
reg  [SLOTS-1:0]         bits_p2;
reg                      fix_valid;
reg  [CKPT_W-1:0]        fix_ckpt;
reg  [1:0]               fix_shift;
reg  [SLOTS:0]           fix_bits;
reg                      cmt_restore;
reg                      upd_valid;
reg  [TAG_W-1:0]         upd_tag;
reg  [SLOTS-1:0]         upd_cond;
reg  [SLOTS-1:0]         upd_taken;
reg  [SLOTS-1:0]         upd_tage_dir;
reg  [SLOTS-1:0]         upd_loop_use;
reg  [SLOTS-1:0]         upd_loop_dir;
reg                      upd_lost;

always #1 clk = ~clk;

lv_bpd_loop dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_tag_p1        (tag_p1),
    .lv_use_p1        (use_p1),
    .lv_pdir_p1       (pdir_p1),
    .lv_ckpt_p2       (ckpt_p2),
    .lv_hist_shift_p2 (shift_p2),
    .lv_hist_bits_p2  (bits_p2),
    .lv_fix_valid     (fix_valid),
    .lv_fix_ckpt      (fix_ckpt),
    .lv_fix_shift     (fix_shift),
    .lv_fix_bits      (fix_bits),
    .lv_cmt_restore   (cmt_restore),
    .lv_upd_valid     (upd_valid),
    .lv_upd_tag       (upd_tag),
    .lv_upd_cond      (upd_cond),
    .lv_upd_taken     (upd_taken),
    .lv_upd_tage_dir  (upd_tage_dir),
    .lv_upd_loop_use  (upd_loop_use),
    .lv_upd_loop_dir  (upd_loop_dir),
    .lv_upd_lost      (upd_lost)
);

loop_model model;

// =============================================================================
// Stimulus
// =============================================================================

localparam KIND_NONE = 0;
localparam KIND_LOOP = 1;
localparam KIND_RAND = 2;

localparam POOL    = 16;
localparam NOISE   = 64;
localparam SEEN_N  = 8;
localparam QUEUE   = 64;
localparam ARCHIVE = 256;

// Per-mode rates, in parts per thousand
int  pool_size;
int  loop_share;
int  upd_rate;
int  noise_rate;
int  lost_rate;
int  burst_rate;
int  repair_rate;
int  restore_rate;
int  pair_rate;
int  fix_upd_rate;
int  meta_rand_rate;
int  retire_rate;
int  trip_span;
int  rare_rate;
int  edge_rate;
int  reset_count;
bit  follow;
bit  long_loop;

// Block pool: each slot holds no branch, a loop or a biased branch
int  pool_tag [POOL];
int  kind [POOL][2];
int  trip [POOL][2];
bit  exit_dir [POOL][2];
int  bias [POOL][2];
int  train_iter [POOL][2];
int  spec_iter [POOL][2];
bit  short_visit [POOL][2];
bit  spec_short [POOL][2];
bit  long_trip [POOL][2];
int  noise_tag [NOISE];

// Loop use and direction that the model's lookup gave each pool block, for
// the meta-data of its later updates
bit [3:0] seen_meta [POOL][$];

// Blocks in p1 and p2, -1 for a tag outside the pool
int        p1_block = -1;
int        p2_block = -1;
bit  [1:0] p2_use;
bit  [1:0] p2_ldir;
int        lost_burst = 0;
longint    live_from = 0;
longint    compare_from = 0;
longint    repair_from = 0;
longint    reset_at [4];
int        meta_randoms = 0;
int        chase_block = -1;
int        edge_repairs [2];
int        edge_hits = 0;
longint    quiet_from;
longint    quiet_to;
bit        quiet;

// Checkpoints of the blocks still in flight, oldest first, and of some that
// have left
bit [CKPT_W-1:0] record_ckpt [$];
bit [CKPT_W-1:0] archive [$];

// Fetched blocks beside their checkpoints, and the retired blocks waiting for
// training, in the follow mode
typedef int snap_t [POOL][2];
typedef struct {
    int       block;
    int       shift;
    bit [1:0] bits;
    bit [1:0] cond;
    bit [1:0] use_dir;
    bit [1:0] loop_dir;
    snap_t    iter;
    bit       fixed;
    bit       cleared;
    bit       drop;
} fetch_t;

fetch_t  record_fetch [$];
fetch_t  retired [$];
snap_t   retired_iter;
bit      lost_pending = 0;
int      clears_lost = 0;
int      clears_trained = 0;

// Draws come from the testbench's own xorshift64 rather than $urandom, so that
// a seed gives the same stimulus in every simulator
longint unsigned draw_state = 64'h9e37_79b9_7f4a_7c15;

function automatic int urand(input int n);
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return (n <= 1) ? 0 : int'((draw_state >> 32) % n);
endfunction

function automatic bit chance(input int per_mille);
    return urand(1000) < per_mille;
endfunction

// A long loop runs just below or past the saturation of the counts at 1,023
function automatic int new_trip(input bit long);
    if (long)
        return chance(500) ? 1016 + urand(7) : 1024 + urand(8);
    return 2 + urand(trip_span);
endfunction

task automatic setup_mode();
    pool_size      = 16;
    loop_share     = 600;
    upd_rate       = 500;
    noise_rate     = 150;
    lost_rate      = 20;
    burst_rate     = 3;
    repair_rate    = 20;
    restore_rate   = 3;
    pair_rate      = 100;
    fix_upd_rate   = 1000;
    meta_rand_rate = 10;
    retire_rate    = 0;
    trip_span      = 59;
    rare_rate      = 0;
    edge_rate      = 0;
    reset_count    = 3;
    follow         = 0;
    long_loop      = 0;
    case (mode)
        "loops": begin
            pool_size   = 8;
            loop_share  = 900;
            noise_rate  = 20;
            lost_rate   = 3;
            burst_rate  = 1;
            repair_rate = 10;
            long_loop   = 1;
            rare_rate   = 2;
            edge_rate   = 100;
            pair_rate   = 300;
        end
        "lost": begin
            lost_rate  = 40;
            burst_rate = 6;
        end
        "repair": begin
            repair_rate  = 60;
            restore_rate = 8;
            reset_count  = 4;
        end
        "follow": begin
            follow       = 1;
            pool_size    = 6;
            loop_share   = 900;
            upd_rate     = 900;
            noise_rate   = 30;
            lost_rate    = 2;
            burst_rate   = 1;
            repair_rate  = 5;
            restore_rate = 1;
            retire_rate  = 700;
            trip_span    = 19;
            rare_rate    = 2;
            edge_rate    = 100;
            pair_rate    = 300;
        end
        default: ;
    endcase

    // Repairs can be kept apart from restores and updates, and the meta-data
    // from random values
    void'($value$plusargs("pair=%d", pair_rate));
    void'($value$plusargs("fix_upd=%d", fix_upd_rate));
    void'($value$plusargs("meta_rand=%d", meta_rand_rate));
endtask

task automatic setup_pool();
    for (int b = 0; b < POOL; b++) begin
        pool_tag[b] = urand(1 << TAG_W);
        for (int s = 0; s < 2; s++) begin
            int r = urand(1000);
            kind[b][s]        = (r < loop_share) ? KIND_LOOP : (r < 900 ? KIND_RAND : KIND_NONE);
            long_trip[b][s]   = long_loop && b == 0 && s == 0;
            if (long_trip[b][s])
                kind[b][s] = KIND_LOOP;
            trip[b][s]        = new_trip(long_trip[b][s]);
            exit_dir[b][s]    = urand(2);
            bias[b][s]        = 100 + urand(800);
            train_iter[b][s]  = 0;
            spec_iter[b][s]   = 0;
            short_visit[b][s] = 0;
            spec_short[b][s]  = 0;
        end
        if (kind[b][0] == KIND_NONE && kind[b][1] == KIND_NONE)
            kind[b][0] = KIND_LOOP;
    end
    retired_iter = snapshot();

    // The long loop needs a stretch without repairs and restores to count
    // up to 1,023
    quiet_from = long_loop ? cycles * 3 / 10 : -1;
    quiet_to   = long_loop ? cycles * 6 / 10 : -1;

    for (int i = 0; i < NOISE; i++)
        noise_tag[i] = urand(1 << TAG_W);
    for (int i = 0; i < 4; i++)
        reset_at[i] = (i < reset_count) ? cycles / 8 + urand(int'(cycles * 3 / 4)) : -1;
endtask

// Fetched loop position of every pool slot, with its short-visit flag in bit 16
function automatic snap_t snapshot();
    snap_t iter;
    for (int b = 0; b < POOL; b++)
        for (int s = 0; s < 2; s++)
            iter[b][s] = spec_iter[b][s] | (int'(spec_short[b][s]) << 16);
    return iter;
endfunction

task automatic rewind(input snap_t iter);
    for (int b = 0; b < POOL; b++)
        for (int s = 0; s < 2; s++) begin
            spec_iter[b][s]  = iter[b][s] & 16'hffff;
            spec_short[b][s] = iter[b][s][16];
        end
endtask

// Next outcome of a loop branch, advancing its count. A visit of one
// execution gives two exits in a row. Only a retired (or, in the follow
// mode, fetched) stream changes the trip count.
function automatic bit loop_outcome(input int b, input int s, input bit retired, inout int iter,
                                    inout bit short);
    bit exit_now;
    if (iter == 0)
        short = chance(15);
    exit_now = short || iter + 1 >= trip[b][s];
    if (exit_now) begin
        iter = 0;
        if (retired && (long_trip[b][s] || chance(40)))
            trip[b][s] = new_trip(long_trip[b][s]);
        return exit_dir[b][s];
    end
    iter++;
    return !exit_dir[b][s];
endfunction

function automatic bit outcome(input int b, input int s, input bit speculative);
    if (kind[b][s] == KIND_RAND)
        return chance(bias[b][s]);
    if (speculative && follow)
        return loop_outcome(b, s, 1, spec_iter[b][s], spec_short[b][s]);
    if (speculative) begin
        bit ignored = 0;
        return loop_outcome(b, s, 0, spec_iter[b][s], ignored);
    end
    return loop_outcome(b, s, 1, train_iter[b][s], short_visit[b][s]);
endfunction

// The quiet stretch mostly runs the long loop in block 0. A rare block past
// the pool goes unstepped for hundreds of blocks, so that a repair can find
// its entry at the edge of the repair window.
function automatic int pick_block();
    if (quiet && chance(700))
        return 0;
    if (rare_rate > 0 && chance(rare_rate))
        return pool_size;
    return urand(pool_size);
endfunction

function automatic bit tagged_guess(input int b, input int s, input bit t);
    if (kind[b][s] == KIND_LOOP)
        return chance(850) ? !exit_dir[b][s] : exit_dir[b][s];
    return chance(700) ? t : !t;
endfunction

// Shift and bits of the p2 block
task automatic drive_p2(input bit live);
    shift_p2 = 2'd0;
    bits_p2  = urand(4);
    if (!live)
        return;
    if (p2_block < 0 || (!long_trip[p2_block][0] && chance(120))) begin
        shift_p2 = urand(3);
        return;
    end
    for (int s = 0; s < 2; s++) begin
        if (kind[p2_block][s] == KIND_NONE)
            continue;
        bits_p2[s] = outcome(p2_block, s, 1);
        shift_p2   = s + 1;
        if (bits_p2[s])
            break;
    end
endtask

task automatic drive_p1();
    int r = urand(1000);
    if (chase_block >= 0 && !fix_valid && !cmt_restore) begin
        p1_block    = chase_block;
        chase_block = -1;
        edge_hits++;
    end else if (r < 300 && p2_block >= 0)
        p1_block = p2_block;
    else if (r < 850)
        p1_block = pick_block();
    else
        p1_block = -1;
    tag_p1 = (p1_block >= 0) ? pool_tag[p1_block] : urand(1 << TAG_W);
endtask

// Bits 17 and 18 of the meta-data, sometimes replaced by random ones. The
// long loop keeps its own, so that its entry lives through whole visits.
task automatic drive_meta(input int b, input bit [1:0] use_dir, input bit [1:0] loop_dir);
    upd_loop_use = use_dir;
    upd_loop_dir = loop_dir;
    model.meta_random = 1'b0;
    if ((b < 0 || !long_trip[b][0]) && chance(meta_rand_rate)) begin
        upd_loop_use      = urand(4);
        upd_loop_dir      = urand(4);
        model.meta_random = 1'b1;
        meta_randoms++;
    end
endtask

task automatic drive_lost();
    if (lost_burst > 0) begin
        lost_burst--;
        upd_lost = 1'b1;
    end else if (chance(burst_rate)) begin
        lost_burst = 4 + urand(30);
        upd_lost = 1'b1;
    end else begin
        upd_lost = chance(lost_rate);
    end
endtask

// Blocks outside the pool fill the table and age its entries. They are never
// looked up, so their meta-data says no use.
task automatic drive_noise();
    upd_tag  = noise_tag[urand(NOISE)];
    upd_cond = 1 + urand(3);
    drive_meta(-1, 2'b00, 2'b00);
endtask

task automatic drive_update(input bit allowed);
    upd_valid    = chance(upd_rate);
    upd_tag      = urand(1 << TAG_W);
    upd_cond     = urand(4);
    upd_taken    = urand(4);
    upd_tage_dir = urand(4);
    upd_loop_use = urand(4);
    upd_loop_dir = urand(4);
    upd_lost     = urand(2);
    if (!allowed) begin
        upd_valid = 1'b0;
        return;
    end
    if (follow) begin
        drive_retired();
        return;
    end
    if (!upd_valid)
        return;

    drive_lost();
    if (!quiet && chance(noise_rate)) begin
        drive_noise();
        return;
    end

    // Only the long loop trains in the quiet stretch, so that no allocation
    // ages its entry out before a visit ends
    begin
        int       b = quiet ? 0 : pick_block();
        bit [3:0] seen = 4'b0000;
        upd_tag  = pool_tag[b];
        upd_cond = 2'b00;
        for (int s = 0; s < 2; s++) begin
            if (kind[b][s] == KIND_NONE)
                continue;
            upd_cond[s]     = 1'b1;
            upd_taken[s]    = outcome(b, s, 0);
            upd_tage_dir[s] = tagged_guess(b, s, upd_taken[s]);
            if (upd_taken[s])
                break;
        end
        if (seen_meta[b].size() > 0)
            seen = seen_meta[b].pop_front();
        drive_meta(b, seen[1:0], seen[3:2]);
        // A slot on the false path of a region, never in the long loop,
        // whose training must count every execution to reach 1,023
        if (!long_trip[b][0] && chance(30))
            upd_cond[urand(2)] = 1'b0;
    end
endtask

// Follow mode: train the fetched blocks in the order they retired. A
// back-end redirect and a dropped block set the lost flag of the next update.
task automatic drive_retired();
    fetch_t f;
    upd_valid = 1'b0;
    if (retired.size() > 0 && chance(upd_rate)) begin
        f = retired.pop_front();
        if (f.cleared)
            clears_trained++;
        upd_valid = 1'b1;
        upd_tag   = pool_tag[f.block];
        upd_cond  = f.cond;
        upd_taken = f.bits;
        for (int s = 0; s < 2; s++)
            upd_tage_dir[s] = tagged_guess(f.block, s, f.bits[s]);
        drive_meta(f.block, f.use_dir, f.loop_dir);
    end else if (chance(noise_rate)) begin
        upd_valid = 1'b1;
        drive_noise();
    end
    if (!upd_valid)
        return;
    drive_lost();
    upd_lost     = upd_lost || lost_pending;
    lost_pending = 1'b0;
endtask

task automatic retire_front();
    fetch_t f = record_fetch.pop_front();
    void'(record_ckpt.pop_front());
    retired_iter = f.iter;
    if (f.cond == 2'b00)
        return;

    // Half the blocks whose repair cleared conf lose their training, as a
    // trap in every visit of a loop makes them do
    if (f.drop || chance(lost_rate)) begin
        if (f.cleared)
            clears_lost++;
        lost_pending = 1'b1;
        return;
    end
    retired.push_back(f);
    if (retired.size() > QUEUE) begin
        f = retired.pop_front();
        if (f.cleared)
            clears_lost++;
        lost_pending = 1'b1;
    end
endtask

// A checkpoint whose sequence number puts a pool entry with a known count
// just inside or just outside the repair window, -1 for none. The block of
// that entry is then looked up right after the repair, and the entry must be
// the lower hit of its block, so that the checkpoint shows its count.
function automatic int edge_pick();
    int target;
    int first;
    int span;
    if (record_ckpt.size() == 0)
        return -1;
    target = model.SEQ_HALF - urand(2);
    first  = record_ckpt[0][9:0];
    span   = (int'(record_ckpt[record_ckpt.size()-1][9:0]) - first) & model.SEQ_MASK;
    for (int e = 0; e < model.n; e++) begin
        int want = (model.seq[e] - target) & model.SEQ_MASK;
        int lower;
        if (!model.valid[e] || model.spec[e] == model.UNKNOWN || ((want - first) & model.SEQ_MASK) > span)
            continue;
        lower = model.search(model.tag[e], 0);
        if (lower >= 0 && lower != e)
            continue;
        for (int pick = record_ckpt.size() - 1; pick >= 0; pick--) begin
            if (record_ckpt[pick][9:0] != want || record_ckpt[pick][27:23] == e)
                continue;
            for (int b = 0; b <= pool_size && b < POOL; b++)
                if (pool_tag[b] == model.tag[e] && kind[b][model.slot[e]] != KIND_NONE) begin
                    chase_block = b;
                    edge_repairs[target - model.SEQ_HALF + 1]++;
                    return pick;
                end
        end
    end
    return -1;
endfunction

// The checkpoint's block hit an entry that is still the same and at conf 3
function automatic bit aims_confident(input bit [27:0] f);
    int e = f[27:23];
    return f[22] && model.valid[e] && model.gen[e] == f[10] && model.conf[e] == 3;
endfunction

// Oldest fetched block whose used loop direction differs from its outcome,
// -1 for none
function automatic int miss_pick();
    for (int i = 0; i < record_fetch.size(); i++) begin
        if (record_fetch[i].fixed)
            continue;
        for (int s = 0; s < 2; s++)
            if (record_fetch[i].shift > s && record_fetch[i].use_dir[s] &&
                record_fetch[i].loop_dir[s] != record_fetch[i].bits[s])
                return i;
    end
    return -1;
endfunction

// Newest checkpoint that has left whose entry was allocated again and is
// now confident, -1 for none
function automatic int stale_pick();
    for (int i = archive.size() - 1; i >= 0; i--) begin
        int e = archive[i][27:23];
        if (archive[i][22] && archive[i][20:11] != model.UNKNOWN && model.valid[e] &&
            model.conf[e] == 3 && model.gen[e] != archive[i][10])
            return i;
    end
    return -1;
endfunction

// Newest checkpoint of a confident entry with a known count, -1 for none
function automatic int known_pick();
    for (int i = record_ckpt.size() - 1; i >= 0; i--)
        if (aims_confident(record_ckpt[i]) && record_ckpt[i][20:11] != model.UNKNOWN)
            return i;
    return -1;
endfunction

// Oldest fetched block that exits the loop of a confident entry whose
// count it saw unknown, so that the tagged direction most likely missed
// the exit, -1 for none
function automatic int exit_pick();
    for (int i = 0; i < record_fetch.size(); i++) begin
        bit [27:0] f = record_ckpt[i];
        if (record_fetch[i].fixed || !aims_confident(f) || f[20:11] != model.UNKNOWN)
            continue;
        if (record_fetch[i].shift > f[21] && record_fetch[i].bits[f[21]] == model.dir[f[27:23]])
            return i;
    end
    return -1;
endfunction

// Record of the block leaving p2 in a live cycle
function automatic fetch_t fetched();
    fetch_t f;
    f.block    = p2_block;
    f.shift    = shift_p2;
    f.bits     = bits_p2;
    f.cond     = 2'b00;
    f.use_dir  = p2_use;
    f.loop_dir = p2_ldir;
    f.iter     = snapshot();
    f.fixed    = 1'b0;
    f.cleared  = 1'b0;
    f.drop     = 1'b0;
    if (p2_block >= 0)
        for (int s = 0; s < 2; s++)
            f.cond[s] = kind[p2_block][s] != KIND_NONE && shift_p2 > s;
    return f;
endfunction

// =============================================================================
// Checks
// =============================================================================

task automatic fail(input string what);
    $display("FAIL %s: cycle %0d, %s", test_name, cycle, what);
    $finish;
endtask

task automatic print_watch(input int e);
    $display("  e%0d v%0d tag %h s%0d d%0d trip %0d spec %0d cmt %0d conf %0d age %0d sync %0d gen %0d seq %0d",
             e, model.valid[e], model.tag[e], model.slot[e], model.dir[e], model.trip[e], model.spec[e],
             model.cmt[e], model.conf[e], model.age[e], model.sync[e], model.gen[e], model.seq[e]);
endtask

task automatic print_trace(input bit [27:0] ck_expect);
    $display("cycle %0d tag %h shift %0d bits %b fix %0d %h/%0d/%b restore %0d upd %0d %h c%b t%b g%b u%b d%b l%0d | use %b pdir %b ck %h | model ck %h seq %0d track %0d",
             cycle, tag_p1, shift_p2, bits_p2, fix_valid, fix_ckpt, fix_shift, fix_bits, cmt_restore,
             upd_valid, upd_tag, upd_cond, upd_taken, upd_tage_dir, upd_loop_use, upd_loop_dir, upd_lost,
             use_p1, pdir_p1, ckpt_p2, ck_expect, model.seq_num, model.track);
endtask

// Flops of the observation point against the model: every field of a valid
// entry, seq of every entry and the block sequence number
task automatic flop(input int e, input string name, input logic [31:0] seen, input int want);
    if (seen !== want)
        fail($sformatf("loop entry %0d field %s expected %0d seen %0d", e, name, want, seen));
endtask

task automatic compare_flops();
    for (int e = 0; e < model.n; e++) begin
        flop(e, "valid", dut.lv_loop_valid_q[e], model.valid[e]);
        flop(e, "seq", dut.lv_loop_seq_q[e*10+:10], model.seq[e]);
        if (!model.valid[e])
            continue;
        flop(e, "tag", dut.lv_loop_tag_q[e*TAG_W+:TAG_W], model.tag[e]);
        flop(e, "slot", dut.lv_loop_slot_q[e], model.slot[e]);
        flop(e, "dir", dut.lv_loop_dir_q[e], model.dir[e]);
        flop(e, "trip", dut.lv_loop_trip_q[e*10+:10], model.trip[e]);
        flop(e, "spec", dut.lv_loop_spec_q[e*10+:10], model.spec[e]);
        flop(e, "cmt", dut.lv_loop_cmt_q[e*10+:10], model.cmt[e]);
        flop(e, "conf", dut.lv_loop_conf_q[e*2+:2], model.conf[e]);
        flop(e, "age", dut.lv_loop_age_q[e*3+:3], model.age[e]);
        flop(e, "sync", dut.lv_loop_sync_q[e], model.sync[e]);
        flop(e, "gen", dut.lv_loop_gen_q[e], model.gen[e]);
    end
    if (dut.lv_seq_q !== model.seq_num)
        fail($sformatf("block sequence number expected %0d seen %0d", model.seq_num, dut.lv_seq_q));
endtask

// Outputs of this cycle against the model, before the clock edge
task automatic compare(input bit p1_used, input bit ckpt_used, input bit [27:0] ck_expect,
                       output bit [1:0] use_dir, output bit [1:0] loop_dir);
    bit        hit [2];
    int        entry [2];
    bit        hit_gen [2];
    int        hit_spec [2];
    bit [27:0] mask = '1;

    model.lookup(tag_p1, shift_p2, bits_p2, hit, entry, hit_gen, hit_spec, use_dir, loop_dir);

    if (p1_used) begin
        if (use_p1 !== use_dir)
            fail($sformatf("lv_use_p1 expected %b seen %b (tag %h, spec %0d/%0d, conf %0d/%0d)", use_dir,
                           use_p1, tag_p1, hit_spec[0], hit_spec[1], model.conf[entry[0]],
                           model.conf[entry[1]]));
        for (int s = 0; s < 2; s++)
            if (hit[s] && pdir_p1[s] !== loop_dir[s])
                fail($sformatf("lv_pdir_p1[%0d] expected %b seen %b (tag %h, entry %0d, spec %0d, trip %0d, dir %0d)",
                               s, loop_dir[s], pdir_p1[s], tag_p1, entry[s], hit_spec[s],
                               model.trip[entry[s]], model.dir[entry[s]]));
        if (use_dir != 0)
            model.conf_lookups++;
        for (int s = 0; s < 2; s++) begin
            int e = entry[s];
            if (!hit[s])
                continue;
            if (hit_spec[s] != model.spec[e])
                model.bypasses++;
            if (hit_spec[s] + 1 == model.trip[e])
                model.exit_lookups++;
            if (hit_spec[s] == model.UNKNOWN && model.trip[e] == 0)
                model.wrap_lookups++;
            if (use_dir[s] && model.exit_fixed[e])
                model.seq_exit_uses++;
            if (hit_spec[s] == model.UNKNOWN) begin
                int why = (model.spec[e] == model.UNKNOWN) ? model.cause[e] : model.CAUSE_SATURATE;
                model.unknown_lookups[why]++;
                if (model.conf[e] == 3)
                    model.blocked[why]++;
            end else if (use_dir[s] && (model.revived[e] || model.spec[e] == model.UNKNOWN)) begin
                model.revived_uses++;
                model.revived[e] = 0;
            end
        end
    end

    // Bit 21 names the slot of a hit and has no meaning without one
    if (!ck_expect[22])
        mask[21] = 1'b0;
    if (ckpt_used && (ckpt_p2 & mask) !== (ck_expect & mask))
        fail($sformatf("lv_ckpt_p2 expected %h seen %h (entry %0d/%0d, hit %0d/%0d, slot %0d/%0d, spec %0d/%0d, gen %0d/%0d, seq %0d/%0d)",
                       ck_expect, ckpt_p2, ck_expect[27:23], ckpt_p2[27:23], ck_expect[22], ckpt_p2[22],
                       ck_expect[21], ckpt_p2[21], ck_expect[20:11], ckpt_p2[20:11], ck_expect[10],
                       ckpt_p2[10], ck_expect[9:0], ckpt_p2[9:0]));
endtask

// =============================================================================
// Run
// =============================================================================

task automatic drive_idle();
    tag_p1       = urand(1 << TAG_W);
    shift_p2     = urand(3);
    bits_p2      = urand(4);
    fix_valid    = 1'b0;
    fix_ckpt     = '0;
    fix_shift    = '0;
    fix_bits     = '0;
    cmt_restore  = 1'b0;
    upd_valid    = 1'b0;
    upd_tag      = '0;
    upd_cond     = '0;
    upd_taken    = '0;
    upd_tage_dir = '0;
    upd_loop_use = '0;
    upd_loop_dir = '0;
    upd_lost     = 1'b0;
endtask

task automatic apply_reset();
    rst_n = 1'b0;
    model.reset();
    model.resets++;
    record_ckpt.delete();
    record_fetch.delete();
    archive.delete();
    retired.delete();
    foreach (seen_meta[b])
        seen_meta[b].delete();
    if (follow)
        rewind(retired_iter);
    lost_pending = 1'b0;
    p1_block = -1;
    p2_block = -1;
    drive_idle();
    repeat (1 + urand(3)) @(negedge clk);
    rst_n = 1'b1;
    live_from    = cycle + 2;
    compare_from = cycle;
    repair_from  = cycle;
endtask

// Cover points that every run must reach, and those that depend on the mode
task automatic check_cover();
    string missed;
    missed = "";
    if (!model.allocs) missed = {missed, " allocations"};
    if (!model.lost_allocs) missed = {missed, " lost-update allocations"};
    if (!model.exit_inverts) missed = {missed, " exits with n=1"};
    if (!model.conf_kills) missed = {missed, " confident-miss invalidations"};
    if (!model.gen_repairs) missed = {missed, " gen-differs repairs"};
    if (!model.upd_repairs && fix_upd_rate > 0) missed = {missed, " repairs with update"};
    if (!model.restores) missed = {missed, " restores"};
    if (!model.restore_repairs && pair_rate > 0) missed = {missed, " repairs in a restore cycle"};
    if (!model.conf_lookups) missed = {missed, " conf-3 lookups"};
    if (!model.blocked[model.CAUSE_REPAIR]) missed = {missed, " uses blocked after a repair"};
    if (!model.blocked[model.CAUSE_RESTORE]) missed = {missed, " uses blocked after a restore"};
    if (!model.unknown_lookups[model.CAUSE_ALLOC]) missed = {missed, " unknown lookups after an allocation"};
    if (!model.known_exits) missed = {missed, " exits that make a count known"};
    if (!model.revived_uses) missed = {missed, " uses after such an exit"};
    if (!model.wrong_use_sync) missed = {missed, " wrong-use invalidations in sync"};
    if (!model.wrong_use_unsync) missed = {missed, " wrong-use invalidations out of sync"};
    if (!model.right_uses) missed = {missed, " confirmed uses"};
    if (!meta_randoms && meta_rand_rate > 0) missed = {missed, " random meta-data"};
    if (edge_rate > 0 && !(edge_repairs[0] && edge_repairs[1]))
        missed = {missed, " repairs at both edges of the window"};
    if (follow && !model.own_wrong_unsync) missed = {missed, " own wrong uses out of sync"};
    if (long_loop && !model.spec_saturations) missed = {missed, " saturated counts"};
    if (long_loop && !model.unknown_lookups[model.CAUSE_SATURATE]) missed = {missed, " lookups of a saturated count"};
    if (long_loop && !model.overflow_kills) missed = {missed, " overflow invalidations"};
    if (!model.seq_exits) missed = {missed, " repair exits at seq S"};
    if (!model.invert_known_repairs) missed = {missed, " known counts refused after an inversion"};
    if (!model.wrap_lookups) missed = {missed, " lookups of spec 1023 at trip 0"};
    if (!model.trained_lookups) missed = {missed, " lookups of an entry trained in the cycle"};
    if ((follow || long_loop) && !model.live_clears) missed = {missed, " conf clears of confident entries"};
    if ((follow || long_loop) && !model.unknown_keeps) missed = {missed, " unknown counts kept"};
    if ((follow || long_loop) && !model.seq_exit_uses) missed = {missed, " uses after a repair exit"};
    if (follow && !clears_lost) missed = {missed, " cleared blocks whose training is lost"};
    if (follow && !clears_trained) missed = {missed, " cleared blocks trained"};
    if (long_loop && !model.stale_keeps) missed = {missed, " conf kept against an older allocation"};
    if ((follow || long_loop) && !model.restore_clears) missed = {missed, " conf clears cancelled by a restore"};
    if (missed != "")
        fail({"events not reached:", missed});
endtask

initial begin
    bit [27:0] ck_expect;
    bit        live;
    bit        p1_used;
    bit        ckpt_used;
    bit        upd_allowed;
    bit  [1:0] use_now;
    bit  [1:0] dir_now;
    fetch_t    fetch;
    int        last;
    int        pick;
    int        edge_at;
    int        miss_at;
    int        stale_at;
    bit        against;
    int        target;
    int        slot_at;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("trace=%d", trace));
    void'($value$plusargs("watch=%d", watch));
    void'($value$plusargs("observe=%d", observe));
    draw_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 20);

    model = new(LV_LOOP_N);
    setup_mode();
    setup_pool();
    drive_idle();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    live_from = 2;

    while (cycle < cycles) begin
        foreach (reset_at[i])
            if (cycle == reset_at[i])
                apply_reset();

        // Retirement of the oldest fetched block
        if (follow && record_ckpt.size() > 1 && chance(retire_rate))
            retire_front();

        // Redirects, some aimed at the edge of the repair window
        quiet       = cycle >= quiet_from && cycle < quiet_to;
        cmt_restore = cycle >= repair_from && !quiet && chance(restore_rate);
        fix_valid   = cycle >= repair_from && !quiet && record_ckpt.size() > 0 &&
                      (cmt_restore ? chance(pair_rate) : chance(repair_rate));
        fix_ckpt    = urand(1 << 28);
        fix_shift   = urand(4);
        fix_bits    = urand(8);
        edge_at     = -1;
        miss_at     = -1;
        stale_at    = -1;
        against     = 1'b0;

        // In the follow mode a block whose used loop direction was wrong is
        // repaired within a few cycles, also in the cycle of a restore
        if (follow && cycle >= repair_from && !quiet && (cmt_restore || chance(250)))
            miss_at = miss_pick();
        if (follow && miss_at < 0 && cycle >= repair_from && !quiet && chance(250))
            miss_at = exit_pick();
        if (miss_at < 0 && cycle >= repair_from && !quiet && !cmt_restore && chance(edge_rate))
            edge_at = edge_pick();
        if (!follow && miss_at < 0 && edge_at < 0 && cycle >= repair_from && !quiet && !cmt_restore &&
            record_ckpt.size() > 0 && chance(edge_rate / 4))
            stale_at = stale_pick();
        if (edge_at >= 0 || miss_at >= 0 || stale_at >= 0)
            fix_valid = 1'b1;
        if (fix_valid) begin
            last = record_ckpt.size() - 1;
            pick = chance(600) ? last - urand(8) : urand(last + 1);
            if (pick < 0)
                pick = 0;
            if (edge_at >= 0)
                pick = edge_at;
            if (miss_at >= 0)
                pick = miss_at;

            // A restore cancels its repair, so the repair may go against the
            // loop direction of a confident entry
            if (cmt_restore && chance(500) && known_pick() >= 0) begin
                pick = known_pick();
                against = 1'b1;
            end
            fix_ckpt = record_ckpt[pick];
            while (record_ckpt.size() > pick + 1)
                void'(record_ckpt.pop_back());

            // A checkpoint older than every block in flight drops them all
            if (stale_at >= 0) begin
                fix_ckpt = archive[stale_at];
                record_ckpt.delete();
                against = 1'b1;
            end

            // A checkpoint of a confident entry is repaired at its own slot,
            // half of the times with an exit
            target  = fix_ckpt[27:23];
            slot_at = fix_ckpt[21];
            if (!follow && aims_confident(fix_ckpt)) begin
                fix_shift         = slot_at + 1 + urand(3 - slot_at);
                fix_bits[slot_at] = chance(500) ? model.dir[target] : !model.dir[target];
            end

            // The repaired block is fetched again with its own outcome, and
            // the younger ones are forgotten
            if (follow) begin
                while (record_fetch.size() > pick + 1)
                    void'(record_fetch.pop_back());
                record_fetch[pick].fixed = 1'b1;
                if (miss_at >= 0 || chance(900)) begin
                    fix_shift = record_fetch[pick].shift;
                    fix_bits  = {1'b0, record_fetch[pick].bits};
                end
                rewind(record_fetch[pick].iter);
            end
            if (against) begin
                fix_shift         = slot_at + 1 + urand(3 - slot_at);
                fix_bits[slot_at] = (fix_ckpt[20:11] + 1 == model.trip[target]) ? !model.dir[target] : model.dir[target];
            end
        end
        if (follow && cmt_restore) begin
            rewind(retired_iter);
            lost_pending = 1'b1;
        end

        // The p1 and p2 blocks of a redirect cycle are dropped, and so is
        // the p2 block of the next cycle
        p2_block = p1_block;
        live     = !fix_valid && !cmt_restore && cycle >= live_from;
        drive_p2(live);
        drive_p1();
        upd_allowed = !fix_valid || chance(fix_upd_rate);
        drive_update(upd_allowed);

        #0.5;
        ck_expect = model.ckpt();
        p1_used   = !fix_valid && !cmt_restore;
        ckpt_used = p1_used && cycle >= compare_from;
        if (trace)
            print_trace(ck_expect);
        if (watch >= 0)
            print_watch(watch);
        if (observe)
            compare_flops();
        compare(p1_used, ckpt_used, ck_expect, use_now, dir_now);

        @(posedge clk);
        model.step(tag_p1, shift_p2, bits_p2, fix_valid, fix_ckpt, fix_shift, fix_bits, cmt_restore,
                   upd_valid, upd_tag, upd_cond, upd_taken, upd_tage_dir, upd_loop_use, upd_loop_dir,
                   upd_lost);
        if (follow && fix_valid && model.cleared) begin
            record_fetch[pick].cleared = 1'b1;
            record_fetch[pick].drop    = chance(500);
        end
        if (live) begin
            fetch = fetched();
            record_ckpt.push_back(ck_expect);
            if (follow)
                record_fetch.push_back(fetch);
            if (!follow && p2_block >= 0 && fetch.cond != 2'b00) begin
                seen_meta[p2_block].push_back({p2_ldir, p2_use});
                if (seen_meta[p2_block].size() > SEEN_N)
                    void'(seen_meta[p2_block].pop_front());
            end
            if (record_ckpt.size() > RECORDS) begin
                if (follow)
                    retire_front();
                else
                    archive.push_back(record_ckpt.pop_front());
                if (archive.size() > ARCHIVE)
                    void'(archive.pop_front());
            end
        end
        if (fix_valid || cmt_restore) begin
            compare_from = cycle + 2;
            live_from    = cycle + 2;
        end
        if (cmt_restore) begin
            live_from   = cycle + 3;
            repair_from = cycle + 3;
            record_ckpt.delete();
            record_fetch.delete();
        end
        p2_use  = use_now;
        p2_ldir = dir_now;
        cycle++;
        @(negedge clk);
    end

    $display("loop: allocations %0d lost-update allocations %0d exits with n=1 %0d confident-miss invalidations %0d overflow invalidations %0d age decays %0d",
             model.allocs, model.lost_allocs, model.exit_inverts, model.conf_kills, model.overflow_kills,
             model.age_decays);
    $display("loop: repairs %0d gen-differs repairs %0d repairs with update %0d fix steps %0d reloads %0d restores %0d repairs in a restore cycle %0d resets %0d",
             model.repairs, model.gen_repairs, model.upd_repairs, model.fix_steps, model.reloads,
             model.restores, model.restore_repairs, model.resets);
    $display("loop: p2 steps %0d two-slot steps %0d steps of invalid entries %0d gen-differs hits %0d bypassed lookups %0d conf-3 lookups %0d exit lookups %0d saturations %0d",
             model.steps, model.pair_steps, model.stale_steps, model.gen_skips, model.bypasses,
             model.conf_lookups, model.exit_lookups, model.spec_saturations);
    $display("loop: unknown lookups (allocation %0d repair %0d restore %0d saturation %0d checkpoint %0d) blocked uses (allocation %0d repair %0d restore %0d saturation %0d checkpoint %0d)",
             model.unknown_lookups[model.CAUSE_ALLOC], model.unknown_lookups[model.CAUSE_REPAIR],
             model.unknown_lookups[model.CAUSE_RESTORE], model.unknown_lookups[model.CAUSE_SATURATE],
             model.unknown_lookups[model.CAUSE_CKPT], model.blocked[model.CAUSE_ALLOC],
             model.blocked[model.CAUSE_REPAIR], model.blocked[model.CAUSE_RESTORE],
             model.blocked[model.CAUSE_SATURATE], model.blocked[model.CAUSE_CKPT]);
    $display("loop: counts dropped by repairs %0d by restores %0d exits that make a count known %0d uses after them %0d confirmed uses %0d random meta-data %0d",
             model.repair_drops, model.restore_drops, model.known_exits, model.revived_uses,
             model.right_uses, meta_randoms);
    $display("loop: wrong-use invalidations in sync %0d out of sync %0d, from the lookup's own meta-data in sync %0d out of sync %0d",
             model.wrong_use_sync, model.wrong_use_unsync, model.own_wrong_sync, model.own_wrong_unsync);
    $display("loop: repairs with an entry of known count at distance 511 %0d at 512 %0d, lookups after them %0d",
             edge_repairs[0], edge_repairs[1], edge_hits);
    $display("loop: repair exits at seq S %0d (tracked entry %0d) uses after them %0d, conf clears %0d of confident entries %0d agreeing checks %0d unknown counts kept %0d cancelled by a restore %0d",
             model.seq_exits, model.tracked_seq_exits, model.seq_exit_uses, model.conf_clears, model.live_clears,
             model.conf_agrees, model.unknown_keeps, model.restore_clears);
    $display("loop: cleared blocks trained %0d lost %0d, conf kept against a checkpoint of an older allocation %0d, repairs refused after an inversion %0d with a known count %0d, inverted entries allocated %0d, lookups of spec 1023 at trip 0 %0d, lookups of an entry trained in the cycle %0d",
             clears_trained, clears_lost, model.stale_keeps, model.invert_repairs, model.invert_known_repairs,
             model.invert_allocs, model.wrap_lookups, model.trained_lookups);
    check_cover();
    $display("PASS %s", test_name);
    $finish;
end

endmodule
