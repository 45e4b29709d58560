// =============================================================================
// tb_thr.sv : throttle unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_pred.vh"
`include "lv_ctl.vh"

// =============================================================================
// Settings
// =============================================================================

localparam ENT_N   = 32;
localparam INV_MAX = 15;
localparam CYC_MAX = (1 << 18) - 1;

string   test_name = "unit_thr";
string   mode      = "rand";
int      seed      = 1;
longint  cycles    = 200000;
longint  cycle     = 0;
int      errors    = 0;

// =============================================================================
// Block under test
// =============================================================================

reg                           clk = 1'b0;
reg                           rst_n = 1'b0;
reg  [LV_RET_N-1:0]           ret_valid;
reg  [LV_RET_N-1:0]           ret_false_path;
reg                           new_valid;
reg  [LV_PRED_IDX_W-1:0]      new_entry;
reg                           inv_valid;
reg  [LV_PRED_IDX_W-1:0]      inv_entry;
reg  [LV_CTL_EPOCH_W-1:0]     ctl_epoch_len;
reg  [LV_CTL_THR_SHIFT_W-1:0] ctl_thr_shift;
reg  [LV_CTL_THR_PERIOD_W-1:0] ctl_thr_period;
wire [ENT_N-1:0]              thr_allow;
wire [5:0]                    thr_moves;

always #1 clk = ~clk;

lv_thr dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .lv_ret_valid      (ret_valid),
    .lv_ret_false_path (ret_false_path),
    .lv_pred_new_valid (new_valid),
    .lv_pred_new_entry (new_entry),
    .lv_pred_inv_valid (inv_valid),
    .lv_pred_inv_entry (inv_entry),
    .lv_ctl_epoch_len  (ctl_epoch_len),
    .lv_ctl_thr_shift  (ctl_thr_shift),
    .lv_ctl_thr_period (ctl_thr_period),
    .lv_thr_allow      (thr_allow),
    .lv_thr_moves      (thr_moves)
);

// =============================================================================
// Reference model, from the throttle chapter
// =============================================================================

int      m_state [ENT_N];
int      m_inv [ENT_N];
bit      m_allow [ENT_N];
int      m_moves;
bit      m_phase;
int      m_code;
longint  m_inst;
int      m_pre;
longint  m_cyc;
longint  m_off;
longint  m_margin;
longint  m_on;
bit      m_go;
bit      m_cmp;
bit      m_bad;
bit      m_good;
bit      m_reset;
longint  m_pairs;
int      m_ret_q;
bit      m_new_q;
int      m_new_entry_q;
bit      m_inc_q;
int      m_inc_entry_q;

// Coverage of the chapter's cases
int      seen_move [5][5];
int      seen_loss_saturated;
int      seen_both_saturated;
int      seen_bad;
int      seen_good;
int      seen_none;
int      seen_resets;
int      seen_reset_effect;
int      seen_new;
longint  seen_max_off;

function automatic int step_bad(input int state);
    case (state)
        LV_THR_NEUTRAL: return LV_THR_LBAD;
        LV_THR_LGOOD:   return LV_THR_NEUTRAL;
        LV_THR_LBAD:    return LV_THR_BAD;
        default:        return state;
    endcase
endfunction

function automatic int step_good(input int state);
    case (state)
        LV_THR_NEUTRAL: return LV_THR_LGOOD;
        LV_THR_LGOOD:   return LV_THR_GOOD;
        LV_THR_LBAD:    return LV_THR_NEUTRAL;
        default:        return state;
    endcase
endfunction

task automatic model_reset();
    for (int e = 0; e < ENT_N; e++) begin
        m_state[e] = LV_THR_NEUTRAL;
        m_inv[e]   = 0;
        m_allow[e] = 1'b0;
    end
    m_moves = 0;
    m_phase = 1'b0;
    m_code  = LV_CTL_EPOCH_RST;
    m_inst  = 0;
    m_pre   = 0;
    m_cyc   = 0;
    m_off   = 0;
    m_margin = 0;
    m_on    = 0;
    m_go    = 1'b0;
    m_cmp   = 1'b0;
    m_bad   = 1'b0;
    m_good  = 1'b0;
    m_reset = 1'b0;
    m_pairs = 0;
    m_ret_q = 0;
    m_new_q = 1'b0;
    m_inc_q = 1'b0;
    m_new_entry_q = 0;
    m_inc_entry_q = 0;
endtask

// One clock edge, from the inputs of the cycle that ends
task automatic model_step();
    int      true_path = 0;
    longint  sum;
    bit      ending;
    int      pre_next;
    longint  cyc_next;
    bit      phase_next;
    int      shift;
    int      period;
    longint  margin;
    bit      reset_now;
    bit      bad_now;
    bit      good_now;
    int      state_next [ENT_N];
    int      inv_next [ENT_N];
    int      moves = 0;

    for (int s = 0; s < LV_RET_N; s++)
        true_path += ret_valid[s] && !ret_false_path[s];

    // Entries, from last cycle's verdict
    for (int e = 0; e < ENT_N; e++) begin
        int next = m_state[e];
        int count = m_inv[e];
        bit renewed = m_new_q && m_new_entry_q == e;
        if (count == INV_MAX && m_bad)
            next = step_bad(next);
        else if (count == INV_MAX && m_good)
            next = step_good(next);
        if (next != m_state[e] && !renewed) begin
            moves++;
            seen_move[m_state[e]][next]++;
        end
        if (m_reset)
            next = LV_THR_NEUTRAL;
        if (m_cmp)
            count = 0;
        if (m_inc_q && m_inc_entry_q == e && count < INV_MAX)
            count++;
        if (renewed) begin
            next = LV_THR_NEUTRAL;
            count = 0;
            seen_new++;
        end
        state_next[e] = next;
        inv_next[e]   = count;
    end
    if (m_reset) begin
        seen_resets++;
        for (int e = 0; e < ENT_N; e++)
            if (m_state[e] != LV_THR_NEUTRAL || m_inv[e] != 0) begin
                seen_reset_effect++;
                break;
            end
    end

    // Verdict of the pair that ended two cycles ago
    shift  = (ctl_thr_shift == 0) ? 1 : ctl_thr_shift;
    period = (ctl_thr_period == 0) ? 1 : ctl_thr_period;
    margin = m_margin;
    m_margin = m_off >> shift;
    reset_now = (m_pairs + 1) >= (longint'(1) << period);
    if (m_on == CYC_MAX)
        bad_now = (m_off != CYC_MAX);
    else
        bad_now = m_on > m_off + margin;
    good_now = (m_on != CYC_MAX) && (m_on < m_off - margin);

    // Epoch
    sum      = m_inst + m_ret_q;
    ending   = sum >= (longint'(4096) << m_code);
    pre_next = (m_pre + 1) % (1 << m_code);
    cyc_next = (pre_next == 0 && m_cyc < CYC_MAX) ? m_cyc + 1 : m_cyc;
    phase_next = ending ? !m_phase : m_phase;

    if (m_go) begin
        m_cmp   = 1'b1;
        m_bad   = bad_now && !reset_now;
        m_good  = good_now && !reset_now;
        m_reset = reset_now;
        m_pairs = reset_now ? 0 : m_pairs + 1;
        if (m_on == CYC_MAX && m_off != CYC_MAX) seen_loss_saturated++;
        if (m_on == CYC_MAX && m_off == CYC_MAX) seen_both_saturated++;
        if (!reset_now && bad_now) seen_bad++;
        else if (!reset_now && good_now) seen_good++;
        else if (!reset_now) seen_none++;
    end else begin
        m_cmp   = 1'b0;
        m_bad   = 1'b0;
        m_good  = 1'b0;
        m_reset = 1'b0;
    end

    if (ending) begin
        if (m_phase) m_on = cyc_next;
        else begin
            m_off = cyc_next;
            if (cyc_next > seen_max_off) seen_max_off = cyc_next;
        end
        m_go    = m_phase;
        m_phase = !m_phase;
        m_code  = (ctl_epoch_len > 4) ? 4 : ctl_epoch_len;
        m_inst  = 0;
        m_pre   = 0;
        m_cyc   = 0;
    end else begin
        if (m_inst == 0)
            m_code = (ctl_epoch_len > 4) ? 4 : ctl_epoch_len;
        m_go   = 1'b0;
        m_inst = sum;
        m_pre  = pre_next;
        m_cyc  = cyc_next;
    end

    for (int e = 0; e < ENT_N; e++) begin
        m_state[e] = state_next[e];
        m_inv[e]   = inv_next[e];
        m_allow[e] = phase_next ? (state_next[e] != LV_THR_BAD) : (state_next[e] == LV_THR_GOOD);
    end
    m_moves = moves;

    m_ret_q       = true_path;
    m_new_q       = new_valid;
    m_new_entry_q = new_entry;
    m_inc_q       = inv_valid;
    m_inc_entry_q = inv_entry;
endtask

// =============================================================================
// Comparison with the observation points
// =============================================================================

task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) begin
        $display("FAIL %s: %s", test_name, what);
        $finish;
    end
endtask

task automatic compare();
    for (int e = 0; e < ENT_N; e++) begin
        if (dut.lv_thr_state_q[e*3 +: 3] != m_state[e])
            fail($sformatf("entry %0d state %0d, model %0d", e, dut.lv_thr_state_q[e*3 +: 3], m_state[e]));
        if (dut.lv_thr_inv_q[e*4 +: 4] != m_inv[e])
            fail($sformatf("entry %0d involvement %0d, model %0d", e, dut.lv_thr_inv_q[e*4 +: 4], m_inv[e]));
        if (thr_allow[e] != m_allow[e])
            fail($sformatf("entry %0d allow %0d, model %0d", e, thr_allow[e], m_allow[e]));
    end
    if (thr_moves != m_moves)
        fail($sformatf("moves %0d, model %0d", thr_moves, m_moves));
    if (dut.lv_thr_phase_q != m_phase)
        fail($sformatf("phase %0d, model %0d", dut.lv_thr_phase_q, m_phase));
    if (dut.lv_thr_cyc_q != m_cyc)
        fail($sformatf("cycle count %0d, model %0d", dut.lv_thr_cyc_q, m_cyc));
    if (dut.lv_thr_inst_q != m_inst)
        fail($sformatf("instruction count %0d, model %0d", dut.lv_thr_inst_q, m_inst));
    if (dut.lv_thr_off_q != m_off || dut.lv_thr_on_q != m_on)
        fail($sformatf("saved counts %0d %0d, model %0d %0d", dut.lv_thr_off_q, dut.lv_thr_on_q, m_off, m_on));
    if (dut.lv_thr_pairs_q != m_pairs)
        fail($sformatf("pairs %0d, model %0d", dut.lv_thr_pairs_q, m_pairs));
endtask

// No entry ever moves from NEUTRAL to a final state in one step
always @(posedge clk) begin : forbidden
    reg [3*ENT_N-1:0] previous;
    if (rst_n) begin
        for (int e = 0; e < ENT_N; e++)
            if (previous[e*3 +: 3] == LV_THR_NEUTRAL &&
                (dut.lv_thr_state_q[e*3 +: 3] == LV_THR_GOOD || dut.lv_thr_state_q[e*3 +: 3] == LV_THR_BAD))
                fail($sformatf("entry %0d moved from NEUTRAL to a final state", e));
    end
    previous = dut.lv_thr_state_q;
end

// =============================================================================
// Stimulus
// =============================================================================

// Retirement gap of each phase: one group every gap cycles
int      gap_off = 1;
int      gap_on  = 1;
int      group_n = 6;
int      gap_count = 0;
bit      involve [ENT_N];
int      inv_rate = 300;

// Draws come from the testbench's own xorshift64 rather than $urandom, so that
// a seed gives the same stimulus in every simulator
longint unsigned draw_state = 64'h9e37_79b9_7f4a_7c15;

function automatic int urand(input int n);
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return (n <= 1) ? 0 : int'((draw_state >> 32) % n);
endfunction

// Plans the next pair from the model state
task automatic plan_pair(input int pair);
    case (mode)
        "fsm": begin
            // Verdicts over a reset period of eight pairs. Entries 0 to 7 take
            // part in the bad pairs only, 8 to 15 in the good pairs only, 16 to
            // 23 in every pair and 24 to 31 in none
            int k = pair % 8;
            bit bad = (k == 0) || (k == 3) || (k == 4);
            bit good = (k == 1) || (k == 2) || (k == 6);
            for (int e = 0; e < ENT_N; e++)
                involve[e] = (e < 8) ? bad : (e < 16) ? good : (e < 24);
            gap_off = good ? 2 : 1;
            gap_on  = bad ? 2 : 1;
        end
        "lowipc": begin
            for (int e = 0; e < ENT_N; e++)
                involve[e] = e < 4;
            case (pair % 4)
                0: begin gap_off = 40; gap_on = 70; end
                1: begin gap_off = 70; gap_on = 80; end
                2: begin gap_off = 20; gap_on = 10; end
                default: begin gap_off = 10; gap_on = 20; end
            endcase
        end
        default: begin
            for (int e = 0; e < ENT_N; e++)
                involve[e] = urand(3) != 0;
            gap_off = 1 + urand(3);
            gap_on  = 1 + urand(3);
            group_n = 1 + urand(6);
        end
    endcase
endtask

task automatic drive();
    int gap = m_phase ? gap_on : gap_off;
    ret_valid      = '0;
    ret_false_path = '0;
    gap_count++;
    if (gap_count >= gap) begin
        gap_count = 0;
        for (int s = 0; s < group_n; s++) begin
            ret_valid[s] = 1'b1;
            ret_false_path[s] = (mode == "rand") && urand(8) == 0;
        end
    end

    inv_valid = 1'b0;
    inv_entry = urand(ENT_N);
    if (urand(1000) < inv_rate) begin
        for (int tries = 0; tries < 4 && !involve[inv_entry]; tries++)
            inv_entry = urand(ENT_N);
        inv_valid = involve[inv_entry];
    end

    new_valid = (mode == "rand" || mode == "reset") && urand(5000) == 0;
    new_entry = urand(ENT_N);

    if (mode == "rand" && urand(20000) == 0) begin
        ctl_epoch_len  = urand(8);
        ctl_thr_shift  = urand(8);
        ctl_thr_period = urand(16);
    end
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    int  pair;
    bit  last_go;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    draw_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 20);
    pair    = 0;
    last_go = 1'b0;

    ret_valid      = '0;
    ret_false_path = '0;
    new_valid      = 1'b0;
    new_entry      = '0;
    inv_valid      = 1'b0;
    inv_entry      = '0;
    ctl_thr_shift  = 3'd5;
    ctl_thr_period = 4'd8;
    ctl_epoch_len  = 3'd0;
    case (mode)
        "fsm":    begin ctl_thr_shift = 3'd3; ctl_thr_period = 4'd3; end
        "lowipc": begin ctl_thr_shift = 3'd5; ctl_thr_period = 4'd15; ctl_epoch_len = 3'd2; group_n = 1; end
        "reset":  begin ctl_thr_shift = 3'd3; ctl_thr_period = 4'd2; end
        default:  ;
    endcase
    model_reset();
    for (int e = 0; e < ENT_N; e++)
        involve[e] = 1'b0;
    plan_pair(0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < cycles) begin
        drive();
        @(posedge clk);
        model_step();
        #0.1;
        compare();
        if (m_go && !last_go) begin
            pair++;
            plan_pair(pair);
        end
        last_go = m_go;
        cycle++;
        @(negedge clk);
    end

    // What each mode exists to show
    case (mode)
        "fsm": begin
            if (!seen_move[LV_THR_NEUTRAL][LV_THR_LBAD] || !seen_move[LV_THR_LBAD][LV_THR_BAD] ||
                !seen_move[LV_THR_NEUTRAL][LV_THR_LGOOD] || !seen_move[LV_THR_LGOOD][LV_THR_GOOD] ||
                !seen_move[LV_THR_LGOOD][LV_THR_NEUTRAL] || !seen_move[LV_THR_LBAD][LV_THR_NEUTRAL])
                fail("not every transition of the state table was taken");
            if (!seen_none)
                fail("no pair without a verdict");
        end
        "lowipc": begin
            if (!seen_loss_saturated || !seen_both_saturated || !seen_good)
                fail("low-IPC pairs did not cover a saturated loss, two saturated counts and a gain");
        end
        "reset": begin
            if (seen_reset_effect < 2)
                fail("fewer than two periodic resets that returned a moved entry to NEUTRAL");
        end
        default: begin
            if (!seen_bad || !seen_good || !seen_new)
                fail("random run without a bad verdict, a good verdict or a new entry");
        end
    endcase

    $display("thr: %0d pairs, verdicts bad %0d good %0d none %0d, saturated losses %0d, both saturated %0d, resets %0d",
             pair, seen_bad, seen_good, seen_none, seen_loss_saturated, seen_both_saturated, seen_resets);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

endmodule
