// =============================================================================
// tb_pred_table.sv : predication table testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_pred.vh"

localparam N       = LV_PRED_N;
localparam PC_W    = LV_PRED_PC_W;
localparam POOL_N  = 48;
localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg                         wr_valid;
reg  [LV_VA_W-1:0]          wr_pc;
reg  [LV_CONV_W-1:0]        wr_type;
reg                         wr_back;
reg  [LV_VA_W-1:0]          wr_target;
reg  [LV_VA_W-1:0]          wr_reconv;
reg  [LV_SIZE_W-1:0]        wr_size;
reg                         trn_valid;
reg  [LV_VA_W-1:0]          trn_pc;
reg  [SLOTS_W-1:0]          trn_slot;
reg  [LV_FB_SLOTS-1:0]      trn_cond;
reg  [LV_FB_SLOTS-1:0]      trn_taken;
reg  [LV_PRED_META_W-1:0]   trn_meta;
reg                         trn_div;
reg                         div_valid;
reg  [PC_W-1:0]             div_pc;

wire                        new_valid;
wire [LV_PRED_IDX_W-1:0]    new_entry;
wire                        inv_valid;
wire [LV_PRED_IDX_W-1:0]    inv_entry;
wire                        flush_avoid;
wire [N-1:0]                kill;
wire [N-1:0]                tab_valid;
wire [N-1:0]                conf_ok;
wire [N-1:0]                tfirst;
wire [N*PC_W-1:0]           tab_pc;
wire [N*PC_W-1:0]           tab_target;
wire [N*PC_W-1:0]           tab_reconv;
wire [N*LV_CONV_W-1:0]      tab_type;
wire [N-1:0]                tab_back;

lv_pred_table dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_conv_wr_valid   (wr_valid),
    .lv_conv_wr_pc      (wr_pc),
    .lv_conv_wr_type    (wr_type),
    .lv_conv_wr_backward(wr_back),
    .lv_conv_wr_target  (wr_target),
    .lv_conv_wr_reconv  (wr_reconv),
    .lv_conv_wr_size    (wr_size),
    .lv_pred_new_valid  (new_valid),
    .lv_pred_new_entry  (new_entry),
    .lv_pred_trn_valid  (trn_valid),
    .lv_pred_trn_pc     (trn_pc),
    .lv_pred_trn_slot   (trn_slot),
    .lv_pred_trn_cond   (trn_cond),
    .lv_pred_trn_taken  (trn_taken),
    .lv_pred_trn_meta   (trn_meta),
    .lv_pred_trn_div    (trn_div),
    .lv_pred_inv_valid  (inv_valid),
    .lv_pred_inv_entry  (inv_entry),
    .lv_pred_flush_avoid(flush_avoid),
    .lv_div_valid       (div_valid),
    .lv_div_pc          (div_pc),
    .lv_kill            (kill),
    .lv_valid           (tab_valid),
    .lv_conf_ok         (conf_ok),
    .lv_tfirst          (tfirst),
    .lv_pc              (tab_pc),
    .lv_target          (tab_target),
    .lv_reconv          (tab_reconv),
    .lv_type            (tab_type),
    .lv_back            (tab_back)
);

initial clk = 1'b0;
always #1 clk = ~clk;

// =============================================================================
// Reference model of the table rules
// =============================================================================

bit              m_valid [N];
bit [PC_W-1:0]   m_pc    [N];
bit [PC_W-1:0]   m_target[N];
bit [PC_W-1:0]   m_reconv[N];
bit [1:0]        m_type  [N];
bit              m_back  [N];
bit [1:0]        m_size  [N];
int              m_conf  [N];
bit [15:0]       m_lfsr;
int              m_repl;
bit              m_new_valid;
int              m_new_entry;

// Counter updates drawn in one cycle and written in the next, a divergence
// clear after the training updates
int              p_n;
int              p_entry[3];
int              p_delta[3];
bit              p_clear[3];
bit              m_alloc_prev[N];

bit [LV_VA_W-1:0] pool[POOL_N];

// Inputs of the previous cycle, which the table applies in this one
bit                        a_wr_valid;
bit [LV_VA_W-1:0]          a_wr_pc;
bit [LV_CONV_W-1:0]        a_wr_type;
bit                        a_wr_back;
bit [LV_VA_W-1:0]          a_wr_target;
bit [LV_VA_W-1:0]          a_wr_reconv;
bit [LV_SIZE_W-1:0]        a_wr_size;
bit                        a_trn_valid;
bit [LV_VA_W-1:0]          a_trn_pc;
bit [SLOTS_W-1:0]          a_trn_slot;
bit [LV_FB_SLOTS-1:0]      a_trn_cond;
bit [LV_FB_SLOTS-1:0]      a_trn_taken;
bit [LV_PRED_META_W-1:0]   a_trn_meta;
bit                        a_trn_div;
bit                        a_div_valid;
bit [PC_W-1:0]             a_div_pc;

string test_name;
int    seed;
int    run_cycles;
int    wr_rate;
int    errors;
int    events;
int    decrements;
int    replacements;
int    clears;
int    avoided;
int    div_guards;

function automatic bit [15:0] lfsr_step(bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
endfunction

function automatic int draw_k(bit [1:0] size);
    case (size)
        2'd0: return 14;
        2'd1: return 30;
        2'd2: return 48;
        default: return 69;
    endcase
endfunction

function automatic void model_reset();
    for (int e = 0; e < N; e++) begin
        m_valid[e] = 0; m_pc[e] = 0; m_target[e] = 0; m_reconv[e] = 0;
        m_type[e] = 0; m_back[e] = 0; m_size[e] = 0; m_conf[e] = 0;
    end
    m_lfsr = 16'hACE1;
    m_repl = 0;
    m_new_valid = 0;
    m_new_entry = 0;
    p_n = 0;
    clears = 0;
    for (int e = 0; e < N; e++) m_alloc_prev[e] = 0;
endfunction

// Entry chosen by a learner write. Order 3 compares the counters held at the
// start of the cycle, before the updates written at its end.
function automatic int model_choice(bit [LV_VA_W-1:0] pc, int conf[N], output bit in_place);
    in_place = 0;
    for (int e = 0; e < N; e++) if (m_valid[e] && m_pc[e] == pc[LV_VA_W-1:1]) begin
        in_place = 1;
        return e;
    end
    for (int e = 0; e < N; e++) if (!m_valid[e]) return e;
    for (int k = 0; k < N; k++) begin
        int e = (m_repl + k) % N;
        if (e >= m_repl && conf[e] < 32) return e;
    end
    for (int e = 0; e < N; e++) if (conf[e] < 32) return e;
    return m_repl;
endfunction

function automatic void model_step();
    bit [LV_PRED_SM_W-1:0] sm;
    bit ev;
    int e;
    bit [LV_VA_W-1:0] spc;
    bit in_place;
    int w;
    bit valid_before[N];
    bit [PC_W-1:0] pc_before[N];
    int conf_start[N];

    for (int k = 0; k < N; k++) begin
        valid_before[k] = m_valid[k];
        pc_before[k] = m_pc[k];
        conf_start[k] = m_conf[k];
    end

    // Updates drawn in the previous cycle, except on an entry allocated then
    for (int k = 0; k < p_n; k++) begin
        e = p_entry[k];
        if (!m_alloc_prev[e]) begin
            if (p_clear[k]) begin
                m_conf[e] = 0;
                clears++;
            end else if (p_delta[k] > 0 && m_conf[e] < 63) m_conf[e]++;
            else if (p_delta[k] < 0 && m_conf[e] > 0) begin
                m_conf[e]--;
                decrements++;
            end
        end
    end
    p_n = 0;
    for (int k = 0; k < N; k++) m_alloc_prev[k] = 0;

    // Training, slot 0 first
    for (int s = 0; s < LV_FB_SLOTS; s++) begin
        sm = a_trn_meta[s*LV_PRED_SM_W+:LV_PRED_SM_W];
        e = sm[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO];
        spc = a_trn_pc + 2 * a_trn_slot[s*LV_SI_W+LV_SI_OFF_LO+:4];
        ev = a_trn_valid && a_trn_cond[s] && sm[LV_PRED_SM_HIT] && valid_before[e] &&
             pc_before[e] == spc[LV_VA_W-1:1];
        if (ev) begin
            events++;
            p_entry[p_n] = e;
            p_clear[p_n] = 0;
            if (sm[LV_PRED_SM_DIR] != a_trn_taken[s]) p_delta[p_n] = 1;
            else if (m_lfsr[7:0] < draw_k(m_size[e])) p_delta[p_n] = -1;
            else p_delta[p_n] = 0;
            p_n++;
            m_lfsr = lfsr_step(m_lfsr);
        end
    end

    // Divergence, after the training events of the cycle
    if (a_div_valid) begin
        for (int k = 0; k < N; k++) if (valid_before[k] && pc_before[k] == a_div_pc) begin
            p_entry[p_n] = k;
            p_delta[p_n] = 0;
            p_clear[p_n] = 1;
            p_n++;
        end
    end

    // Learner write
    m_new_valid = 0;
    if (a_wr_valid) begin
        w = model_choice(a_wr_pc, conf_start, in_place);
        if (!in_place && valid_before_all()) begin
            m_repl = (w + 1) % N;
            replacements++;
        end
        m_valid[w] = 1;
        m_pc[w] = a_wr_pc[LV_VA_W-1:1];
        m_target[w] = a_wr_target[LV_VA_W-1:1];
        m_reconv[w] = a_wr_reconv[LV_VA_W-1:1];
        m_type[w] = a_wr_type;
        m_back[w] = a_wr_back;
        m_size[w] = a_wr_size;
        if (!in_place) m_conf[w] = 0;
        m_alloc_prev[w] = !in_place;
        m_new_valid = !in_place;
        m_new_entry = w;
    end
endfunction

function automatic bit valid_before_all();
    for (int e = 0; e < N; e++) if (!m_valid[e]) return 0;
    return 1;
endfunction

task automatic fail(string what);
    errors++;
    if (errors < 10) $display("ERROR %0t: %s", $time, what);
endtask

task automatic compare();
    for (int e = 0; e < N; e++) begin
        if (tab_valid[e] !== m_valid[e]) fail($sformatf("entry %0d valid", e));
        if (m_valid[e]) begin
            if (tab_pc[e*PC_W+:PC_W] !== m_pc[e]) fail($sformatf("entry %0d pc", e));
            if (tab_target[e*PC_W+:PC_W] !== m_target[e]) fail($sformatf("entry %0d target", e));
            if (tab_reconv[e*PC_W+:PC_W] !== m_reconv[e]) fail($sformatf("entry %0d reconv", e));
            if (tab_type[e*LV_CONV_W+:LV_CONV_W] !== m_type[e]) fail($sformatf("entry %0d type", e));
            if (tab_back[e] !== m_back[e]) fail($sformatf("entry %0d backward", e));
            if (dut.lv_tab_size_q[e] !== m_size[e]) fail($sformatf("entry %0d size", e));
            if (dut.lv_tab_conf_q[e] !== m_conf[e][5:0])
                fail($sformatf("entry %0d confidence %0d, model %0d", e, dut.lv_tab_conf_q[e], m_conf[e]));
            if (conf_ok[e] !== (m_conf[e] >= 32)) fail($sformatf("entry %0d half range", e));
        end
    end
    if (dut.lv_lfsr_q !== m_lfsr) fail("LFSR state");
    if (dut.lv_repl_q !== m_repl[4:0]) fail("replacement pointer");
    if (new_valid !== m_new_valid) fail("new-entry valid");
    if (m_new_valid && new_entry !== m_new_entry[4:0]) fail("new-entry index");
endtask

// =============================================================================
// Stimulus
// =============================================================================

function automatic int pick(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
endfunction

// Index of a pool PC in the model, or a random index
function automatic int entry_of(bit [LV_VA_W-1:0] pc);
    for (int e = 0; e < N; e++) if (m_valid[e] && m_pc[e] == pc[LV_VA_W-1:1]) return e;
    return pick(N);
endfunction

task automatic drive();
    int p0;
    int p1;
    int off0;
    int off1;
    bit [LV_PRED_SM_W-1:0] sm0;
    bit [LV_PRED_SM_W-1:0] sm1;
    bit mispredicting;

    wr_valid = (pick(100) < wr_rate);
    wr_pc = pool[pick(POOL_N)];
    wr_type = 2'(1 + pick(3));
    wr_back = pick(4) == 0;
    wr_target = {$urandom, $urandom} & 64'h0000_00ff_ffff_fffe;
    wr_reconv = {$urandom, $urandom} & 64'h0000_00ff_ffff_fffe;
    wr_size = 2'(pick(4));

    // Slot PCs from the pool so that most slots name a table entry
    p0 = pick(POOL_N);
    p1 = pick(POOL_N);
    off0 = pick(15);
    off1 = off0 + 1 + pick(15 - off0);
    trn_valid = (pick(100) < 70);
    trn_pc = pool[p0] - 2 * off0;
    trn_slot = '0;
    trn_slot[LV_SI_VALID] = 1'b1;
    trn_slot[LV_SI_OFF_LO+:4] = off0[3:0];
    trn_slot[LV_SI_CFI_HI:LV_SI_CFI_LO] = LV_CFI_BR;
    trn_slot[LV_SI_W+LV_SI_VALID] = 1'b1;
    trn_slot[LV_SI_W+LV_SI_OFF_LO+:4] = off1[3:0];
    trn_slot[LV_SI_W+LV_SI_CFI_LO+:3] = LV_CFI_BR;
    trn_cond = 2'(pick(4));
    trn_taken = 2'(pick(4));

    // Entries of a second slot match only when the pool happens to line up
    mispredicting = (pick(100) < 30);
    sm0 = '0;
    sm0[LV_PRED_SM_HIT] = pick(10) != 0;
    sm0[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO] = 5'(entry_of(pool[p0]));
    sm0[LV_PRED_SM_DIR] = mispredicting ? !trn_taken[0] : trn_taken[0];
    sm0[LV_PRED_SM_GUARD] = pick(8) == 0;
    sm1 = '0;
    sm1[LV_PRED_SM_HIT] = pick(10) != 0;
    sm1[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO] = 5'(entry_of(trn_pc + 2 * off1));
    sm1[LV_PRED_SM_DIR] = (pick(100) < 30) ? !trn_taken[1] : trn_taken[1];
    sm1[LV_PRED_SM_GUARD] = 1'b0;
    trn_meta = {sm1, sm0};
    trn_div = pick(4) == 0;

    // Diverged guards, mostly of learned PCs and sometimes of a replaced one
    div_valid = (pick(100) < 3);
    div_pc = pool[pick(POOL_N)][LV_VA_W-1:1];
endtask

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_pred_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("wr_rate=%d", wr_rate)) wr_rate = 8;
    void'($urandom(seed));

    // PCs 16 or more bytes apart, some of them in one block
    for (int i = 0; i < POOL_N; i++) pool[i] = 64'h8000_0000 + 64'(i) * 64'h12;

    errors = 0;
    events = 0;
    decrements = 0;
    replacements = 0;
    avoided = 0;
    div_guards = 0;
    wr_valid = 0;
    trn_valid = 0;
    div_valid = 0;
    div_pc = '0;
    a_div_valid = 0;
    a_div_pc = '0;
    trn_meta = '0;
    trn_div = 0;
    a_trn_div = 0;
    trn_slot = '0;
    trn_cond = '0;
    trn_taken = '0;
    trn_pc = '0;
    wr_pc = '0;
    wr_type = '0;
    wr_back = 0;
    wr_target = '0;
    wr_reconv = '0;
    wr_size = '0;
    a_wr_valid = 0;
    a_trn_valid = 0;
    a_trn_meta = '0;
    a_trn_cond = '0;
    a_wr_pc = '0;
    rst_n = 0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    compare();

    for (int c = 0; c <= run_cycles; c++) begin
        @(negedge clk);
        compare();

        // Kill and involvement follow the inputs of the previous cycle
        #0.5;
        begin
            bit in_place;
            int w;
            bit [LV_PRED_SM_W-1:0] sm0;
            bit [LV_PRED_SM_W-1:0] sm1;
            bit inv0;
            bit inv1;
            bit avoid;
            sm0 = a_trn_meta[0+:LV_PRED_SM_W];
            sm1 = a_trn_meta[LV_PRED_SM_W+:LV_PRED_SM_W];
            inv0 = a_trn_cond[0] && sm0[LV_PRED_SM_GUARD];
            inv1 = a_trn_cond[1] && sm1[LV_PRED_SM_GUARD];
            avoid = (inv0 && sm0[LV_PRED_SM_DIR] != a_trn_taken[0]) ||
                (inv1 && sm1[LV_PRED_SM_DIR] != a_trn_taken[1]);
            w = model_choice(a_wr_pc, m_conf, in_place);
            if (kill !== (a_wr_valid ? (32'd1 << w) : 32'd0)) fail("kill mask");
            if (inv_valid !== (a_trn_valid && (inv0 || inv1))) fail("involvement valid");
            if (flush_avoid !== (a_trn_valid && avoid && !a_trn_div)) fail("flush-avoided pulse");
            if (a_trn_valid && avoid && !a_trn_div) avoided++;
            if (a_trn_valid && avoid && a_trn_div) div_guards++;
            if (inv_valid && inv_entry !== (inv0 ? sm0[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO] :
                sm1[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO])) fail("involvement entry");
        end
        model_step();

        if (c < run_cycles) drive();
        else begin
            wr_valid = 0;
            trn_valid = 0;
            div_valid = 0;
        end
        a_wr_valid = wr_valid; a_wr_pc = wr_pc; a_wr_type = wr_type; a_wr_back = wr_back;
        a_wr_target = wr_target; a_wr_reconv = wr_reconv; a_wr_size = wr_size;
        a_trn_valid = trn_valid; a_trn_pc = trn_pc; a_trn_slot = trn_slot; a_trn_cond = trn_cond;
        a_trn_taken = trn_taken; a_trn_meta = trn_meta; a_trn_div = trn_div;
        a_div_valid = div_valid; a_div_pc = div_pc;
    end
    @(negedge clk);
    compare();

    $display("INFO %s: %0d training events, %0d decrements, %0d replacements, %0d clears, %0d avoided flushes, %0d diverged guards",
             test_name, events, decrements, replacements, clears, avoided, div_guards);
    if (events == 0 || decrements == 0 || replacements == 0 || clears == 0 || avoided == 0 || div_guards == 0)
        fail("stimulus reached no training event, decrement, replacement, clear, avoided flush or diverged guard");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

endmodule
