// =============================================================================
// tb_conv.sv : convergence learner unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_ctl.vh"
`include "lv_pred.vh"

localparam N = LV_DISP_N;

// Stages of the reference model, numbered as the observation point
localparam ST_IDLE = 0;
localparam ST_INIT = 1;
localparam ST_NT1  = 2;
localparam ST_T2   = 3;
localparam ST_T3   = 4;
localparam ST_NT3  = 5;
localparam ST_BK   = 6;

// Stream shapes
localparam SH_TYPE1 = 0;
localparam SH_TYPE2 = 1;
localparam SH_TYPE3 = 2;
localparam SH_BACK  = 3;
localparam SH_NONE  = 4;
localparam SH_STALE = 5;

localparam LIFE_MAX = 16384;

// =============================================================================
// Design under test
// =============================================================================

logic clk = 1'b0;
logic rst_n;

always #5 clk = ~clk;

logic            lv_flush_all;
logic [5:0]      lv_ctl_learn_win;
logic            lv_crit_cand_valid;
logic [63:0]     lv_crit_cand_pc;
wire             lv_conv_cand_ready;
logic [N-1:0]    lv_de_valid;
logic            lv_de_ready;
logic [N*64-1:0] lv_de_pc;
logic [N-1:0]    lv_de_rvc;
logic [N*32-1:0] lv_de_imm;
logic [N*4-1:0]  lv_de_fu;
logic [N*6-1:0]  lv_de_op;
logic [N*3-1:0]  lv_de_cfi;
logic [N-1:0]    lv_de_pred_taken;
logic [N*64-1:0] lv_de_pred_target;
logic [N*2-1:0]  lv_de_role;
wire             lv_conv_done_valid;
wire  [63:0]     lv_conv_done_pc;
wire             lv_conv_done_ok;
wire             lv_conv_wr_valid;
wire  [63:0]     lv_conv_wr_pc;
wire  [1:0]      lv_conv_wr_type;
wire             lv_conv_wr_backward;
wire  [63:0]     lv_conv_wr_target;
wire  [63:0]     lv_conv_wr_reconv;
wire  [1:0]      lv_conv_wr_size;

lv_conv u_conv (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_all       (lv_flush_all),
    .lv_ctl_learn_win   (lv_ctl_learn_win),
    .lv_crit_cand_valid (lv_crit_cand_valid),
    .lv_crit_cand_pc    (lv_crit_cand_pc),
    .lv_conv_cand_ready (lv_conv_cand_ready),
    .lv_de_valid        (lv_de_valid),
    .lv_de_ready        (lv_de_ready),
    .lv_de_pc           (lv_de_pc),
    .lv_de_rvc          (lv_de_rvc),
    .lv_de_imm          (lv_de_imm),
    .lv_de_fu           (lv_de_fu),
    .lv_de_op           (lv_de_op),
    .lv_de_cfi          (lv_de_cfi),
    .lv_de_pred_taken   (lv_de_pred_taken),
    .lv_de_pred_target  (lv_de_pred_target),
    .lv_de_role         (lv_de_role),
    .lv_conv_done_valid (lv_conv_done_valid),
    .lv_conv_done_pc    (lv_conv_done_pc),
    .lv_conv_done_ok    (lv_conv_done_ok),
    .lv_conv_wr_valid   (lv_conv_wr_valid),
    .lv_conv_wr_pc      (lv_conv_wr_pc),
    .lv_conv_wr_type    (lv_conv_wr_type),
    .lv_conv_wr_backward(lv_conv_wr_backward),
    .lv_conv_wr_target  (lv_conv_wr_target),
    .lv_conv_wr_reconv  (lv_conv_wr_reconv),
    .lv_conv_wr_size    (lv_conv_wr_size)
);

// =============================================================================
// Records
// =============================================================================

typedef struct {
    logic [63:0] pc;
    bit          rvc;
    logic [31:0] imm;
    logic [3:0]  fu;
    logic [5:0]  op;
    logic [2:0]  cfi;
    bit          taken;
    logic [63:0] target;
    logic [1:0]  role;
} uop_t;

typedef struct {
    int   n;
    uop_t u[N];
} grp_t;

typedef struct {
    bit          done;
    bit          ok;
    logic [63:0] pc;
    logic [1:0]  typ;
    bit          back;
    logic [63:0] target;
    logic [63:0] reconv;
    logic [1:0]  size;
} res_t;

uop_t stream[$];

string test_name;
string mode;
int    seed;
int    run_cycles;
int    cycle;
int    errors;
int    flush_pm;
int    bad_pm;

// Program of the current candidate
logic [63:0] cand;
int          shape;
int          n1;
int          n2;
int          win;

// Reference model
int          m_stage;
bit          m_watch;
int          m_pos;
logic [63:0] m_cand;
logic [63:0] m_target;
bit          m_len4;
logic [63:0] m_reconv;
int          m_part;
int          m_win;
int          m_life;
bit          m_have;
grp_t        m_grp;
res_t        m_exp;

int cov_ok [5];
int cov_reject;
int cov_abandon;
int cov_flush;
int cov_size [4];
int cov_stale;

// =============================================================================
// Helpers
// =============================================================================

function automatic int urand(input int n);
    return (n <= 1) ? 0 : int'($urandom % n);
endfunction

function automatic bit chance(input int pm);
    return urand(1000) < pm;
endfunction

task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) begin
        $display("FAIL %s: %s", test_name, what);
        $finish;
    end
endtask

function automatic uop_t op_at(input logic [63:0] pc);
    uop_t u;
    u.pc = pc;
    u.rvc = 1'b0;
    u.imm = 32'd1;
    u.fu = LV_FU_ALU;
    u.op = LV_OP_ADD;
    u.cfi = LV_CFI_NONE;
    u.taken = 1'b0;
    u.target = 64'd0;
    u.role = LV_ROLE_NONE;
    return u;
endfunction

function automatic uop_t br_at(input logic [63:0] pc, input logic [63:0] tgt, input bit taken);
    uop_t u = op_at(pc);
    u.fu = LV_FU_BRU;
    u.op = LV_OP_BEQ;
    u.cfi = LV_CFI_BR;
    u.imm = 32'(tgt - pc);
    u.taken = taken;
    u.target = taken ? tgt : 64'd0;
    return u;
endfunction

function automatic uop_t jal_at(input logic [63:0] pc, input logic [63:0] tgt);
    uop_t u = op_at(pc);
    u.fu = LV_FU_BRU;
    u.op = LV_OP_JAL;
    u.cfi = LV_CFI_JAL;
    u.imm = 32'(tgt - pc);
    u.taken = 1'b1;
    u.target = tgt;
    return u;
endfunction

// An instruction that rejects a candidate when it lies in a watched body
function automatic uop_t bad_at(input logic [63:0] pc);
    uop_t u = op_at(pc);
    case (urand(7))
        0: begin
            u.fu = LV_FU_BRU;
            u.cfi = LV_CFI_CALL;
            u.taken = 1'b1;
            u.target = pc + 64'd4;
        end
        1: u.fu = LV_FU_CSR;
        2: u.fu = LV_FU_AMO;
        3: begin
            u.fu = LV_FU_SYS;
            u.op = 6'(urand(8));
            if (u.op == LV_OP_WFI) u.op = LV_OP_FENCE;
        end
        4: u.role = LV_ROLE_GUARD;
        5: begin
            u.fu = LV_FU_BRU;
            u.cfi = LV_CFI_JALR;
            u.taken = 1'b1;
            u.target = pc + 64'd4;
        end
        default: begin
            u.fu = LV_FU_BRU;
            u.cfi = LV_CFI_RET;
            u.taken = 1'b1;
            u.target = pc + 64'd4;
        end
    endcase
    return u;
endfunction

// n plain instructions from pc, one of them possibly rejecting
task automatic run_body(inout logic [63:0] pc, input int n, input bit poison);
    int bad = poison ? urand(n) : -1;
    for (int k = 0; k < n; k++) begin
        uop_t u = (k == bad) ? bad_at(pc) : op_at(pc);
        if (u.taken) u.target = pc + 64'd4;
        stream.push_back(u);
        pc += 64'd4;
    end
endtask

// =============================================================================
// Stream generator
// =============================================================================

task automatic new_program();
    shape = (mode == "stale" && chance(500)) ? SH_STALE : urand(5);
    n1 = urand(12);
    n2 = urand(12);
    if (chance(100)) n1 = 30 + urand(10);
    cand = 64'h4000_0000 + 64'(urand(1 << 16)) * 64'd4 + 64'h1_0000;
endtask

// One instance of the candidate and the code after it
task automatic gen_instance();
    bit          dir = chance(500);
    bit          poison = chance(bad_pm);
    logic [63:0] g = cand;
    logic [63:0] f = g + 64'd4;
    logic [63:0] pc;
    logic [63:0] t;
    logic [63:0] r;

    // Filler before the instance
    pc = g - 64'd4 * (1 + urand(4));
    run_body(pc, (g - pc) / 4, 1'b0);
    case (shape)
        SH_TYPE1: begin
            t = f + 64'd4 * n1;
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            if (!dir && n1 > 0 && chance(300)) begin
                // A taken jump straight to the target keeps the shape type 1
                run_body(pc, n1 - 1, poison);
                stream.push_back(jal_at(pc, t));
                pc = t;
            end else if (!dir) begin
                run_body(pc, n1, poison);
            end
        end
        SH_TYPE2: begin
            logic [63:0] pj = f + 64'd4 * n1;
            t = pj + 64'd4;
            r = t + 64'd4 * n2;
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            if (!dir) begin
                run_body(pc, n1, poison);
                stream.push_back(jal_at(pj, r));
                pc = r;
            end else begin
                run_body(pc, n2, poison);
            end
        end
        SH_TYPE3: begin
            logic [63:0] pj;
            r = f + 64'd4 * n1;
            t = r + 64'h800;
            pj = t + 64'd4 * n2;
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            if (dir) begin
                run_body(pc, n2, poison);
                stream.push_back(jal_at(pj, r));
                pc = r;
            end else begin
                run_body(pc, n1, poison);
            end
        end
        SH_BACK: begin
            t = g - 64'd4 * (n1 + 1);
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            if (dir) run_body(pc, n1 + 1, poison);
        end
        SH_STALE: begin
            // The not-taken path jumps past T and records R. A taken path that
            // runs past the window sends the candidate to T3, and one that jumps
            // to R in T3 must confirm nothing.
            logic [63:0] pj = f + 64'd4 * n1;
            t = pj + 64'd4;
            r = t + 64'h400;
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            if (!dir) begin
                run_body(pc, n1, poison);
                stream.push_back(jal_at(pj, r));
                pc = r;
            end else if (chance(500)) begin
                run_body(pc, 40, poison);
            end else begin
                run_body(pc, n2, poison);
                stream.push_back(jal_at(pc, r));
                pc = r;
            end
        end
        default: begin
            t = g + 64'h400;
            stream.push_back(br_at(g, t, dir));
            pc = dir ? t : f;
            run_body(pc, 4 + urand(30), poison);
        end
    endcase
    run_body(pc, (shape == SH_TYPE3) ? 36 + urand(10) : 2 + urand(40), 1'b0);
endtask

// =============================================================================
// Reference model of the learner
// =============================================================================

// (S - 1) / 8 saturated at 3, with an empty body in code 0
function automatic logic [1:0] size_code(input int s);
    int code = (s > 0) ? (s - 1) / 8 : 0;
    return (code > 3) ? 2'd3 : 2'(code);
endfunction

task automatic model_finish(input bit ok, input logic [1:0] typ, input int size, input logic [63:0] reconv);
    m_exp.done = 1'b1;
    m_exp.ok = ok;
    m_exp.pc = m_cand;
    m_exp.typ = typ;
    m_exp.back = (m_stage == ST_BK);
    m_exp.target = m_target;
    m_exp.reconv = reconv;
    m_exp.size = size_code(size);
    if (ok) cov_size[m_exp.size]++;
    m_stage = ST_IDLE;
    m_watch = 1'b0;
endtask

task automatic model_group(input grp_t g);
    bit stop = (m_stage == ST_IDLE);
    bit held = !stop;
    for (int s = 0; s < g.n && !stop; s++) begin
        uop_t u = g.u[s];
        bit   want = (m_stage == ST_T2) || (m_stage == ST_T3) || (m_stage == ST_BK);
        m_life++;
        if (!m_watch) begin
            if (u.pc == m_cand) begin
                if (u.cfi != LV_CFI_BR) begin
                    model_finish(1'b0, 2'd0, 0, 64'd0);
                    cov_reject++;
                    stop = 1'b1;
                end else if (u.role == LV_ROLE_NONE) begin
                    if (m_stage == ST_INIT) begin
                        m_target = u.pc + {{32{u.imm[31]}}, u.imm};
                        m_len4 = !u.rvc;
                        m_stage = (u.imm[31] || u.imm == 0) ? ST_BK : ST_NT1;
                        stop = 1'b1;
                    end else if (u.taken == want) begin
                        m_watch = 1'b1;
                        m_pos = 0;
                    end
                end
            end
        end else begin
            logic [63:0] match = (m_stage == ST_NT1) ? m_target : (m_stage == ST_BK) ? m_cand : m_reconv;
            bit bad = (u.cfi == LV_CFI_CALL) || (u.cfi == LV_CFI_ICALL) || (u.cfi == LV_CFI_RET) ||
                      (u.fu == LV_FU_CSR) || (u.fu == LV_FU_AMO) ||
                      ((u.fu == LV_FU_SYS) && (u.op != LV_OP_WFI)) || (u.role == LV_ROLE_GUARD);
            bit jkind = (u.cfi == LV_CFI_BR) || (u.cfi == LV_CFI_JAL);
            m_pos++;
            // T3 has no stage PC, so a recorded R left from T2 confirms nothing there
            if (m_stage == ST_T3 && u.pc == m_reconv) cov_stale++;
            if (m_stage != ST_T3 && u.pc == match) begin
                case (m_stage)
                    ST_NT1: model_finish(1'b1, LV_CONV_TYPE1, m_pos - 1, m_target);
                    ST_BK:  model_finish(1'b1, LV_CONV_TYPE1, m_pos, m_cand + (m_len4 ? 64'd4 : 64'd2));
                    ST_T2:  model_finish(1'b1, LV_CONV_TYPE2, m_part + m_pos - 1, m_reconv);
                    default: model_finish(1'b1, LV_CONV_TYPE3, m_part + m_pos - 1, m_reconv);
                endcase
                stop = 1'b1;
            end else if (bad || u.pc == m_cand || (u.taken && u.cfi == LV_CFI_JALR)) begin
                model_finish(1'b0, 2'd0, 0, 64'd0);
                cov_reject++;
                stop = 1'b1;
            end else if (m_stage == ST_NT1 && u.taken && jkind && u.target > m_target) begin
                m_reconv = u.target;
                m_part = m_pos;
                m_stage = ST_T2;
                m_watch = 1'b0;
                stop = 1'b1;
            end else if (m_stage == ST_T3 && u.taken && jkind && u.target > m_cand && u.target < m_target) begin
                m_reconv = u.target;
                m_part = m_pos;
                m_stage = ST_NT3;
                m_watch = 1'b0;
                stop = 1'b1;
            end else if (m_pos == m_win) begin
                m_watch = 1'b0;
                stop = 1'b1;
                if (m_stage == ST_NT1 || m_stage == ST_T2) m_stage = ST_T3;
                else begin
                    model_finish(1'b0, 2'd0, 0, 64'd0);
                    cov_reject++;
                end
            end
        end
    end
    if (held && m_stage != ST_IDLE && m_life >= LIFE_MAX) begin
        model_finish(1'b0, 2'd0, 0, 64'd0);
        cov_reject++;
    end
endtask

// =============================================================================
// Cycle
// =============================================================================

task automatic step();
    bit   take;
    bit   accepted = lv_crit_cand_valid && lv_conv_cand_ready;

    // Results of the group processed in the previous cycle
    if (lv_conv_done_valid !== m_exp.done) fail($sformatf("done %0b, model %0b", lv_conv_done_valid, m_exp.done));
    if (m_exp.done) begin
        if (lv_conv_done_ok !== m_exp.ok || lv_conv_done_pc !== m_exp.pc)
            fail($sformatf("done ok %0b pc %h, model %0b %h", lv_conv_done_ok, lv_conv_done_pc, m_exp.ok, m_exp.pc));
        if (lv_conv_wr_valid !== m_exp.ok) fail("write valid differs from the model");
        if (m_exp.ok && (lv_conv_wr_pc !== m_exp.pc || lv_conv_wr_type !== m_exp.typ ||
                         lv_conv_wr_backward !== m_exp.back || lv_conv_wr_target !== m_exp.target ||
                         lv_conv_wr_reconv !== m_exp.reconv || lv_conv_wr_size !== m_exp.size)) begin
            fail($sformatf("write type %0d back %0b target %h reconv %h size %0d, model %0d %0b %h %h %0d",
                           lv_conv_wr_type, lv_conv_wr_backward, lv_conv_wr_target, lv_conv_wr_reconv,
                           lv_conv_wr_size, m_exp.typ, m_exp.back, m_exp.target, m_exp.reconv, m_exp.size));
        end
        if (m_exp.ok) cov_ok[m_exp.back ? 3 : m_exp.typ - 1]++;
    end else if (lv_conv_wr_valid !== 1'b0) begin
        fail("write without a confirmation");
    end
    m_exp.done = 1'b0;
    if (lv_conv_cand_ready !== (m_stage == ST_IDLE)) fail("candidate ready differs from the model");
    if (u_conv.lv_stage_q !== 3'(m_stage)) fail($sformatf("stage %0d, model %0d", u_conv.lv_stage_q, m_stage));

    // Registered group, then the group of this cycle
    if (lv_crit_cand_valid && m_stage == ST_IDLE) begin
        m_stage = ST_INIT;
        m_watch = 1'b0;
        m_cand = lv_crit_cand_pc;
        m_win = (lv_ctl_learn_win < 8) ? 8 : (lv_ctl_learn_win > 32) ? 32 : lv_ctl_learn_win;
        m_life = 0;
    end else if (lv_flush_all) begin
        if (m_watch) cov_abandon++;
        m_watch = 1'b0;
    end else if (m_have) begin
        model_group(m_grp);
    end
    take = lv_de_ready && !lv_flush_all && (lv_de_valid != 0);
    m_have = take;
    if (take) begin
        m_grp.n = 0;
        for (int s = 0; s < N; s++) begin
            if (lv_de_valid[s]) begin
                m_grp.u[s] = stream.pop_front();
                m_grp.n++;
            end
        end
    end

    // Next inputs
    if (lv_flush_all) cov_flush++;
    lv_flush_all <= chance(flush_pm);
    lv_de_ready <= chance(850);
    if (accepted) begin
        lv_crit_cand_valid <= 1'b0;
    end else if (!lv_crit_cand_valid && lv_conv_cand_ready && chance(20)) begin
        new_program();
        lv_crit_cand_valid <= 1'b1;
        lv_crit_cand_pc <= cand;
        lv_ctl_learn_win <= chance(50) ? 6'(urand(64)) : 6'(win);
    end
    while (stream.size() < 3 * N) gen_instance();

    // The group on offer is the head of the stream, kept until it is taken
    if (take || lv_de_valid == 0) begin
        int n = 1 + urand(N);
        lv_de_valid <= 6'((1 << n) - 1);
        for (int s = 0; s < N; s++) begin
            uop_t u = (s < n) ? stream[s] : op_at(64'd0);
            lv_de_pc[s*64+:64] <= u.pc;
            lv_de_rvc[s] <= u.rvc;
            lv_de_imm[s*32+:32] <= u.imm;
            lv_de_fu[s*4+:4] <= u.fu;
            lv_de_op[s*6+:6] <= u.op;
            lv_de_cfi[s*3+:3] <= u.cfi;
            lv_de_pred_taken[s] <= u.taken;
            lv_de_pred_target[s*64+:64] <= u.target;
            lv_de_role[s*2+:2] <= u.role;
        end
    end
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_conv";
    if (!$value$plusargs("mode=%s", mode)) mode = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    void'($urandom(seed));

    flush_pm = 10;
    bad_pm = 80;
    win = 32;
    case (mode)
        "flush": flush_pm = 80;
        "win": win = 8 + urand(25);
        default: ;
    endcase

    lv_flush_all = 1'b0;
    lv_ctl_learn_win = 6'(win);
    lv_crit_cand_valid = 1'b0;
    lv_crit_cand_pc = '0;
    lv_de_valid = '0;
    lv_de_ready = 1'b0;
    lv_de_pc = '0;
    lv_de_rvc = '0;
    lv_de_imm = '0;
    lv_de_fu = '0;
    lv_de_op = '0;
    lv_de_cfi = '0;
    lv_de_pred_taken = '0;
    lv_de_pred_target = '0;
    lv_de_role = '0;
    m_stage = ST_IDLE;
    m_watch = 1'b0;
    m_have = 1'b0;
    m_exp.done = 1'b0;
    new_program();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (cycle = 0; cycle < run_cycles; cycle++) begin
        @(posedge clk);
        step();
    end

    $display("confirmed type 1 %0d type 2 %0d type 3 %0d backward %0d, rejected %0d, abandoned %0d, flushes %0d",
             cov_ok[0], cov_ok[1], cov_ok[2], cov_ok[3], cov_reject, cov_abandon, cov_flush);
    if (cov_ok[0] < 5 || cov_ok[1] < 5 || cov_ok[2] < 5 || cov_ok[3] < 5) fail("a convergence type was never confirmed");
    if (cov_reject < 20) fail("too few rejections");
    $display("T3 watches that reached a recorded reconvergence PC %0d", cov_stale);
    if (mode == "stale" && cov_stale < 5) fail("too few T3 watches reached a recorded reconvergence PC");
    if (cov_abandon < 5) fail("too few abandoned watches");
    $display("confirmed size codes 0 %0d, 1 %0d, 2 %0d, 3 %0d", cov_size[0], cov_size[1], cov_size[2],
             cov_size[3]);
    if (cov_size[0] == 0 || cov_size[1] == 0 || cov_size[2] == 0 || (win == 32 && cov_size[3] == 0))
        fail("a body-size code was never written");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

endmodule
