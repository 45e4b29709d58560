// =============================================================================
// tb_crit.sv : critical-branch table testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

// =============================================================================
// Reference model, from the critical-table chapter
// =============================================================================

class crit_model;
    int      n;
    int      iw;
    bit      valid [];
    int      tag [];
    int      util [];
    int      miss [];
    bit      cnt_q [2];
    longint  pc_q [2];
    bit      hold_valid;
    bit      hold_sent;
    int      hold_idx;
    longint  hold_pc;
    int      ret_q;
    longint  win;

    // Cases of the chapter seen in this run
    int      hits, allocs, replaces, decays, slot1_counts, held_drops, offers, sent, oks, not_oks;
    int      clears, busy_saturations, foreign_saturations;

    function new(input int entries);
        n  = entries;
        iw = $clog2(entries);
        valid = new[n];
        tag   = new[n];
        util  = new[n];
        miss  = new[n];
        for (int e = 0; e < n; e++) begin
            valid[e] = 0;
            tag[e]   = 0;
            util[e]  = 0;
            miss[e]  = 0;
        end
        cnt_q      = '{0, 0};
        pc_q       = '{0, 0};
        hold_valid = 0;
        hold_sent  = 0;
        hold_idx   = 0;
        hold_pc    = 0;
        ret_q      = 0;
        win        = 0;
    endfunction

    function int index_of(input longint pc);
        return int'((pc >> 1) & ((1 << iw) - 1));
    endfunction

    function int tag_of(input longint pc);
        return int'((pc >> (iw + 1)) & 12'hFFF);
    endfunction

    // Applies one counted slot, returns 1 when it leaves the entry saturated
    function bit apply(input longint pc, input bit held);
        int e = index_of(pc);
        int t = tag_of(pc);
        if (held) begin
            held_drops++;
            return 0;
        end
        if (valid[e] && tag[e] == t) begin
            hits++;
            if (util[e] < 3) util[e]++;
            if (miss[e] < 15) miss[e]++;
        end else if (!valid[e] || util[e] == 0) begin
            if (valid[e]) replaces++;
            else allocs++;
            valid[e] = 1;
            tag[e]   = t;
            util[e]  = 1;
            miss[e]  = 1;
        end else begin
            decays++;
            if (miss[e] == 15) foreign_saturations++;
            util[e]--;
            return 0;
        end
        return miss[e] == 15;
    endfunction

    // One clock edge, from the inputs of the cycle that ends
    function void step(input bit res_valid [2], input bit mispredict [2], input bit diverged [2],
                       input bit oldq [2], input longint pc [2], input bit cond [2], input bit guard [2],
                       input bit bred, input int true_path, input int crit_win, input bit cand_ready,
                       input bit done_valid, input bit done_ok);
        bit      counted [2];
        bit      sat [2];
        bit      held_at_start = hold_valid;
        int      held_index = hold_idx;
        longint  sum;

        // Table stage on the slots registered last cycle
        if (cnt_q[1])
            slot1_counts++;
        for (int s = 0; s < 2; s++) begin
            sat[s] = 0;
            if (cnt_q[s])
                sat[s] = apply(pc_q[s], hold_valid && hold_idx == index_of(pc_q[s]));
        end

        if (!hold_valid && (sat[0] || sat[1])) begin
            offers++;
            hold_valid = 1;
            hold_sent  = 0;
            hold_idx   = sat[0] ? index_of(pc_q[0]) : index_of(pc_q[1]);
            hold_pc    = sat[0] ? pc_q[0] : pc_q[1];
        end else if (hold_valid && (sat[0] || sat[1])) begin
            busy_saturations++;
        end

        if (held_at_start && hold_sent && done_valid) begin
            if (done_ok) begin
                valid[hold_idx] = 0;
                oks++;
            end else begin
                not_oks++;
            end
            miss[hold_idx] = 0;
            hold_valid = 0;
            hold_sent  = 0;
        end else if (held_at_start && !hold_sent && cand_ready) begin
            hold_sent = 1;
            sent++;
        end

        // Clearing window
        sum = win + ret_q;
        if (sum >= (longint'(1) << crit_win)) begin
            clears++;
            win = 0;
            for (int e = 0; e < n; e++)
                if (!(held_at_start && e == held_index))
                    miss[e] = 0;
        end else begin
            win = sum;
        end

        // Registered inputs
        for (int s = 0; s < 2; s++)
            counted[s] = res_valid[s] && mispredict[s] && cond[s] && !guard[s] && !diverged[s] &&
                         oldq[s] && !bred;
        if (res_valid[0] && (mispredict[0] || diverged[0]))
            counted[1] = 0;
        for (int s = 0; s < 2; s++) begin
            cnt_q[s] = counted[s];
            if (counted[s])
                pc_q[s] = pc[s];
        end
        ret_q = true_path;
    endfunction
endclass

module tb;

`include "lv_params.vh"
`include "lv_ctl.vh"

localparam SIZES = 3;

string   test_name = "unit_crit";
string   mode      = "rand";
int      seed      = 1;
longint  cycles    = 200000;
longint  cycle     = 0;
int      errors    = 0;

// =============================================================================
// Blocks under test, one for each table size
// =============================================================================

reg                       clk = 1'b0;
reg                       rst_n = 1'b0;
reg  [1:0]                res_valid;
reg  [1:0]                res_mispredict;
reg  [1:0]                res_diverged;
reg  [1:0]                res_oldq;
reg  [2*64-1:0]           res_pc;
reg  [1:0]                res_cond;
reg  [1:0]                res_guard;
reg                       bred_valid;
reg  [5:0]                ret_valid;
reg  [5:0]                ret_false_path;
reg  [4:0]                ctl_crit_win;
wire [SIZES-1:0]          cand_valid;
wire [64-1:0]             cand_pc [SIZES];
reg  [SIZES-1:0]          cand_ready;
reg  [SIZES-1:0]          done_valid;
reg  [64-1:0]             done_pc [SIZES];
reg  [SIZES-1:0]          done_ok;

always #1 clk = ~clk;

lv_crit #(.CRIT_N(32)) dut32 (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_res_valid       (res_valid),
    .lv_res_mispredict  (res_mispredict),
    .lv_res_diverged    (res_diverged),
    .lv_res_oldq        (res_oldq),
    .lv_res_pc          (res_pc),
    .lv_res_cond        (res_cond),
    .lv_res_guard       (res_guard),
    .lv_bred_valid      (bred_valid),
    .lv_ret_valid       (ret_valid),
    .lv_ret_false_path  (ret_false_path),
    .lv_ctl_crit_win    (ctl_crit_win),
    .lv_crit_cand_valid (cand_valid[0]),
    .lv_crit_cand_pc    (cand_pc[0]),
    .lv_conv_cand_ready (cand_ready[0]),
    .lv_conv_done_valid (done_valid[0]),
    .lv_conv_done_pc    (done_pc[0]),
    .lv_conv_done_ok    (done_ok[0])
);

lv_crit #(.CRIT_N(128)) dut128 (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_res_valid       (res_valid),
    .lv_res_mispredict  (res_mispredict),
    .lv_res_diverged    (res_diverged),
    .lv_res_oldq        (res_oldq),
    .lv_res_pc          (res_pc),
    .lv_res_cond        (res_cond),
    .lv_res_guard       (res_guard),
    .lv_bred_valid      (bred_valid),
    .lv_ret_valid       (ret_valid),
    .lv_ret_false_path  (ret_false_path),
    .lv_ctl_crit_win    (ctl_crit_win),
    .lv_crit_cand_valid (cand_valid[1]),
    .lv_crit_cand_pc    (cand_pc[1]),
    .lv_conv_cand_ready (cand_ready[1]),
    .lv_conv_done_valid (done_valid[1]),
    .lv_conv_done_pc    (done_pc[1]),
    .lv_conv_done_ok    (done_ok[1])
);

lv_crit #(.CRIT_N(256)) dut256 (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_res_valid       (res_valid),
    .lv_res_mispredict  (res_mispredict),
    .lv_res_diverged    (res_diverged),
    .lv_res_oldq        (res_oldq),
    .lv_res_pc          (res_pc),
    .lv_res_cond        (res_cond),
    .lv_res_guard       (res_guard),
    .lv_bred_valid      (bred_valid),
    .lv_ret_valid       (ret_valid),
    .lv_ret_false_path  (ret_false_path),
    .lv_ctl_crit_win    (ctl_crit_win),
    .lv_crit_cand_valid (cand_valid[2]),
    .lv_crit_cand_pc    (cand_pc[2]),
    .lv_conv_cand_ready (cand_ready[2]),
    .lv_conv_done_valid (done_valid[2]),
    .lv_conv_done_pc    (done_pc[2]),
    .lv_conv_done_ok    (done_ok[2])
);

// =============================================================================
// Observation points of each size
// =============================================================================

typedef struct {
    bit [255:0]      valid;
    bit [256*12-1:0] tag;
    bit [256*2-1:0]  util;
    bit [256*4-1:0]  miss;
    bit              hold_valid;
    bit              hold_sent;
    int              hold_idx;
    longint          hold_pc;
    longint          win;
} crit_view;

function automatic crit_view observe(input int size);
    crit_view view;
    case (size)
        0: begin
            view.valid = dut32.lv_crit_valid_q;
            view.tag   = dut32.lv_crit_tag_q;
            view.util  = dut32.lv_crit_util_q;
            view.miss  = dut32.lv_crit_miss_q;
            view.hold_valid = dut32.lv_crit_hold_valid_q;
            view.hold_sent  = dut32.lv_crit_hold_sent_q;
            view.hold_idx   = dut32.lv_crit_hold_idx_q;
            view.hold_pc    = dut32.lv_crit_hold_pc_q;
            view.win        = dut32.lv_crit_win_q;
        end
        1: begin
            view.valid = dut128.lv_crit_valid_q;
            view.tag   = dut128.lv_crit_tag_q;
            view.util  = dut128.lv_crit_util_q;
            view.miss  = dut128.lv_crit_miss_q;
            view.hold_valid = dut128.lv_crit_hold_valid_q;
            view.hold_sent  = dut128.lv_crit_hold_sent_q;
            view.hold_idx   = dut128.lv_crit_hold_idx_q;
            view.hold_pc    = dut128.lv_crit_hold_pc_q;
            view.win        = dut128.lv_crit_win_q;
        end
        default: begin
            view.valid = dut256.lv_crit_valid_q;
            view.tag   = dut256.lv_crit_tag_q;
            view.util  = dut256.lv_crit_util_q;
            view.miss  = dut256.lv_crit_miss_q;
            view.hold_valid = dut256.lv_crit_hold_valid_q;
            view.hold_sent  = dut256.lv_crit_hold_sent_q;
            view.hold_idx   = dut256.lv_crit_hold_idx_q;
            view.hold_pc    = dut256.lv_crit_hold_pc_q;
            view.win        = dut256.lv_crit_win_q;
        end
    endcase
    return view;
endfunction

// =============================================================================
// Checks
// =============================================================================

crit_model model [SIZES];

task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) begin
        $display("FAIL %s: %s", test_name, what);
        $finish;
    end
endtask

task automatic compare(input int size);
    crit_view  view;
    crit_model m;
    string     name;
    view = observe(size);
    m    = model[size];
    name = $sformatf("%0d entries", m.n);
    for (int e = 0; e < m.n; e++) begin
        if (view.valid[e] != m.valid[e])
            fail($sformatf("%s, entry %0d valid %0d, model %0d", name, e, view.valid[e], m.valid[e]));
        else if (m.valid[e] && (view.tag[e*12 +: 12] != m.tag[e] || view.util[e*2 +: 2] != m.util[e]))
            fail($sformatf("%s, entry %0d tag %h utility %0d, model %h %0d", name, e,
                           view.tag[e*12 +: 12], view.util[e*2 +: 2], m.tag[e], m.util[e]));
        if (view.miss[e*4 +: 4] != m.miss[e])
            fail($sformatf("%s, entry %0d miss %0d, model %0d", name, e, view.miss[e*4 +: 4], m.miss[e]));
    end
    if (view.hold_valid != m.hold_valid || (m.hold_valid &&
        (view.hold_sent != m.hold_sent || view.hold_idx != m.hold_idx || view.hold_pc != m.hold_pc)))
        fail($sformatf("%s, hold %0d %0d %0d %h, model %0d %0d %0d %h", name, view.hold_valid,
                       view.hold_sent, view.hold_idx, view.hold_pc, m.hold_valid, m.hold_sent,
                       m.hold_idx, m.hold_pc));
    if (cand_valid[size] != (m.hold_valid && !m.hold_sent) || (cand_valid[size] && cand_pc[size] != m.hold_pc))
        fail($sformatf("%s, offer %0d %h, model %0d %h", name, cand_valid[size], cand_pc[size],
                       m.hold_valid && !m.hold_sent, m.hold_pc));
    if (view.win != m.win)
        fail($sformatf("%s, window %0d, model %0d", name, view.win, m.win));
endtask

// =============================================================================
// Stimulus
// =============================================================================

// A few index and tag values, so entries conflict in every table size
longint  pool [16];
int      learn_wait [SIZES];
longint  learn_pc [SIZES];

// Draws come from the testbench's own xorshift64 rather than $urandom, so that
// a seed gives the same stimulus in every simulator
longint unsigned draw_state = 64'h9e37_79b9_7f4a_7c15;

function automatic int urand(input int n);
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return (n <= 1) ? 0 : int'((draw_state >> 32) % n);
endfunction

function automatic longint pick_pc();
    return pool[urand(mode == "hot" ? 4 : 16)];
endfunction

task automatic drive();
    longint pc0 = pick_pc();
    longint pc1 = pick_pc();
    int     r = urand(10);
    if (r < 3) pc1 = pc0;
    else if (r < 5) pc1 = pc0 ^ (longint'(1) << 20);

    res_pc = {pc1, pc0};
    for (int s = 0; s < 2; s++) begin
        res_valid[s]      = urand(100) < 60;
        res_mispredict[s] = urand(100) < 70;
        res_diverged[s]   = urand(100) < 4;
        res_oldq[s]       = urand(100) < 80;
        res_cond[s]       = urand(100) < 90;
        res_guard[s]      = urand(100) < 4;
    end
    bred_valid = urand(100) < 2;

    for (int s = 0; s < 6; s++) begin
        ret_valid[s]      = urand(2);
        ret_false_path[s] = urand(10) == 0;
    end
    if (urand(5000) == 0)
        ctl_crit_win = LV_CTL_CRIT_WIN_MIN + urand(3);

    // Learner stubs: take an offer at random, finish 4 to 60 cycles later
    for (int k = 0; k < SIZES; k++) begin
        cand_ready[k] = 1'b0;
        done_valid[k] = 1'b0;
        done_ok[k]    = urand(2);
        done_pc[k]    = learn_pc[k];
        if (learn_wait[k] > 0) begin
            learn_wait[k]--;
            done_valid[k] = (learn_wait[k] == 0);
        end else if (cand_valid[k] && urand(3) == 0) begin
            cand_ready[k] = 1'b1;
        end
    end
endtask

// Remembers a transfer for the learner stub
task automatic note_transfers();
    for (int k = 0; k < SIZES; k++)
        if (cand_valid[k] && cand_ready[k]) begin
            learn_wait[k] = 4 + urand(56);
            learn_pc[k]   = cand_pc[k];
        end
endtask

// =============================================================================
// Directed case: a miss on an entry saturated by another branch
// =============================================================================

// Branch A saturates its entry while the hold register is busy with branch C, and branch B, which
// maps to the same entry with another tag, then misses once. B must not be offered; A is offered
// at its next miss.
localparam longint FOREIGN_A = 64'h8000_0000;
localparam longint FOREIGN_B = FOREIGN_A ^ (longint'(1) << 14);
localparam longint FOREIGN_C = FOREIGN_A | 64'h2;

task automatic drive_foreign();
    longint pc = 0;

    res_valid      = '0;
    res_mispredict = '0;
    res_diverged   = '0;
    res_oldq       = '0;
    res_cond       = '0;
    res_guard      = '0;
    bred_valid     = 1'b0;
    ret_valid      = '0;
    ret_false_path = '0;
    cand_ready     = '0;
    done_valid     = '0;
    done_ok        = '0;

    if (cycle < 30 && cycle % 2 == 0) pc = FOREIGN_C;
    else if (cycle >= 30 && cycle < 60 && cycle % 2 == 0) pc = FOREIGN_A;
    else if (cycle == 70) pc = FOREIGN_B;
    else if (cycle == 80) pc = FOREIGN_A;

    if (pc != 0) begin
        res_valid[0]      = 1'b1;
        res_mispredict[0] = 1'b1;
        res_oldq[0]       = 1'b1;
        res_cond[0]       = 1'b1;
    end
    res_pc = {64'h0, pc};

    if (cycle == 60) cand_ready = '1;
    if (cycle == 64) done_valid = '1;
    for (int k = 0; k < SIZES; k++)
        done_pc[k] = FOREIGN_C;
endtask

// Expected offers after the edge of each cycle
task automatic check_foreign(input int size);
    if (cycle >= 66 && cycle < 81 && cand_valid[size])
        fail($sformatf("size %0d, offer of %h before branch A misses again", size, cand_pc[size]));
    if (cycle == 82 && !(cand_valid[size] && cand_pc[size] == FOREIGN_A))
        fail($sformatf("size %0d, offer %0d %h, expected branch A %h", size, cand_valid[size],
                       cand_pc[size], FOREIGN_A));
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    bit      valid_in [2];
    bit      mispredict_in [2];
    bit      diverged_in [2];
    bit      oldq_in [2];
    longint  pc_in [2];
    bit      cond_in [2];
    bit      guard_in [2];
    int      true_path;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    draw_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 20);

    model[0] = new(32);
    model[1] = new(128);
    model[2] = new(256);
    for (int i = 0; i < 16; i++)
        pool[i] = 64'h8000_0000 | (longint'(urand(4)) << 21) | (longint'(urand(8)) << 1) |
                  (longint'(i % 4) << 9) | (longint'(urand(2)) << 13);

    // Two PCs of the hot set share an index in every table size, so that hot
    // entries are replaced whatever the seed draws
    if (mode == "hot")
        pool[1] = (pool[1] & ~longint'(14)) | (pool[0] & 14);

    for (int k = 0; k < SIZES; k++) begin
        learn_wait[k] = 0;
        learn_pc[k]   = 0;
    end

    res_valid      = '0;
    res_mispredict = '0;
    res_diverged   = '0;
    res_oldq       = '0;
    res_pc         = '0;
    res_cond       = '0;
    res_guard      = '0;
    bred_valid     = 1'b0;
    ret_valid      = '0;
    ret_false_path = '0;
    ctl_crit_win   = LV_CTL_CRIT_WIN_MIN;
    cand_ready     = '0;
    done_valid     = '0;
    done_ok        = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < cycles) begin
        if (mode == "foreign") drive_foreign();
        else drive();
        @(posedge clk);
        note_transfers();
        true_path = 0;
        for (int s = 0; s < 6; s++)
            true_path += ret_valid[s] && !ret_false_path[s];
        for (int s = 0; s < 2; s++) begin
            valid_in[s]      = res_valid[s];
            mispredict_in[s] = res_mispredict[s];
            diverged_in[s]   = res_diverged[s];
            oldq_in[s]       = res_oldq[s];
            pc_in[s]         = res_pc[s*64 +: 64];
            cond_in[s]       = res_cond[s];
            guard_in[s]      = res_guard[s];
        end
        for (int k = 0; k < SIZES; k++)
            model[k].step(valid_in, mispredict_in, diverged_in, oldq_in, pc_in, cond_in, guard_in,
                          bred_valid, true_path, ctl_crit_win, cand_ready[k], done_valid[k], done_ok[k]);
        #0.1;
        for (int k = 0; k < SIZES; k++) begin
            compare(k);
            if (mode == "foreign") check_foreign(k);
        end
        cycle++;
        @(negedge clk);
    end

    for (int k = 0; k < SIZES; k++) begin
        crit_model m;
        m = model[k];
        $display("crit %0d: hits %0d allocations %0d replacements %0d decays %0d slot-1 counts %0d held drops %0d offers %0d sent %0d done ok %0d not ok %0d clears %0d busy saturations %0d foreign saturations %0d",
                 m.n, m.hits, m.allocs, m.replaces, m.decays, m.slot1_counts, m.held_drops, m.offers, m.sent,
                 m.oks, m.not_oks, m.clears, m.busy_saturations, m.foreign_saturations);
        if (mode == "foreign") begin
            if (m.offers != 2 || !m.busy_saturations || !m.foreign_saturations)
                fail($sformatf("%0d entries: the directed sequence did not run as planned", m.n));
        end else if (!m.hits || !m.allocs || !m.replaces || !m.decays || !m.slot1_counts || !m.held_drops ||
            !m.offers || !m.oks || !m.not_oks || !m.clears || !m.busy_saturations || !m.foreign_saturations)
            fail($sformatf("%0d entries: a case of the chapter was not reached", m.n));
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

endmodule
