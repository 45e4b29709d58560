// =============================================================================
// tb_loop.sv : loop predictor testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

// =============================================================================
// Reference model, from the loop-predictor section of the datasheet
// =============================================================================

class loop_model;
    localparam int ITER_MAX = 1023;
    localparam int SEQ_MASK = 1023;
    localparam int SEQ_HALF = 512;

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

    // Entry allocated by the update of this cycle, -1 for none
    int  new_entry;

    function new(input int entries);
        n        = entries;
        valid    = new[n];
        tag      = new[n];
        slot     = new[n];
        dir      = new[n];
        trip     = new[n];
        spec     = new[n];
        cmt      = new[n];
        conf     = new[n];
        age      = new[n];
        sync     = new[n];
        gen      = new[n];
        seq      = new[n];
        reset();
    endfunction

    function void reset();
        for (int e = 0; e < n; e++) begin
            valid[e] = 0;
            tag[e]   = 0;
            slot[e]  = 0;
            dir[e]   = 0;
            trip[e]  = 0;
            spec[e]  = 0;
            cmt[e]   = 0;
            conf[e]  = 0;
            age[e]   = 0;
            sync[e]  = 0;
            gen[e]   = 0;
            seq[e]   = 0;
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

    function int next_spec(input int e, input int v, input bit b);
        if (b == dir[e])
            return 0;
        return (v < ITER_MAX) ? v + 1 : ITER_MAX;
    endfunction

    function bit p2_steps(input int s, input int shift);
        return p2_hit[s] && shift > s && gen[p2_entry[s]] == p2_gen[s];
    endfunction

    // Speculative count of an entry after the p2 step of this cycle
    function int spec_seen(input int e, input int shift, input bit [1:0] bits);
        int v = spec[e];
        for (int s = 0; s < 2; s++)
            if (p2_steps(s, shift) && p2_entry[s] == e)
                v = next_spec(e, v, bits[s]);
        return v;
    endfunction

    // p1 lookup, before the clock edge
    function void lookup(input int t, input int shift, input bit [1:0] bits, output bit hit [2],
                         output int entry [2], output bit hit_gen [2], output int hit_spec [2],
                         output bit [1:0] use_dir, output bit [1:0] loop_dir);
        for (int s = 0; s < 2; s++) begin
            int e = search(t, s);
            hit[s]      = e >= 0;
            entry[s]    = hit[s] ? e : 0;
            hit_gen[s]  = hit[s] ? gen[e] : 0;
            hit_spec[s] = hit[s] ? spec_seen(e, shift, bits) : 0;
            use_dir[s]  = hit[s] && conf[e] == 3;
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

    // Runs after the training update of the same cycle, with gen and dir as
    // they stood at the start of the cycle
    function void repair(input bit [27:0] f, input int fix_shift, input bit [2:0] fix_bits,
                         input bit start_gen [], input bit start_dir []);
        int S     = f[9:0];
        int e     = f[27:23];
        int sl    = f[21];
        int prior = (S - 1) & SEQ_MASK;

        repairs++;
        for (int k = 0; k < n; k++)
            if (((seq[k] - S) & SEQ_MASK) < SEQ_HALF) begin
                reloads++;
                spec[k] = cmt[k];
                seq[k]  = prior;
            end

        if (f[10] == start_gen[e]) begin
            spec[e] = f[20:11];
            seq[e]  = prior;
            if (f[22] && fix_shift > sl) begin
                fix_steps++;
                if (fix_bits[sl] == start_dir[e])
                    spec[e] = 0;
                else if (spec[e] < ITER_MAX)
                    spec[e]++;
                seq[e]  = S;
            end
        end else begin
            gen_repairs++;
        end

        track   = e;
        seq_num = (S + (fix_shift != 0)) & SEQ_MASK;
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
                    int e = p2_entry[s];
                    steps++;
                    if (!valid[e])
                        stale_steps++;
                    spec[e] = next_spec(e, spec[e], bits[s]);
                    if (spec[e] == ITER_MAX)
                        spec_saturations++;
                    seq[e] = seq_num;
                end else begin
                    gen_skips++;
                end
            end
        end
        if (shift != 0)
            seq_num = (seq_num + 1) & SEQ_MASK;
    endfunction

    function void train_slot(input int e, input bit t);
        int n_exec = cmt[e] + 1;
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
                dir[e]  = !dir[e];
                cmt[e]  = 1;
                trip[e] = 0;
                conf[e] = 0;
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
                        input bit lost);
        int hit_entry [2];
        int ask    = -1;
        int victim = -1;

        if (lost)
            for (int e = 0; e < n; e++)
                sync[e] = 0;

        for (int s = 0; s < 2; s++)
            hit_entry[s] = search(t, s);
        for (int s = 0; s < 2; s++)
            if (cond[s] && hit_entry[s] >= 0)
                train_slot(hit_entry[s], taken[s]);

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
        valid[victim] = 1;
        tag[victim]   = t;
        slot[victim]  = ask[0];
        dir[victim]   = taken[ask];
        trip[victim]  = 0;
        conf[victim]  = 0;
        spec[victim]  = 0;
        cmt[victim]   = 0;
        age[victim]   = 7;
        sync[victim]  = 1;
        gen[victim]   = !gen[victim];
    endfunction

    // One clock edge, from the inputs of the cycle that ends
    function void step(input int tag_p1, input int shift, input bit [1:0] bits, input bit fix,
                       input bit [27:0] fix_ckpt, input int fix_shift, input bit [2:0] fix_bits,
                       input bit restore, input bit upd, input int upd_tag, input bit [1:0] cond,
                       input bit [1:0] taken, input bit [1:0] tage_dir, input bit lost);
        bit       hit [2];
        int       entry [2];
        bit       hit_gen [2];
        int       hit_spec [2];
        bit [1:0] use_dir;
        bit [1:0] loop_dir;

        bit       start_gen [];
        bit       start_dir [];

        lookup(tag_p1, shift, bits, hit, entry, hit_gen, hit_spec, use_dir, loop_dir);

        // A repair reloads the committed counts after this cycle's training,
        // and a committed restore in the same cycle takes its place
        start_gen = gen;
        start_dir = dir;
        if (!fix && !restore)
            p2_step(shift, bits);

        new_entry = -1;
        if (upd)
            train(upd_tag, cond, taken, tage_dir, lost);

        if (fix && restore) begin
            restore_repairs++;
        end else if (fix) begin
            if (upd)
                upd_repairs++;
            repair(fix_ckpt, fix_shift, fix_bits, start_gen, start_dir);
            if (new_entry >= 0)
                spec[new_entry] = 0;
        end

        if (restore) begin
            restores++;
            for (int e = 0; e < n; e++)
                spec[e] = cmt[e];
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
    .lv_upd_lost      (upd_lost)
);

// =============================================================================
// Stimulus
// =============================================================================

localparam KIND_NONE = 0;
localparam KIND_LOOP = 1;
localparam KIND_RAND = 2;

localparam POOL   = 16;
localparam NOISE  = 64;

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
int  reset_count;

// Block pool: each slot holds no branch, a loop or a biased branch
int  pool_tag [POOL];
int  kind [POOL][2];
int  trip [POOL][2];
bit  exit_dir [POOL][2];
int  bias [POOL][2];
int  train_iter [POOL][2];
int  spec_iter [POOL][2];
bit  short_visit [POOL][2];
int  noise_tag [NOISE];

// Blocks in p1 and p2, -1 for a tag outside the pool
int      p1_block = -1;
int      p2_block = -1;
int      lost_burst = 0;
longint  live_from = 0;
longint  compare_from = 0;
longint  repair_from = 0;
longint  reset_at [4];

// Checkpoints of the blocks still in flight, oldest first
bit [CKPT_W-1:0] record_ckpt [$];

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

function automatic int new_trip();
    return 2 + urand(59);
endfunction

task automatic setup_mode();
    pool_size    = 16;
    loop_share   = 600;
    upd_rate     = 500;
    noise_rate   = 150;
    lost_rate    = 20;
    burst_rate   = 3;
    repair_rate  = 20;
    restore_rate = 3;
    pair_rate    = 100;
    fix_upd_rate = 1000;
    reset_count  = 3;
    case (mode)
        "loops": begin
            pool_size   = 8;
            loop_share  = 900;
            noise_rate  = 20;
            lost_rate   = 3;
            burst_rate  = 1;
            repair_rate = 10;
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
        default: ;
    endcase

    // Repairs can be kept apart from restores and updates
    void'($value$plusargs("pair=%d", pair_rate));
    void'($value$plusargs("fix_upd=%d", fix_upd_rate));
endtask

task automatic setup_pool();
    for (int b = 0; b < POOL; b++) begin
        pool_tag[b] = urand(1 << TAG_W);
        for (int s = 0; s < 2; s++) begin
            int r = urand(1000);
            kind[b][s]        = (r < loop_share) ? KIND_LOOP : (r < 900 ? KIND_RAND : KIND_NONE);
            trip[b][s]        = new_trip();
            exit_dir[b][s]    = urand(2);
            bias[b][s]        = 100 + urand(800);
            train_iter[b][s]  = 0;
            spec_iter[b][s]   = 0;
            short_visit[b][s] = 0;
        end
        if (kind[b][0] == KIND_NONE && kind[b][1] == KIND_NONE)
            kind[b][0] = KIND_LOOP;
    end

    for (int i = 0; i < NOISE; i++)
        noise_tag[i] = urand(1 << TAG_W);
    for (int i = 0; i < 4; i++)
        reset_at[i] = (i < reset_count) ? cycles / 8 + urand(int'(cycles * 3 / 4)) : -1;
endtask

// Next outcome of a loop branch, advancing its count. A visit of one
// execution gives two exits in a row, and the retired stream alone changes
// the trip count.
function automatic bit loop_outcome(input int b, input int s, input bit retired, inout int iter,
                                    inout bit short);
    bit exit_now;
    if (iter == 0)
        short = chance(15);
    exit_now = short || iter + 1 >= trip[b][s];
    if (exit_now) begin
        iter = 0;
        if (retired && chance(40))
            trip[b][s] = new_trip();
        return exit_dir[b][s];
    end
    iter++;
    return !exit_dir[b][s];
endfunction

function automatic bit outcome(input int b, input int s, input bit speculative);
    if (kind[b][s] == KIND_RAND)
        return chance(bias[b][s]);
    if (speculative) begin
        bit ignored = 0;
        return loop_outcome(b, s, 0, spec_iter[b][s], ignored);
    end
    return loop_outcome(b, s, 1, train_iter[b][s], short_visit[b][s]);
endfunction

function automatic int pick_block();
    return urand(pool_size);
endfunction

// Shift and bits of the p2 block
task automatic drive_p2(input bit live);
    shift_p2 = 2'd0;
    bits_p2  = urand(4);
    if (!live)
        return;
    if (p2_block < 0 || chance(120)) begin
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
    if (r < 300 && p2_block >= 0)
        p1_block = p2_block;
    else if (r < 850)
        p1_block = pick_block();
    else
        p1_block = -1;
    tag_p1 = (p1_block >= 0) ? pool_tag[p1_block] : urand(1 << TAG_W);
endtask

task automatic drive_update();
    upd_valid    = chance(upd_rate);
    upd_tag      = urand(1 << TAG_W);
    upd_cond     = urand(4);
    upd_taken    = urand(4);
    upd_tage_dir = urand(4);
    upd_lost     = urand(2);
    if (!upd_valid)
        return;

    if (lost_burst > 0) begin
        lost_burst--;
        upd_lost = 1'b1;
    end else if (chance(burst_rate)) begin
        lost_burst = 4 + urand(30);
        upd_lost = 1'b1;
    end else begin
        upd_lost = chance(lost_rate);
    end

    // Blocks outside the pool fill the table and age its entries
    if (chance(noise_rate)) begin
        upd_tag  = noise_tag[urand(NOISE)];
        upd_cond = 1 + urand(3);
        return;
    end

    begin
        int b = pick_block();
        upd_tag  = pool_tag[b];
        upd_cond = 2'b00;
        for (int s = 0; s < 2; s++) begin
            if (kind[b][s] == KIND_NONE)
                continue;
            upd_cond[s]  = 1'b1;
            upd_taken[s] = outcome(b, s, 0);
            if (kind[b][s] == KIND_LOOP)
                upd_tage_dir[s] = chance(850) ? !exit_dir[b][s] : exit_dir[b][s];
            else
                upd_tage_dir[s] = chance(700) ? upd_taken[s] : !upd_taken[s];
            if (upd_taken[s])
                break;
        end
        // A slot on the false path of a region
        if (chance(30))
            upd_cond[urand(2)] = 1'b0;
    end
endtask

// =============================================================================
// Checks
// =============================================================================

loop_model model;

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
    $display("cycle %0d tag %h shift %0d bits %b fix %0d %h/%0d/%b restore %0d upd %0d %h c%b t%b g%b l%0d | use %b pdir %b ck %h | model ck %h seq %0d track %0d",
             cycle, tag_p1, shift_p2, bits_p2, fix_valid, fix_ckpt, fix_shift, fix_bits, cmt_restore,
             upd_valid, upd_tag, upd_cond, upd_taken, upd_tage_dir, upd_lost, use_p1, pdir_p1, ckpt_p2,
             ck_expect, model.seq_num, model.track);
endtask

// Outputs of this cycle against the model, before the clock edge
task automatic compare(input bit p1_used, input bit ckpt_used, input bit [27:0] ck_expect);
    bit       hit [2];
    int       entry [2];
    bit       hit_gen [2];
    int       hit_spec [2];
    bit [1:0] use_dir;
    bit [1:0] loop_dir;
    bit [27:0] mask = '1;

    model.lookup(tag_p1, shift_p2, bits_p2, hit, entry, hit_gen, hit_spec, use_dir, loop_dir);

    if (p1_used) begin
        if (use_p1 !== use_dir)
            fail($sformatf("lv_use_p1 expected %b seen %b (tag %h)", use_dir, use_p1, tag_p1));
        for (int s = 0; s < 2; s++)
            if (hit[s] && pdir_p1[s] !== loop_dir[s])
                fail($sformatf("lv_pdir_p1[%0d] expected %b seen %b (tag %h, entry %0d, spec %0d, trip %0d, dir %0d)",
                               s, loop_dir[s], pdir_p1[s], tag_p1, entry[s], hit_spec[s],
                               model.trip[entry[s]], model.dir[entry[s]]));
        if (use_dir != 0)
            model.conf_lookups++;
        for (int s = 0; s < 2; s++) begin
            if (hit[s] && hit_spec[s] != model.spec[entry[s]])
                model.bypasses++;
            if (hit[s] && hit_spec[s] + 1 == model.trip[entry[s]])
                model.exit_lookups++;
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
    upd_lost     = 1'b0;
endtask

task automatic apply_reset();
    rst_n = 1'b0;
    model.reset();
    model.resets++;
    record_ckpt.delete();
    p1_block = -1;
    p2_block = -1;
    drive_idle();
    repeat (1 + urand(3)) @(negedge clk);
    rst_n = 1'b1;
    live_from    = cycle + 2;
    compare_from = cycle;
    repair_from  = cycle;
endtask

initial begin
    bit [27:0] ck_expect;
    bit        live;
    bit        p1_used;
    bit        ckpt_used;
    int        last;
    int        pick;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("trace=%d", trace));
    void'($value$plusargs("watch=%d", watch));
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

        // Redirects
        cmt_restore = cycle >= repair_from && chance(restore_rate);
        fix_valid   = cycle >= repair_from && record_ckpt.size() > 0 &&
                      (cmt_restore ? chance(pair_rate) : chance(repair_rate));
        fix_ckpt    = urand(1 << 28);
        fix_shift   = urand(4);
        fix_bits    = urand(8);
        if (fix_valid) begin
            last = record_ckpt.size() - 1;
            pick = chance(600) ? last - urand(8) : urand(last + 1);
            if (pick < 0)
                pick = 0;
            fix_ckpt = record_ckpt[pick];
            while (record_ckpt.size() > pick + 1)
                void'(record_ckpt.pop_back());
        end

        // The p1 and p2 blocks of a redirect cycle are dropped, and so is
        // the p2 block of the next cycle
        p2_block = p1_block;
        live     = !fix_valid && !cmt_restore && cycle >= live_from;
        drive_p2(live);
        drive_p1();
        drive_update();
        if (fix_valid && !chance(fix_upd_rate))
            upd_valid = 1'b0;

        #0.5;
        ck_expect = model.ckpt();
        p1_used   = !fix_valid && !cmt_restore;
        ckpt_used = p1_used && cycle >= compare_from;
        if (trace)
            print_trace(ck_expect);
        if (watch >= 0)
            print_watch(watch);
        compare(p1_used, ckpt_used, ck_expect);

        @(posedge clk);
        model.step(tag_p1, shift_p2, bits_p2, fix_valid, fix_ckpt, fix_shift, fix_bits, cmt_restore,
                   upd_valid, upd_tag, upd_cond, upd_taken, upd_tage_dir, upd_lost);
        if (live) begin
            record_ckpt.push_back(ck_expect);
            if (record_ckpt.size() > RECORDS)
                void'(record_ckpt.pop_front());
        end
        if (fix_valid || cmt_restore) begin
            compare_from = cycle + 2;
            live_from    = cycle + 2;
        end
        if (cmt_restore) begin
            live_from   = cycle + 3;
            repair_from = cycle + 3;
            record_ckpt.delete();
        end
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
    begin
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
        if (missed != "")
            fail({"events not reached:", missed});
    end
    $display("PASS %s", test_name);
    $finish;
end

endmodule
