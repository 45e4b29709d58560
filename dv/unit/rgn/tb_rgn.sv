// =============================================================================
// tb_rgn.sv : region marking unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_ctl.vh"
`include "lv_pred.vh"

// =============================================================================
// Settings
// =============================================================================

localparam N          = LV_DISP_N;
localparam GEN_DEPTH  = 24;
localparam DRAIN_MAX  = 20000;
localparam STUCK_MAX  = 3000;
localparam HEAD_IDLE_MAX = 8;

// Instruction classes of the generator
localparam C_OP   = 0;
localparam C_BR   = 1;
localparam C_JAL  = 2;
localparam C_CALL = 3;
localparam C_JALR = 4;

// Region shapes and injected faults
localparam S_TYPE1 = 0;
localparam S_TYPE2 = 1;
localparam S_TYPE3 = 2;
localparam S_BACK  = 3;

localparam J_NONE      = 0;
localparam J_DESC_TGT  = 1;
localparam J_DESC_RCV  = 2;
localparam J_DESC_TYPE = 3;
localparam J_GUARD_DIR = 4;
localparam J_JMP_CFI   = 5;
localparam J_JMP_TGT   = 6;
localparam J_JMP_PTGT  = 7;
localparam J_JMP_FLAG  = 8;
localparam J_JMP_EXTRA = 9;
localparam J_FAULT     = 10;
localparam J_LONG      = 11;
localparam J_BRANCHES  = 12;
localparam J_NESTED    = 13;
localparam J_FETCH     = 14;
localparam J_NOT_BR    = 15;
localparam J_NO_REACH  = 16;
localparam J_COUNT     = 17;

// =============================================================================
// Design under test
// =============================================================================

logic clk = 1'b0;
logic rst_n;

always #5 clk = ~clk;

logic                       lv_flush_all;
logic                       lv_flush_be;
logic                       lv_flush_ckpt_valid;
logic [3:0]                 lv_flush_ckpt;
logic [N-1:0]               lv_ib_valid;
wire                        lv_ib_ready;
logic [N*64-1:0]            lv_ib_pc;
logic [N*32-1:0]            lv_ib_insn;
logic [N-1:0]               lv_ib_rvc;
logic [N*6-1:0]             lv_ib_ftq_idx;
logic [N-1:0]               lv_ib_blk_end;
logic [N-1:0]               lv_ib_pred_taken;
logic [N*64-1:0]            lv_ib_pred_target;
logic [N*2-1:0]             lv_ib_br_slot;
logic [N*2-1:0]             lv_ib_flt;
logic [N*64-1:0]            lv_ib_tval;
logic [1:0]                 lv_res_valid;
logic [7:0]                 lv_res_ckpt;
logic [5:0]                 lv_ctl_body_max;
logic [N-1:0]               lv_ib_rgn_valid;
logic [N*5-1:0]             lv_ib_rgn_entry;
logic [N-1:0]               lv_ib_rgn_guard;
logic [N-1:0]               lv_ib_rgn_jumper;
logic [4:0]                 lv_pred_rd_entry_ib;
wire  [1:0]                 lv_pred_rd_type_ib;
wire                        lv_pred_rd_back_ib;
wire  [63:0]                lv_pred_rd_target_ib;
wire  [63:0]                lv_pred_rd_reconv_ib;
logic                       lv_dis_valid;
logic                       lv_dis_ready;
logic [N-1:0]               lv_dis_slot_valid;
logic [N*2-1:0]             lv_dis_role;
logic [N*4-1:0]             lv_dis_gtag;
logic [N-1:0]               lv_ret_valid;
logic [N*2-1:0]             lv_ret_role;
wire                        lv_rgn_valid;
logic                       lv_rgn_ready;
wire  [3:0]                 lv_rgn_gtag;
wire                        lv_rgn_diverged;
wire                        lv_evt_stall_gtag;
wire                        lv_evt_rgn_open;
wire  [N-1:0]               lv_de_valid;
logic                       lv_de_ready;
wire  [N*64-1:0]            lv_de_pc;
wire  [N*3-1:0]             lv_de_cfi;
wire  [N-1:0]               lv_de_ckpt_valid;
wire  [3:0]                 lv_de_ckpt;
wire  [N*2-1:0]             lv_de_role;
wire  [N*4-1:0]             lv_de_gtag;
wire  [N-1:0]               lv_de_path;

// Descriptor table read by the design
logic [1:0]  tab_type   [32];
logic        tab_back   [32];
logic [63:0] tab_target [32];
logic [63:0] tab_reconv [32];

// Read entry as the aligner gives it, that of the lowest slot holding a
// conditional branch with its guard flag
always_comb begin
    lv_pred_rd_entry_ib = '0;
    for (int s = N - 1; s >= 0; s--) begin
        if (lv_ib_insn[s*32 +: 7] == 7'b1100011 && lv_ib_insn[s*32+13 +: 2] != 2'b01 &&
            lv_ib_flt[s*2 +: 2] == 2'd0 && lv_ib_rgn_guard[s])
            lv_pred_rd_entry_ib = lv_ib_rgn_entry[s*5 +: 5];
    end
end

assign lv_pred_rd_type_ib   = tab_type[lv_pred_rd_entry_ib];
assign lv_pred_rd_back_ib   = tab_back[lv_pred_rd_entry_ib];
assign lv_pred_rd_target_ib = tab_target[lv_pred_rd_entry_ib];
assign lv_pred_rd_reconv_ib = tab_reconv[lv_pred_rd_entry_ib];

lv_dec u_dec (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lv_flush_all        (lv_flush_all),
    .lv_flush_be         (lv_flush_be),
    .lv_flush_ckpt_valid (lv_flush_ckpt_valid),
    .lv_flush_ckpt       (lv_flush_ckpt),
    .lv_ib_valid         (lv_ib_valid),
    .lv_ib_ready         (lv_ib_ready),
    .lv_ib_pc            (lv_ib_pc),
    .lv_ib_insn          (lv_ib_insn),
    .lv_ib_rvc           (lv_ib_rvc),
    .lv_ib_ftq_idx       (lv_ib_ftq_idx),
    .lv_ib_blk_end       (lv_ib_blk_end),
    .lv_ib_pred_taken    (lv_ib_pred_taken),
    .lv_ib_pred_target   (lv_ib_pred_target),
    .lv_ib_br_slot       (lv_ib_br_slot),
    .lv_ib_flt           (lv_ib_flt),
    .lv_ib_tval          (lv_ib_tval),
    .lv_res_valid        (lv_res_valid),
    .lv_res_ckpt         (lv_res_ckpt),
    .lv_ctl_body_max     (lv_ctl_body_max),
    .lv_ib_rgn_valid     (lv_ib_rgn_valid),
    .lv_ib_rgn_entry     (lv_ib_rgn_entry),
    .lv_ib_rgn_guard     (lv_ib_rgn_guard),
    .lv_ib_rgn_jumper    (lv_ib_rgn_jumper),
    .lv_pred_rd_entry_ib (lv_pred_rd_entry_ib),
    .lv_pred_rd_type_ib  (lv_pred_rd_type_ib),
    .lv_pred_rd_back_ib  (lv_pred_rd_back_ib),
    .lv_pred_rd_target_ib(lv_pred_rd_target_ib),
    .lv_pred_rd_reconv_ib(lv_pred_rd_reconv_ib),
    .lv_dis_valid        (lv_dis_valid),
    .lv_dis_ready        (lv_dis_ready),
    .lv_dis_slot_valid   (lv_dis_slot_valid),
    .lv_dis_role         (lv_dis_role),
    .lv_dis_gtag         (lv_dis_gtag),
    .lv_ret_valid        (lv_ret_valid),
    .lv_ret_role         (lv_ret_role),
    .lv_rgn_valid        (lv_rgn_valid),
    .lv_rgn_ready        (lv_rgn_ready),
    .lv_rgn_gtag         (lv_rgn_gtag),
    .lv_rgn_diverged     (lv_rgn_diverged),
    .lv_evt_stall_ckpt   (),
    .lv_evt_stall_gtag   (lv_evt_stall_gtag),
    .lv_evt_rgn_open     (lv_evt_rgn_open),
    .lv_de_valid         (lv_de_valid),
    .lv_de_ready         (lv_de_ready),
    .lv_de_pc            (lv_de_pc),
    .lv_de_insn          (),
    .lv_de_rvc           (),
    .lv_de_ftq_idx       (),
    .lv_de_blk_end       (),
    .lv_de_pred_taken    (),
    .lv_de_pred_target   (),
    .lv_de_br_slot       (),
    .lv_de_fu            (),
    .lv_de_op            (),
    .lv_de_imm           (),
    .lv_de_use_imm       (),
    .lv_de_src1_valid    (),
    .lv_de_src1_class    (),
    .lv_de_src1_lreg     (),
    .lv_de_src2_valid    (),
    .lv_de_src2_class    (),
    .lv_de_src2_lreg     (),
    .lv_de_src3_valid    (),
    .lv_de_src3_class    (),
    .lv_de_src3_lreg     (),
    .lv_de_dst_valid     (),
    .lv_de_dst_class     (),
    .lv_de_dst_lreg      (),
    .lv_de_cfi           (lv_de_cfi),
    .lv_de_ckpt_valid    (lv_de_ckpt_valid),
    .lv_de_ckpt          (lv_de_ckpt),
    .lv_de_flt           (),
    .lv_de_tval          (),
    .lv_de_role          (lv_de_role),
    .lv_de_gtag          (lv_de_gtag),
    .lv_de_path          (lv_de_path)
);

// =============================================================================
// Records
// =============================================================================

typedef struct {
    logic [63:0] pc;
    logic [31:0] insn;
    bit          rvc;
    int          cls;
    logic [63:0] tgt;
    bit          ptaken;
    logic [63:0] ptgt;
    logic [1:0]  flt;
    bit          rv;
    int          re;
    bit          rg;
    bit          rj;
    logic [1:0]  dtype;
    bit          dback;
    logic [63:0] dtarget;
    logic [63:0] dreconv;
} ins_t;

typedef struct {
    int   n;
    ins_t ins[N];
} grp_t;

typedef struct {
    int  tag;
    bit  ended;
    bit  div;
    bit  gdisp;
    int  gdisp_cycle;
    bit  sent;
    bit  dead;
    bit  resolved;
    bit  dir;
} rgn_t;

typedef struct {
    int  role;
    int  tag;
    bit  path;
    int  rgn;
    bit  ckv;
    int  ck;
    bit  resolved;
    int  res_cycle;
} uop_t;

typedef struct {
    int   n;
    uop_t u[N];
    int   ready_cycle;
} dgrp_t;

ins_t  gen_q[$];
grp_t  ib_grp;
bit    ib_offered;
grp_t  de_q[$];
dgrp_t ren_q[$];
uop_t  rob[$];
rgn_t  rgns[$];

// =============================================================================
// Test state
// =============================================================================

string test_name;
string mode;
int    seed;
int    run_cycles;
int    cycle;
int    errors;
bit    draining;
bit    trace;

int    inj_pm;
int    region_pm;
int    mispredict_pm;
int    bred_pm;
int    rgn_ready_pm;
int    rgn_stall_pm;
int    de_ready_pm;
int    dis_ready_pm;
int    ret_pm;
int    res_pm;
int    reset_pm;
int    body_br_pm;
int    plain_br_pm;
int    rgn_stall_left;

logic [63:0] cur_pc;
int          next_entry;
int          body_max;

// Model of the open region
bit          m_open;
int          m_rgn;
int          m_tag;
bit          m_phase;
int          m_count;
int          m_br;
bit          m_div;
bit          m_first;
bit          m_type23;
int          m_limit;
logic [63:0] m_reconv;
logic [63:0] m_other;
int          m_entry;
bit          m_alloc;

// Diverged region whose guard holds decode until it resolves or is flushed
bit          m_shadow;
int          m_shadow_rgn;

// Model of the pool
int          m_tail;
int          m_ck_tail [16];
int          alive [16];
int          ck_owner_rgn [16];

// Port history
bit          rgn_valid_last;
int          rgn_tag_last;
bit          rgn_div_last;
bit          flush_last;

// Cover counts
int cov_closed;
int cov_diverged;
int cov_status;
int cov_full;
int cov_two_ends;
int cov_dropped;
int cov_flush;
int cov_bred;
int cov_resets;
int cov_cut;
int cov_shadow;
int cov_shadow_jumper;
int cov_ckpt_guard;
int cov_desc_rewrite;
int cov_inj [J_COUNT];
int stuck;
int idle_head;
int last_head;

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

function automatic logic [31:0] enc_b(input logic [63:0] off);
    return {off[12], off[10:5], 5'd2, 5'd1, 3'b000, off[4:1], off[11], 7'b1100011};
endfunction

function automatic logic [31:0] enc_j(input logic [63:0] off, input logic [4:0] rd);
    return {off[20], off[10:1], off[11], off[19:12], rd, 7'b1101111};
endfunction

function automatic ins_t blank(input logic [63:0] pc);
    ins_t i;
    i.pc      = pc;
    i.insn    = 32'h00108093;
    i.rvc     = 1'b0;
    i.cls     = C_OP;
    i.tgt     = '0;
    i.ptaken  = 1'b0;
    i.ptgt    = '0;
    i.flt     = 2'd0;
    i.rv      = 1'b0;
    i.re      = 0;
    i.rg      = 1'b0;
    i.rj      = 1'b0;
    i.dtype   = 2'd0;
    i.dback   = 1'b0;
    i.dtarget = '0;
    i.dreconv = '0;
    return i;
endfunction

function automatic int ilen(input ins_t i);
    return i.rvc ? 2 : 4;
endfunction

function automatic bit ckpt_need(input ins_t i);
    return (i.flt == 2'd0) && ((i.cls == C_BR) || (i.cls == C_JALR));
endfunction

function automatic ins_t mk_op(input logic [63:0] pc, input bit rvc);
    ins_t i = blank(pc);
    i.rvc = rvc;
    return i;
endfunction

function automatic ins_t mk_br(input logic [63:0] pc, input logic [63:0] tgt, input bit ptaken);
    ins_t i = blank(pc);
    i.cls    = C_BR;
    i.insn   = enc_b(tgt - pc);
    i.tgt    = tgt;
    i.ptaken = ptaken;
    i.ptgt   = ptaken ? tgt : 64'd0;
    return i;
endfunction

function automatic ins_t mk_jal(input logic [63:0] pc, input logic [63:0] tgt, input logic [63:0] ptgt,
                                input bit call);
    ins_t i = blank(pc);
    i.cls    = call ? C_CALL : C_JAL;
    i.insn   = enc_j(tgt - pc, call ? 5'd1 : 5'd0);
    i.tgt    = tgt;
    i.ptaken = 1'b1;
    i.ptgt   = ptgt;
    return i;
endfunction

function automatic ins_t mk_jalr(input logic [63:0] pc, input logic [63:0] ptgt);
    ins_t i = blank(pc);
    i.cls    = C_JALR;
    i.insn   = {12'd0, 5'd6, 3'b000, 5'd0, 7'b1100111};
    i.ptaken = 1'b1;
    i.ptgt   = ptgt;
    return i;
endfunction

// =============================================================================
// Stream generator
// =============================================================================

// Body of n instructions from pc, region-flagged with entry e
task automatic gen_body(input logic [63:0] start, input int n, input int e, input int brs,
                        ref ins_t body[$]);
    logic [63:0] pc = start;
    body.delete();
    for (int k = 0; k < n; k++) begin
        ins_t i;
        if (brs > 0 && chance(400)) begin
            i = mk_br(pc, pc + 64'd8, 1'b0);
            brs--;
        end else if (chance(body_br_pm)) begin
            i = mk_br(pc, pc + 64'd12, 1'b0);
        end else begin
            i = mk_op(pc, chance(250));
        end
        i.rv = 1'b1;
        i.re = e;
        body.push_back(i);
        pc += ilen(i);
    end
    while (brs > 0) begin
        ins_t i = mk_br(pc, pc + 64'd8, 1'b0);
        i.rv = 1'b1;
        i.re = e;
        body.push_back(i);
        pc += 4;
        brs--;
    end
endtask

function automatic logic [63:0] body_end(input logic [63:0] start, input ins_t body[$]);
    logic [63:0] pc = start;
    foreach (body[k]) pc += ilen(body[k]);
    return pc;
endfunction

task automatic gen_plain();
    int n = 1 + urand(6);
    for (int k = 0; k < n; k++) begin
        ins_t i;
        int   pick = urand(100);
        if (pick < 14 && chance(plain_br_pm)) begin
            i = (pick < 12) ? mk_br(cur_pc, cur_pc + 64'd16, 1'b0) : mk_jalr(cur_pc, cur_pc + 64'h100);
        end else if (pick < 14) begin
            i = mk_op(cur_pc, 1'b0);
        end else if (pick < 18) begin
            i = mk_jal(cur_pc, cur_pc + 64'd64, cur_pc + 64'd64, chance(300));
        end else if (pick < 20 && !draining) begin
            i = mk_op(cur_pc, 1'b0);
            i.rj = 1'b1;
        end else begin
            i = mk_op(cur_pc, chance(250));
        end
        gen_q.push_back(i);
        cur_pc = i.ptaken ? i.ptgt : cur_pc + ilen(i);
    end
endtask

task automatic gen_region();
    int          e = next_entry % 32;
    int          shape = urand(4);
    int          inj = J_NONE;
    int          n1 = urand(7);
    int          n2 = urand(7);
    int          brs = 0;
    logic [63:0] g = cur_pc;
    logic [63:0] f = cur_pc + 64'd4;
    logic [63:0] t;
    logic [63:0] r;
    logic [63:0] pj;
    logic [1:0]  dtype;
    bit          dback = 1'b0;
    ins_t        body1[$];
    ins_t        body2[$];
    ins_t        guard;
    ins_t        jump;
    ins_t        seq[$];
    int          jpos;

    next_entry++;
    if (chance(inj_pm)) inj = 1 + urand(J_COUNT - 1);
    if (inj == J_LONG) n1 = 30 + urand(16);
    if (inj == J_BRANCHES) brs = LV_RGN_BR_MAX + 1 + urand(3);
    if (n1 == 0 && (inj == J_FAULT || inj == J_FETCH || inj == J_JMP_EXTRA || inj == J_NESTED)) n1 = 2;
    cov_inj[inj]++;

    case (shape)
        S_TYPE1: begin
            gen_body(f, n1, e, brs, body1);
            t = body_end(f, body1);
            r = t;
            dtype = LV_CONV_TYPE1;
            guard = mk_br(g, t, 1'b0);
            seq = body1;
        end
        S_TYPE2: begin
            gen_body(f, n1, e, brs, body1);
            pj = body_end(f, body1);
            t = pj + 64'd4;
            gen_body(t, n2, e, 0, body2);
            r = body_end(t, body2);
            dtype = LV_CONV_TYPE2;
            guard = mk_br(g, t, 1'b0);
            jump = mk_jal(pj, r, t, 1'b0);
            seq = body1;
            seq.push_back(jump);
            jpos = seq.size() - 1;
            foreach (body2[k]) seq.push_back(body2[k]);
        end
        S_TYPE3: begin
            gen_body(f, n1, e, brs, body1);
            r = body_end(f, body1);
            t = r + 64'd4 * (1 + urand(4));
            gen_body(t, n2, e, 0, body2);
            pj = body_end(t, body2);
            dtype = LV_CONV_TYPE3;
            guard = mk_br(g, t, 1'b1);
            jump = mk_jal(pj, r, f, 1'b0);
            seq = body2;
            seq.push_back(jump);
            jpos = seq.size() - 1;
            foreach (body1[k]) seq.push_back(body1[k]);
        end
        default: begin
            ins_t again;
            if (n1 == 0) n1 = 1;
            // Body sits below the guard and ends at the next instance of it
            t = g - 64'd4 * n1;
            gen_body(t, n1, e, brs, body1);
            g = body_end(t, body1);
            r = g + 64'd4;
            dtype = LV_CONV_TYPE1;
            dback = 1'b1;
            guard = mk_br(g, t, 1'b1);
            again = mk_br(g, t, 1'b0);
            again.rv = 1'b1;
            again.re = e;
            seq = body1;
            seq.push_back(again);
        end
    endcase
    if (shape == S_TYPE2 || shape == S_TYPE3) begin
        seq[jpos].rv = 1'b1;
        seq[jpos].re = e;
        seq[jpos].rj = 1'b1;
    end

    // Descriptor as learned
    tab_type[e]   <= dtype;
    tab_back[e]   <= dback;
    tab_target[e] <= t;
    tab_reconv[e] <= r;
    guard.rg = 1'b1;
    guard.rv = 1'b1;
    guard.re = e;
    guard.dtype = dtype;
    guard.dback = dback;
    guard.dtarget = t;
    guard.dreconv = r;

    // Injected faults
    case (inj)
        J_DESC_TGT:  guard.dtarget = t + 64'd4;
        J_DESC_RCV:  guard.dreconv = r + 64'd4;
        J_DESC_TYPE: begin
            guard.dtype = 2'(urand(4));
            guard.dback = chance(300);
        end
        J_GUARD_DIR: begin
            guard.ptaken = !guard.ptaken;
            guard.ptgt = guard.ptaken ? t : 64'd0;
        end
        J_JMP_CFI: if (shape == S_TYPE2 || shape == S_TYPE3) begin
            ins_t k = seq[jpos];
            seq[jpos] = chance(500) ? mk_jalr(k.pc, k.ptgt) : mk_jal(k.pc, k.tgt, k.ptgt, 1'b1);
            seq[jpos].rv = 1'b1;
            seq[jpos].re = e;
            seq[jpos].rj = 1'b1;
        end
        J_JMP_TGT: if (shape == S_TYPE2 || shape == S_TYPE3) begin
            seq[jpos].tgt = seq[jpos].tgt + 64'd4;
            seq[jpos].insn = enc_j(seq[jpos].tgt - seq[jpos].pc, 5'd0);
        end
        J_JMP_PTGT: if (shape == S_TYPE2 || shape == S_TYPE3) seq[jpos].ptgt = seq[jpos].ptgt + 64'd8;
        J_JMP_FLAG:  if (shape == S_TYPE2 || shape == S_TYPE3) seq[jpos].rj = 1'b0;
        J_JMP_EXTRA: seq[urand(seq.size())].rj = 1'b1;
        J_FAULT:     seq[urand(seq.size())].flt = 2'(1 + urand(2));
        J_FETCH: begin
            int k = urand(seq.size());
            if (chance(500)) seq[k].rv = 1'b0;
            else seq[k].re = (e + 1) % 32;
        end
        J_NESTED: begin
            int k = urand(seq.size());
            int e2 = next_entry % 32;
            ins_t inner = mk_br(seq[k].pc, seq[k].pc + 64'd8, 1'b0);
            next_entry++;
            inner.rv = 1'b1;
            inner.re = e2;
            inner.rg = 1'b1;
            inner.dtype = LV_CONV_TYPE1;
            inner.dtarget = inner.tgt;
            inner.dreconv = inner.tgt;
            tab_type[e2]   <= LV_CONV_TYPE1;
            tab_back[e2]   <= 1'b0;
            tab_target[e2] <= inner.tgt;
            tab_reconv[e2] <= inner.tgt;
            seq[k] = inner;
        end
        J_NOT_BR: begin
            ins_t op = mk_op(g, 1'b0);
            op.rv = 1'b1;
            op.re = e;
            op.rg = 1'b1;
            guard = op;
        end
        default: ;
    endcase
    tab_type[e]   <= guard.dtype;
    tab_back[e]   <= guard.dback;
    tab_target[e] <= guard.dtarget;
    tab_reconv[e] <= guard.dreconv;

    gen_q.push_back(guard);
    foreach (seq[k]) gen_q.push_back(seq[k]);
    if (inj == J_NO_REACH) begin
        cur_pc = r + 64'h1000;
    end else begin
        ins_t rc = mk_op(r, 1'b0);
        rc.rv = 1'b1;
        rc.re = e;
        gen_q.push_back(rc);
        cur_pc = r + 64'd4;
    end
endtask

task automatic gen_fill();
    while (gen_q.size() < GEN_DEPTH) begin
        if (!draining && chance(region_pm)) gen_region();
        else gen_plain();
    end
endtask

// A group takes up to six instructions with at most one checkpoint
task automatic gen_group();
    int want = 1 + urand(N);
    int cks = 0;
    ib_grp.n = 0;
    while (ib_grp.n < want && gen_q.size() > 0) begin
        if (ckpt_need(gen_q[0]) && cks > 0) break;
        cks += ckpt_need(gen_q[0]);
        ib_grp.ins[ib_grp.n] = gen_q.pop_front();
        ib_grp.n++;
    end
endtask

// =============================================================================
// Reference model of region marking
// =============================================================================

function automatic int clamp_body(input int b);
    if (b < LV_CTL_BODY_MAX_MIN) return LV_CTL_BODY_MAX_MIN;
    if (b > LV_CTL_BODY_MAX_MAX) return LV_CTL_BODY_MAX_MAX;
    return b;
endfunction

function automatic bit shadow_active();
    return m_shadow && !rgns[m_shadow_rgn].dead && !rgns[m_shadow_rgn].resolved;
endfunction

task automatic end_region(input bit div);
    rgns[m_rgn].ended = 1'b1;
    rgns[m_rgn].div = div;
    if (div) cov_diverged++;
    else cov_closed++;
    if (div && !shadow_active()) begin
        m_shadow = 1'b1;
        m_shadow_rgn = m_rgn;
    end
    m_open = 1'b0;
endtask

// The open region reaches its body or checkpoint limit in this group before
// any other rule ends it, so it ends before the group
function automatic bit cut_due(input grp_t g);
    if (!m_open) return 1'b0;
    for (int s = 0; s < g.n; s++) begin
        ins_t i = g.ins[s];
        bit   hit = (i.pc == m_reconv);
        bit   is_guard = i.rg && (i.cls == C_BR) && (i.flt == 2'd0);
        bit   fault = (i.flt == 2'd1) || (i.flt == 2'd2);
        bit   limit = (m_count + s == m_limit) || (ckpt_need(i) && m_br == LV_RGN_BR_MAX);
        if (hit || is_guard || fault) return 1'b0;
        if (limit) return 1'b1;
    end
    return 1'b0;
endfunction

task automatic model_group(input grp_t g, output dgrp_t d);
    int ends = 0;
    int ck_slot = -1;
    bit ck_in = 1'b0;
    d.n = g.n;
    if (cut_due(g)) fail("group left decode past its region's body or checkpoint limit");
    for (int s = 0; s < g.n; s++) begin
        ins_t i = g.ins[s];
        bit   is_guard = i.rg && (i.cls == C_BR) && (i.flt == 2'd0);
        bit   fault = (i.flt == 2'd1) || (i.flt == 2'd2);
        bit   need = ckpt_need(i);
        d.u[s].role = LV_ROLE_NONE;
        d.u[s].tag = 0;
        d.u[s].path = 1'b0;
        d.u[s].rgn = -1;
        d.u[s].ckv = need;
        d.u[s].ck = 0;
        d.u[s].resolved = 1'b0;
        d.u[s].res_cycle = 0;
        if (need) ck_slot = s;

        if (m_open) begin
            bit hit = (i.pc == m_reconv);
            if (hit || is_guard || fault || (m_count == m_limit) || (need && m_br == LV_RGN_BR_MAX)) begin
                end_region(m_div || (hit ? (m_type23 && !m_phase) : 1'b1));
                ends++;
            end
        end

        if (m_open) begin
            d.u[s].role = i.rj ? LV_ROLE_JUMPER : LV_ROLE_BODY;
            d.u[s].tag = m_tag;
            d.u[s].path = m_first ^ m_phase;
            d.u[s].rgn = m_rgn;
            m_count++;
            if (!(i.rv && i.re == m_entry)) m_div = 1'b1;
            if (need) begin
                m_br++;
                ck_in = 1'b1;
            end
            if (i.rj) begin
                bit jkind = (i.cls == C_BR || i.cls == C_JAL) && (i.flt == 2'd0);
                bit ok = jkind && i.ptaken && (i.tgt == m_reconv) && (i.ptgt == m_other);
                if (m_phase || !m_type23 || !ok) m_div = 1'b1;
                m_phase = 1'b1;
            end
        end else if (is_guard) begin
            rgn_t        r;
            logic [63:0] fall = i.pc + ilen(i);
            bit          type1 = !i.dback && (i.dtype == LV_CONV_TYPE1);
            bit          k1, k2, k3, k4;
            r.tag = m_tail % 16;
            r.ended = 1'b0;
            r.div = 1'b0;
            r.gdisp = 1'b0;
            r.gdisp_cycle = 0;
            r.sent = 1'b0;
            r.dead = 1'b0;
            r.resolved = 1'b0;
            r.dir = 1'b0;
            if (alive[r.tag] != 0) fail($sformatf("tag %0d reused while %0d micro-ops still hold it", r.tag, alive[r.tag]));
            rgns.push_back(r);
            m_rgn = rgns.size() - 1;
            m_tail = (m_tail + 1) % 32;
            m_alloc = 1'b1;
            m_open = 1'b1;
            m_tag = r.tag;
            m_phase = 1'b0;
            m_count = 0;
            m_br = 0;
            m_first = i.dback || (i.dtype == LV_CONV_TYPE3);
            m_type23 = !i.dback && (i.dtype == LV_CONV_TYPE2 || i.dtype == LV_CONV_TYPE3);
            m_limit = clamp_body(body_max) + LV_BODY_SLACK;
            m_reconv = i.dreconv;
            m_other = (i.dtype == LV_CONV_TYPE3 && !i.dback) ? fall : i.dtarget;
            m_entry = i.re;
            k1 = i.tgt == (type1 ? i.dreconv : i.dtarget);
            k2 = m_first ? (i.ptaken && i.ptgt == i.tgt) : !i.ptaken;
            k3 = !i.dback || (i.dreconv == fall);
            k4 = i.dtype != LV_CONV_NONE;
            m_div = !(k1 && k2 && k3 && k4);
            d.u[s].role = LV_ROLE_GUARD;
            d.u[s].tag = r.tag;
            d.u[s].rgn = m_rgn;
            ck_in = 1'b1;
        end
    end
    if (ends > 1) cov_two_ends++;
    if (ck_slot >= 0) begin
        d.u[ck_slot].ck = lv_de_ckpt;
        m_ck_tail[lv_de_ckpt] = m_tail;
        ck_owner_rgn[lv_de_ckpt] = ck_in ? d.u[ck_slot].rgn : -1;
    end
endtask

// =============================================================================
// Flush and reset of the model
// =============================================================================

task automatic kill_uop(input uop_t u);
    if (u.role != LV_ROLE_NONE) alive[u.tag]--;
    if (u.role == LV_ROLE_GUARD) begin
        rgns[u.rgn].dead = 1'b1;
        if (!rgns[u.rgn].sent) cov_dropped++;
    end
endtask

task automatic flush_front();
    foreach (ren_q[k]) begin
        for (int s = 0; s < ren_q[k].n; s++) kill_uop(ren_q[k].u[s]);
    end
    ren_q.delete();
    de_q.delete();
    gen_q.delete();
    ib_offered = 1'b0;
    if (m_open) rgns[m_rgn].dead = 1'b1;
    m_open = 1'b0;
    cur_pc = 64'h8000_0000 + 64'(urand(4096)) * 64'd64;
endtask

task automatic flush_ckpt(input int ck);
    int at = -1;
    foreach (rob[k]) if (rob[k].ckv && rob[k].ck == ck && !rob[k].resolved) at = k;
    if (at < 0) foreach (rob[k]) if (rob[k].ckv && rob[k].ck == ck) at = k;
    if (at < 0) begin
        fail($sformatf("flush of checkpoint %0d not in the back end", ck));
        return;
    end
    while (rob.size() > at + 1) kill_uop(rob.pop_back());
    flush_front();
    m_tail = m_ck_tail[ck];
endtask

task automatic flush_all_be();
    while (rob.size() > 0) kill_uop(rob.pop_back());
    flush_front();
endtask

task automatic model_reset();
    rob.delete();
    ren_q.delete();
    de_q.delete();
    gen_q.delete();
    ib_offered = 1'b0;
    foreach (rgns[k]) rgns[k].dead = 1'b1;
    m_open = 1'b0;
    m_shadow = 1'b0;
    m_tail = 0;
    foreach (alive[k]) alive[k] = 0;
    rgn_valid_last = 1'b0;
    rgn_stall_left = 0;
endtask

// =============================================================================
// Cycle
// =============================================================================

task automatic drive_idle();
    lv_flush_all        <= 1'b0;
    lv_flush_be         <= 1'b0;
    lv_flush_ckpt_valid <= 1'b0;
    lv_flush_ckpt       <= 4'd0;
    lv_res_valid        <= 2'b00;
    lv_res_ckpt         <= 8'd0;
    lv_ret_valid        <= '0;
    lv_ret_role         <= '0;
    lv_ib_valid         <= '0;
    lv_dis_valid        <= 1'b0;
    lv_dis_slot_valid   <= '0;
    lv_dis_role         <= '0;
    lv_dis_gtag         <= '0;
    lv_rgn_ready        <= 1'b0;
    lv_de_ready         <= 1'b0;
    lv_dis_ready        <= 1'b0;
endtask

// Whether a micro-op in the back end may resolve or retire
function automatic bit guard_done(input uop_t u);
    return (u.rgn < 0) || (u.role == LV_ROLE_NONE) || (u.role == LV_ROLE_GUARD) || rgns[u.rgn].resolved;
endfunction

// A tag outside the pool's live window must not be held by any micro-op
task automatic check_pool();
    int head = u_dec.u_tag.lv_head_q;
    int occ = (u_dec.u_tag.lv_tail_q - head) & 31;
    if (occ > LV_GTAG_N) fail($sformatf("pool holds %0d tags", occ));
    for (int t = 0; t < LV_GTAG_N; t++) begin
        if (((t - head) & 15) >= occ && alive[t] != 0) begin
            fail($sformatf("tag %0d released with %0d micro-ops still holding it", t, alive[t]));
        end
    end

    // The oldest tag returns soon after its last micro-op has gone
    if (occ > 0 && head == last_head && alive[head & 15] == 0 && !(m_open && m_tag == (head & 15))) idle_head++;
    else idle_head = 0;
    last_head = head;
    if (idle_head > HEAD_IDLE_MAX) fail($sformatf("tag %0d held with no micro-op", head & 15));
endtask

task automatic step();
    bit flushing = lv_flush_all;
    int nret = 0;
    int nres = 0;
    bit res_flush = 1'b0;
    int flush_ck = 0;
    bit ib_take;
    bit de_take;
    bit dis_take;
    bit rgn_take;

    check_pool();

    // Retirements of the cycle take effect first
    for (int s = 0; s < N; s++) begin
        if (lv_ret_valid[s]) begin
            uop_t u = rob.pop_front();
            if (u.role != LV_ROLE_NONE) alive[u.tag]--;
        end
    end

    // Resolutions of the cycle
    for (int s = 0; s < 2; s++) begin
        if (lv_res_valid[s]) begin
            foreach (rob[k]) begin
                if (rob[k].ckv && !rob[k].resolved && rob[k].ck == lv_res_ckpt[s*4+:4]) begin
                    rob[k].resolved = 1'b1;
                    rob[k].res_cycle = cycle;
                    if (rob[k].role == LV_ROLE_GUARD) rgns[rob[k].rgn].resolved = 1'b1;
                    break;
                end
            end
        end
    end

    // Region status
    rgn_take = lv_rgn_valid && lv_rgn_ready && !flushing;
    if (rgn_valid_last && !flush_last && !rgn_take && lv_rgn_valid === 1'b0) begin
        fail("region status withdrawn before its transfer");
    end
    if (rgn_valid_last && !flush_last && lv_rgn_valid &&
        (lv_rgn_gtag != rgn_tag_last || lv_rgn_diverged != rgn_div_last)) begin
        fail("offered region status changed before its transfer");
    end
    if (rgn_take) begin
        int want = -1;
        foreach (rgns[k]) begin
            if (want < 0 && !rgns[k].sent && !rgns[k].dead) want = k;
        end
        if (want < 0) begin
            fail($sformatf("status for tag %0d with no region waiting", lv_rgn_gtag));
        end else if (!rgns[want].ended || !rgns[want].gdisp || rgns[want].gdisp_cycle >= cycle) begin
            fail($sformatf("status for tag %0d before its region ended and its guard transferred", lv_rgn_gtag));
        end else if (lv_rgn_gtag != rgns[want].tag || lv_rgn_diverged != rgns[want].div) begin
            fail($sformatf("status tag %0d diverged %0d, model tag %0d diverged %0d", lv_rgn_gtag,
                           lv_rgn_diverged, rgns[want].tag, rgns[want].div));
        end else begin
            rgns[want].sent = 1'b1;
            cov_status++;
        end
    end
    rgn_valid_last = lv_rgn_valid && !rgn_take;
    rgn_tag_last = lv_rgn_gtag;
    rgn_div_last = lv_rgn_diverged;

    // Dispatch transfer
    dis_take = lv_dis_valid && lv_dis_ready && !flushing;
    if (dis_take) begin
        dgrp_t d = ren_q.pop_front();
        for (int s = 0; s < d.n; s++) begin
            if (d.u[s].role == LV_ROLE_GUARD) begin
                rgns[d.u[s].rgn].gdisp = 1'b1;
                rgns[d.u[s].rgn].gdisp_cycle = cycle;
            end
            rob.push_back(d.u[s]);
        end
    end

    // A limit cut ends the open region while its group waits in de
    if (!flushing && de_q.size() > 0 && cut_due(de_q[0])) begin
        end_region(1'b1);
        cov_cut++;
    end

    // Decode to rename
    de_take = (|lv_de_valid) && lv_de_ready && !flushing;
    // The hold keeps the decode handshake, so an empty register still takes a group
    if (shadow_active()) begin
        if (lv_de_valid !== '0) fail("group offered while a diverged region holds decode");
        if (lv_ib_ready !== (de_q.size() == 0)) begin
            fail($sformatf("lv_ib_ready %0b with %0d groups in decode during the hold", lv_ib_ready, de_q.size()));
        end
    end
    if (shadow_active() && de_q.size() > 0) begin
        bit jumper = 1'b0;
        for (int s = 0; s < de_q[0].n; s++) jumper |= de_q[0].ins[s].rj;
        cov_shadow++;
        if (jumper) cov_shadow_jumper++;
        if (de_take) fail("group left decode while a diverged region's guard was unresolved");
    end
    if (u_dec.lv_evt_stall_ckpt && (|u_dec.u_rgn.lv_guard_de)) cov_ckpt_guard++;
    if (de_take) begin
        grp_t  g;
        dgrp_t d;
        if (de_q.size() == 0) begin
            fail("decode offered a group it never took");
        end else begin
            g = de_q.pop_front();
            m_alloc = 1'b0;
            model_group(g, d);
            if (lv_evt_rgn_open !== m_alloc) fail($sformatf("region-open event %0b, model %0b", lv_evt_rgn_open, m_alloc));
            for (int s = 0; s < N; s++) begin
                bit v = s < g.n;
                if (lv_de_valid[s] !== v) fail($sformatf("slot %0d valid %0b, model %0b", s, lv_de_valid[s], v));
                if (v) begin
                    if (lv_de_role[s*2+:2] !== 2'(d.u[s].role) || lv_de_gtag[s*4+:4] !== 4'(d.u[s].tag) ||
                        lv_de_path[s] !== d.u[s].path) begin
                        fail($sformatf("slot %0d pc %h role %0d tag %0d path %0d, model %0d %0d %0d", s,
                                       g.ins[s].pc, lv_de_role[s*2+:2], lv_de_gtag[s*4+:4], lv_de_path[s],
                                       d.u[s].role, d.u[s].tag, d.u[s].path));
                    end
                    if (d.u[s].role != LV_ROLE_NONE) alive[d.u[s].tag]++;
                end
            end
            d.ready_cycle = cycle + 2 + urand(3);
            ren_q.push_back(d);
        end
    end

    // Instruction buffer to decode
    ib_take = ib_offered && lv_ib_ready && !flushing;
    if (ib_take) begin
        de_q.push_back(ib_grp);

        // The descriptor was read as decode took the group, so a later write to
        // the entry must not reach the guard's checks
        for (int s = 0; s < ib_grp.n; s++) begin
            ins_t i = ib_grp.ins[s];
            if (i.rg && i.cls == C_BR && i.flt == 2'd0 && chance(500)) begin
                tab_type[i.re]   <= 2'(urand(4));
                tab_back[i.re]   <= chance(500);
                tab_target[i.re] <= i.pc + 64'd8;
                tab_reconv[i.re] <= i.pc + 64'd12;
                cov_desc_rewrite++;
            end
        end
        ib_offered = 1'b0;
    end

    // Flushes of the cycle
    if (lv_flush_be) begin
        flush_all_be();
    end else if (lv_flush_ckpt_valid) begin
        flush_ckpt(lv_flush_ckpt);
    end
    flush_last = flushing;

    if (!de_take && lv_evt_rgn_open !== 1'b0) fail("region-open event without a transfer");
    if (lv_evt_stall_gtag) begin
        cov_full++;
        if (lv_de_valid != 0 || ((u_dec.u_tag.lv_tail_q - u_dec.u_tag.lv_head_q) & 31) != LV_GTAG_N) begin
            fail("guard-tag stall event with a group offered or a tag free");
        end
    end
    if (de_take || dis_take || rgn_take || (lv_ret_valid != 0)) stuck = 0;
    else if (rob.size() > 0 || ren_q.size() > 0 || de_q.size() > 0) stuck++;
    if (stuck > STUCK_MAX) fail("no progress");

    // Next inputs
    drive_idle();
    lv_de_ready <= chance(de_ready_pm);
    lv_dis_ready <= chance(dis_ready_pm);
    if (rgn_stall_left > 0) begin
        rgn_stall_left--;
    end else begin
        lv_rgn_ready <= chance(rgn_ready_pm);
        if (chance(rgn_stall_pm)) rgn_stall_left = 50 + urand(400);
    end
    if (draining) lv_rgn_ready <= 1'b1;

    if (!ib_offered && (!draining || m_open)) begin
        gen_fill();
        gen_group();
        ib_offered = ib_grp.n > 0;
    end
    if (ib_offered) begin
        logic [N-1:0] v = '0;
        for (int s = 0; s < N; s++) begin
            ins_t i = (s < ib_grp.n) ? ib_grp.ins[s] : blank(64'd0);
            v[s] = s < ib_grp.n;
            lv_ib_pc[s*64+:64]          <= i.pc;
            lv_ib_insn[s*32+:32]        <= i.insn;
            lv_ib_rvc[s]                <= i.rvc;
            lv_ib_pred_taken[s]         <= i.ptaken;
            lv_ib_pred_target[s*64+:64] <= i.ptgt;
            lv_ib_flt[s*2+:2]           <= i.flt;
            lv_ib_tval[s*64+:64]        <= i.pc;
            lv_ib_rgn_valid[s]          <= i.rv;
            lv_ib_rgn_entry[s*5+:5]     <= 5'(i.re);
            lv_ib_rgn_guard[s]          <= i.rg;
            lv_ib_rgn_jumper[s]         <= i.rj;
        end
        lv_ib_valid <= v;
    end

    if (ren_q.size() > 0 && ren_q[0].ready_cycle <= cycle) begin
        logic [N-1:0]   sv = '0;
        logic [N*2-1:0] role = '0;
        logic [N*4-1:0] gtag = '0;
        for (int s = 0; s < ren_q[0].n; s++) begin
            sv[s] = 1'b1;
            role[s*2+:2] = 2'(ren_q[0].u[s].role);
            gtag[s*4+:4] = 4'(ren_q[0].u[s].tag);
        end
        lv_dis_valid      <= 1'b1;
        lv_dis_slot_valid <= sv;
        lv_dis_role       <= role;
        lv_dis_gtag       <= gtag;
    end

    // Retirement in order
    if (chance(ret_pm)) begin
        logic [N-1:0]   rv = '0;
        logic [N*2-1:0] rr = '0;
        int             want = 1 + urand(N);
        while (nret < want && nret < rob.size()) begin
            uop_t u = rob[nret];
            if (u.ckv && !(u.resolved && u.res_cycle < cycle)) break;
            if (!guard_done(u)) break;
            rv[nret] = 1'b1;
            rr[nret*2+:2] = 2'(u.role);
            nret++;
        end
        lv_ret_valid <= rv;
        lv_ret_role  <= rr;
    end

    // Back-end redirect or resolutions
    if (!draining && chance(bred_pm)) begin
        lv_flush_all <= 1'b1;
        lv_flush_be  <= 1'b1;
        cov_bred++;
    end else if (chance(res_pm)) begin
        foreach (rob[k]) begin
            uop_t u = rob[k];
            bit   fl = 1'b0;
            if (nres >= 2 || res_flush) break;
            if (!u.ckv || u.resolved) continue;
            if (u.role == LV_ROLE_GUARD && !rgns[u.rgn].sent) continue;
            if (!guard_done(u)) continue;
            if (!chance(600)) continue;
            if (u.role == LV_ROLE_GUARD) begin
                rgns[u.rgn].dir = chance(500);
                fl = rgns[u.rgn].div;
            end else if (u.role == LV_ROLE_NONE || u.path == rgns[u.rgn].dir) begin
                fl = !draining && chance(mispredict_pm);
            end
            lv_res_valid[nres] <= 1'b1;
            lv_res_ckpt[nres*4+:4] <= 4'(u.ck);
            if (fl) begin
                res_flush = 1'b1;
                flush_ck = u.ck;
            end
            nres++;
        end
        if (res_flush) begin
            lv_flush_all        <= 1'b1;
            lv_flush_ckpt_valid <= 1'b1;
            lv_flush_ckpt       <= 4'(flush_ck);
            cov_flush++;
        end
    end
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_rgn";
    if (!$value$plusargs("mode=%s", mode)) mode = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    inj_pm        = 150;
    region_pm     = 350;
    mispredict_pm = 40;
    bred_pm       = 2;
    rgn_ready_pm  = 700;
    rgn_stall_pm  = 2;
    de_ready_pm   = 800;
    dis_ready_pm  = 800;
    ret_pm        = 700;
    res_pm        = 600;
    reset_pm      = 0;
    body_br_pm    = 150;
    plain_br_pm   = 1000;
    case (mode)
        "err": begin
            inj_pm = 700;
        end
        "flush": begin
            mispredict_pm = 200;
            bred_pm = 10;
        end
        "bp": begin
            rgn_ready_pm = 300;
            rgn_stall_pm = 20;
            region_pm = 600;
            mispredict_pm = 5;
            bred_pm = 0;
            body_br_pm = 0;
            plain_br_pm = 100;
            ret_pm = 900;
        end
        "rst": begin
            reset_pm = 2;
        end
        default: ;
    endcase
    body_max = chance(100) ? (chance(500) ? 4 : 40) : LV_CTL_BODY_MAX_MIN + urand(25);
    lv_ctl_body_max = 6'(body_max);

    for (int k = 0; k < 32; k++) begin
        tab_type[k] = 2'd0;
        tab_back[k] = 1'b0;
        tab_target[k] = 64'd0;
        tab_reconv[k] = 64'd0;
    end
    lv_ib_ftq_idx = '0;
    lv_ib_blk_end = '0;
    lv_ib_br_slot = '0;
    lv_ib_pc = '0;
    lv_ib_insn = '0;
    lv_ib_rvc = '0;
    lv_ib_pred_taken = '0;
    lv_ib_pred_target = '0;
    lv_ib_flt = '0;
    lv_ib_tval = '0;
    lv_ib_rgn_valid = '0;
    lv_ib_rgn_entry = '0;
    lv_ib_rgn_guard = '0;
    lv_ib_rgn_jumper = '0;
    drive_idle();
    model_reset();
    cur_pc = 64'h8000_0000;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < run_cycles + DRAIN_MAX; cycle++) begin
        @(posedge clk);
        if (cycle == run_cycles) draining = 1'b1;
        if (draining && rob.size() == 0 && ren_q.size() == 0 && de_q.size() == 0 && !ib_offered &&
            gen_q.size() == 0 && !m_open && !lv_rgn_valid) break;
        if (!draining && reset_pm > 0 && chance(reset_pm)) begin
            rst_n <= 1'b0;
            drive_idle();
            model_reset();
            cov_resets++;
            repeat (2) @(posedge clk);
            if (lv_rgn_valid !== 1'b0 || lv_de_valid !== '0) fail("valid high in reset");
            rst_n <= 1'b1;
            @(posedge clk);
            continue;
        end
        step();
        if (draining) begin
            // Stop feeding once the last region has ended
            if (!m_open && de_q.size() == 0) gen_q.delete();
        end
    end
    repeat (4) @(posedge clk);

    // Everything retired, every live region reported, the pool empty
    if (rob.size() != 0 || ren_q.size() != 0) fail("back end did not drain");
    foreach (rgns[k]) begin
        if (!rgns[k].dead && !rgns[k].sent) fail($sformatf("region %0d tag %0d never reported", k, rgns[k].tag));
    end
    if (u_dec.u_tag.lv_head_q !== u_dec.u_tag.lv_tail_q) fail("guard tags still held after the drain");
    if (lv_rgn_valid !== 1'b0) fail("status offered after the drain");

    // Non-vacuous run
    if (cov_closed < 20) fail($sformatf("only %0d closed regions", cov_closed));
    if (cov_diverged < 10) fail($sformatf("only %0d diverged regions", cov_diverged));
    if (cov_status < 20) fail($sformatf("only %0d statuses", cov_status));
    if (mode == "bp" && cov_full == 0) fail("the tag pool never filled");
    if (mode == "flush" && (cov_flush == 0 || cov_bred == 0 || cov_dropped == 0)) fail("no dropped status");
    if (mode == "rst" && cov_resets == 0) fail("no reset");

    if ((mode == "mix" || mode == "err") && (cov_cut == 0 || cov_shadow_jumper == 0)) begin
        fail("no limit cut or no jumper held behind a diverged region");
    end

    $display("regions closed %0d diverged %0d statuses %0d dropped %0d pool full %0d two ends %0d flushes %0d redirects %0d resets %0d",
             cov_closed, cov_diverged, cov_status, cov_dropped, cov_full, cov_two_ends, cov_flush, cov_bred, cov_resets);
    $display("limit cuts %0d shadow cycles %0d with a jumper %0d guard waits for a checkpoint %0d descriptors rewritten %0d",
             cov_cut, cov_shadow, cov_shadow_jumper, cov_ckpt_guard, cov_desc_rewrite);
    for (int k = 0; k < J_COUNT; k++) $display("injection %0d: %0d", k, cov_inj[k]);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

endmodule
