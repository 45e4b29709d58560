// =============================================================================
// tb_predrgn_de.sv : region marking in decode against an independent model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_pred.vh"

// =============================================================================
// Settings
// =============================================================================

localparam W     = 6;
localparam ENT_N = 32;

// Values of the region marking chapter, kept apart from the design's include file
localparam int SPEC_SLACK  = 8;
localparam int SPEC_BR_MAX = 8;
localparam int SPEC_GTAG_N = 16;

string  test_name = "unit_predrgn_de";
string  mode      = "mix";
int     seed      = 1;
longint cycles    = 20000;
longint cycle     = 0;
int     errors    = 0;
string  first_error = "";
bit     trace     = 0;

// =============================================================================
// Random numbers
// =============================================================================

bit [63:0] rng_state;

function automatic bit [63:0] rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
endfunction

function automatic int rnd(input int n);
    return int'(rnd64() % 64'(n));
endfunction

function automatic bit pct(input int p);
    return rnd(100) < p;
endfunction

// =============================================================================
// Block under test
// =============================================================================

reg          clk = 1'b0;
reg          rst_n = 1'b0;
reg          flush_all;
reg          flush_be;
reg          flush_ckpt_valid;
reg  [3:0]   flush_ckpt;
reg  [5:0]   ib_valid;
wire         ib_ready;
reg  [383:0] ib_pc;
reg  [191:0] ib_insn;
reg  [5:0]   ib_rvc;
reg  [35:0]  ib_ftq_idx;
reg  [5:0]   ib_blk_end;
reg  [5:0]   ib_pred_taken;
reg  [383:0] ib_pred_target;
reg  [11:0]  ib_br_slot;
reg  [11:0]  ib_flt;
reg  [383:0] ib_tval;
reg  [1:0]   res_valid;
reg  [7:0]   res_ckpt;
reg  [5:0]   body_max;
reg  [5:0]   ib_rgn_valid;
reg  [29:0]  ib_rgn_entry;
reg  [5:0]   ib_rgn_guard;
reg  [5:0]   ib_rgn_jumper;
reg  [4:0]   rd_entry;
reg  [1:0]   rd_type;
reg          rd_back;
reg  [63:0]  rd_target;
reg  [63:0]  rd_reconv;
reg          dis_valid;
reg          dis_ready;
reg  [5:0]   dis_slot_valid;
reg  [11:0]  dis_role;
reg  [23:0]  dis_gtag;
reg  [5:0]   ret_valid;
reg  [11:0]  ret_role;
wire         rgn_valid;
reg          rgn_ready;
wire [3:0]   rgn_gtag;
wire         rgn_diverged;
wire         evt_stall_ckpt;
wire         evt_stall_gtag;
wire         evt_rgn_open;
wire [5:0]   de_valid;
reg          de_ready;
wire [383:0] de_pc;
wire [17:0]  de_cfi;
wire [5:0]   de_ckpt_valid;
wire [3:0]   de_ckpt;
wire [11:0]  de_role;
wire [23:0]  de_gtag;
wire [5:0]   de_path;

always #1 clk = ~clk;

// Read entry as the aligner gives it, that of the lowest slot holding a
// conditional branch with its guard flag
always_comb begin
    rd_entry = '0;
    for (int s = 5; s >= 0; s--) begin
        if (ib_insn[s*32 +: 7] == 7'b1100011 && ib_insn[s*32+13 +: 2] != 2'b01 &&
            ib_flt[s*2 +: 2] == 2'd0 && ib_rgn_guard[s])
            rd_entry = ib_rgn_entry[s*5 +: 5];
    end
end

lv_dec dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lv_flush_all         (flush_all),
    .lv_flush_be          (flush_be),
    .lv_flush_ckpt_valid  (flush_ckpt_valid),
    .lv_flush_ckpt        (flush_ckpt),
    .lv_ib_valid          (ib_valid),
    .lv_ib_ready          (ib_ready),
    .lv_ib_pc             (ib_pc),
    .lv_ib_insn           (ib_insn),
    .lv_ib_rvc            (ib_rvc),
    .lv_ib_ftq_idx        (ib_ftq_idx),
    .lv_ib_blk_end        (ib_blk_end),
    .lv_ib_pred_taken     (ib_pred_taken),
    .lv_ib_pred_target    (ib_pred_target),
    .lv_ib_br_slot        (ib_br_slot),
    .lv_ib_flt            (ib_flt),
    .lv_ib_tval           (ib_tval),
    .lv_res_valid         (res_valid),
    .lv_res_ckpt          (res_ckpt),
    .lv_ctl_body_max      (body_max),
    .lv_ib_rgn_valid      (ib_rgn_valid),
    .lv_ib_rgn_entry      (ib_rgn_entry),
    .lv_ib_rgn_guard      (ib_rgn_guard),
    .lv_ib_rgn_jumper     (ib_rgn_jumper),
    .lv_pred_rd_entry_ib  (rd_entry),
    .lv_pred_rd_type_ib   (rd_type),
    .lv_pred_rd_back_ib   (rd_back),
    .lv_pred_rd_target_ib (rd_target),
    .lv_pred_rd_reconv_ib (rd_reconv),
    .lv_dis_valid         (dis_valid),
    .lv_dis_ready         (dis_ready),
    .lv_dis_slot_valid    (dis_slot_valid),
    .lv_dis_role          (dis_role),
    .lv_dis_gtag          (dis_gtag),
    .lv_ret_valid         (ret_valid),
    .lv_ret_role          (ret_role),
    .lv_rgn_valid         (rgn_valid),
    .lv_rgn_ready         (rgn_ready),
    .lv_rgn_gtag          (rgn_gtag),
    .lv_rgn_diverged      (rgn_diverged),
    .lv_evt_stall_ckpt    (evt_stall_ckpt),
    .lv_evt_stall_gtag    (evt_stall_gtag),
    .lv_evt_rgn_open      (evt_rgn_open),
    .lv_de_valid          (de_valid),
    .lv_de_ready          (de_ready),
    .lv_de_pc             (de_pc),
    .lv_de_insn           (),
    .lv_de_rvc            (),
    .lv_de_ftq_idx        (),
    .lv_de_blk_end        (),
    .lv_de_pred_taken     (),
    .lv_de_pred_target    (),
    .lv_de_br_slot        (),
    .lv_de_fu             (),
    .lv_de_op             (),
    .lv_de_imm            (),
    .lv_de_use_imm        (),
    .lv_de_src1_valid     (),
    .lv_de_src1_class     (),
    .lv_de_src1_lreg      (),
    .lv_de_src2_valid     (),
    .lv_de_src2_class     (),
    .lv_de_src2_lreg      (),
    .lv_de_src3_valid     (),
    .lv_de_src3_class     (),
    .lv_de_src3_lreg      (),
    .lv_de_dst_valid      (),
    .lv_de_dst_class      (),
    .lv_de_dst_lreg       (),
    .lv_de_cfi            (de_cfi),
    .lv_de_ckpt_valid     (de_ckpt_valid),
    .lv_de_ckpt           (de_ckpt),
    .lv_de_flt            (),
    .lv_de_tval           (),
    .lv_de_role           (de_role),
    .lv_de_gtag           (de_gtag),
    .lv_de_path           (de_path)
);

// =============================================================================
// Predication table seen by decode
// =============================================================================

typedef struct {
    bit [1:0]  ctype;
    bit        back;
    bit [63:0] target;
    bit [63:0] reconv;
} desc_t;

desc_t table_q[ENT_N];

always @* begin
    rd_type   = table_q[rd_entry].ctype;
    rd_back   = table_q[rd_entry].back;
    rd_target = table_q[rd_entry].target;
    rd_reconv = table_q[rd_entry].reconv;
end

// =============================================================================
// Instruction stream
// =============================================================================

typedef enum int {K_ALU, K_BR, K_JAL, K_CALL, K_JALR} kind_t;

typedef struct {
    bit [63:0] pc;
    kind_t     kind;
    bit [31:0] insn;
    bit        rvc;
    bit        taken;
    bit [63:0] ptarget;
    bit [63:0] etarget;
    bit [1:0]  flt;
    bit        rvalid;
    int        rentry;
    bit        guard;
    bit        jumper;
} ins_t;

ins_t stream[$];
bit [63:0] next_pc;
int        next_entry;

function automatic bit [31:0] enc_b(input bit [63:0] pc, input bit [63:0] tgt);
    bit [12:0] o = 13'(tgt - pc);
    return {o[12], o[10:5], 5'd2, 5'd1, 3'b000, o[4:1], o[11], 7'h63};
endfunction

function automatic bit [31:0] enc_j(input bit [63:0] pc, input bit [63:0] tgt, input bit [4:0] rd);
    bit [20:0] o = 21'(tgt - pc);
    return {o[20], o[10:1], o[11], o[19:12], rd, 7'h6f};
endfunction

function automatic ins_t mk(input bit [63:0] pc, input kind_t k, input bit [63:0] tgt);
    ins_t i = '{default: 0};
    i.pc = pc;
    i.kind = k;
    i.etarget = tgt;
    i.ptarget = pc + 4;
    case (k)
        K_BR:   i.insn = enc_b(pc, tgt);
        K_JAL:  i.insn = enc_j(pc, tgt, 5'd0);
        K_CALL: i.insn = enc_j(pc, tgt, 5'd1);
        K_JALR: i.insn = 32'h00030067;
        default: begin
            i.insn = 32'h00128293;
            i.rvc = pct(30);
        end
    endcase
    if (k == K_JAL || k == K_CALL || k == K_JALR) begin
        i.taken = 1;
        i.ptarget = tgt;
    end
    return i;
endfunction

function automatic bit [63:0] ilen(input ins_t i);
    return i.rvc ? 64'd2 : 64'd4;
endfunction

// Plain code with some branches and a few stray region flags
task automatic gen_plain(input int n);
    for (int k = 0; k < n; k++) begin
        ins_t i;
        case (rnd(10))
            0, 1: i = mk(next_pc, K_BR, next_pc + 64'(2 * (2 + rnd(60))));
            2: i = mk(next_pc, K_JALR, next_pc + 4);
            default: i = mk(next_pc, K_ALU, 0);
        endcase
        i.flt = pct(1) ? 2'(1 + rnd(2)) : 2'd0;
        i.rvalid = pct(3);
        i.rentry = rnd(ENT_N);
        i.jumper = pct(2);
        stream.push_back(i);
        next_pc += ilen(i);
    end
endtask

// A body path of n micro-ops starting at pc, some of them branches
task automatic gen_path(inout ins_t q[$], input bit [63:0] pc, input int n, input int br_pct, output bit [63:0] end_pc);
    for (int k = 0; k < n; k++) begin
        ins_t i;
        if (pct(br_pct)) begin
            i = mk(pc, K_BR, pc + 64'(2 * (2 + rnd(40))));
            i.taken = 0;
        end else begin
            i = mk(pc, K_ALU, 0);
        end
        q.push_back(i);
        pc += ilen(i);
    end
    end_pc = pc;
endtask

int cov_shape[5];
int cov_fault[20];
int dir_n;

// One region of a random shape, with one fault in a share of them
task automatic gen_region();
    ins_t      g;
    ins_t      j;
    ins_t      first[$];
    ins_t      other[$];
    ins_t      r;
    ins_t      all[$];
    desc_t     d;
    int        shape;
    int        fault;
    int        e;
    int        n1;
    int        n2;
    int        brp;
    bit [63:0] gpc;
    bit [63:0] f;
    bit [63:0] t;
    bit [63:0] rc;
    bit [63:0] p;
    bit        grvc;

    shape = rnd(4);
    fault = pct(mode == "err" ? 75 : 25) ? 1 + rnd(16) : 0;

    // the directed sweep takes every fault on every shape in turn
    if (mode == "dir") begin
        shape = dir_n % 4;
        fault = (dir_n / 4) % 17;
        dir_n++;
    end
    e = next_entry;
    next_entry = (next_entry + 1) % ENT_N;
    brp = mode == "err" ? 15 : 8;
    n1 = 1 + rnd(10);
    n2 = 1 + rnd(10);
    if (fault == 11) n1 = 30 + rnd(20);
    gpc = next_pc;
    grvc = pct(25);
    f = gpc + (grvc ? 64'd2 : 64'd4);
    cov_shape[shape]++;
    cov_fault[fault]++;

    case (shape)
        // type 1: F ... R, R = T
        0: begin
            gen_path(first, f, n1, brp, rc);
            t = rc;
            d = '{ctype: LV_CONV_TYPE1, back: 0, target: t, reconv: rc};
        end
        // type 2: F ... jumper, T ... R
        1: begin
            gen_path(first, f, n1, brp, p);
            t = p + 4;
            gen_path(other, t, n2, brp, rc);
            j = mk(p, K_JAL, rc);
            d = '{ctype: LV_CONV_TYPE2, back: 0, target: t, reconv: rc};
        end
        // type 3: T ... jumper, F ... R
        2: begin
            gen_path(other, f, n2, brp, rc);
            t = rc + 64'(4 * (2 + rnd(8)));
            gen_path(first, t, n1, brp, p);
            j = mk(p, K_JAL, rc);
            d = '{ctype: LV_CONV_TYPE3, back: 0, target: t, reconv: rc};
        end
        // backward: T ... the guard again, R = F
        default: begin
            t = gpc - 64'(4 * (2 + n1));
            gen_path(first, t, 0, brp, p);
            for (bit [63:0] a = t; a < gpc; a += 4) first.push_back(mk(a, K_ALU, 0));
            rc = f;
            d = '{ctype: 2'(1 + rnd(3)), back: 1, target: t, reconv: rc};
        end
    endcase

    // guard, predicted by the descriptor
    g = mk(gpc, K_BR, t);
    g.rvc = grvc;
    g.guard = 1;
    g.taken = shape >= 2;
    g.ptarget = g.taken ? t : f;
    if (shape == 3) begin
        r = g;
        r.guard = 0;
        r.taken = 0;
        r.ptarget = f;
        first.push_back(r);
    end
    if (shape == 1 || shape == 2) begin
        j.jumper = 1;
        j.ptarget = shape == 1 ? t : f;
    end

    // faults
    case (fault)
        1: d.target = d.target + 4;
        2: d.reconv = d.reconv + 4;
        3: d.ctype = LV_CONV_NONE;
        4: g.taken = !g.taken;
        5: if (shape == 1 || shape == 2) j.kind = K_JALR;
        6: if (shape == 1 || shape == 2) j.etarget = j.etarget + 8;
        7: if (shape == 1 || shape == 2) j.ptarget = j.ptarget + 8;
        8: if (shape == 1 || shape == 2) j.jumper = 0;
        9: if (first.size() > 0) first[rnd(first.size())].jumper = 1;
        10: if (first.size() > 0) first[rnd(first.size())].flt = 2'(1 + rnd(2));
        12: for (int k = 0; k < first.size() && k < 10; k++) if (first[k].kind == K_ALU && !first[k].rvc) first[k] = mk(first[k].pc, K_BR, first[k].pc + 8);
        13: if (first.size() > 0) begin
                int k = rnd(first.size());
                if (first[k].kind == K_BR) first[k].guard = 1;
            end
        14: if (first.size() > 0) first[rnd(first.size())].rentry = -1;
        15: begin
                g.kind = K_ALU;
                g.insn = 32'h00128293;
            end
        default: ;
    endcase
    if (fault == 5 && (shape == 1 || shape == 2)) j.insn = 32'h00030067;
    if (fault == 6 && (shape == 1 || shape == 2)) j.insn = enc_j(j.pc, j.etarget, 5'd0);
    if (fault != 15 && g.kind == K_BR) g.insn = enc_b(gpc, t);
    table_q[e] = d;

    // program order: guard, first path, jumper, other path, instruction at R
    all.push_back(g);
    foreach (first[k]) all.push_back(first[k]);
    if (shape == 1 || shape == 2) all.push_back(j);
    foreach (other[k]) all.push_back(other[k]);
    r = mk(rc, K_ALU, 0);
    if (fault != 16) all.push_back(r);
    foreach (all[k]) begin
        all[k].rvalid = all[k].rentry >= 0;
        if (all[k].rentry < 0) all[k].rentry = 0;
        else all[k].rentry = e;
        stream.push_back(all[k]);
    end
    next_pc = (shape == 2 ? t + 64'(4 * (n1 + 2)) : rc + 4) + 64'(64 * (1 + rnd(4)));
endtask

task automatic refill();
    // the directed sweep keeps the stream short and leaves room for a diverged guard to
    // resolve before the next region is fetched, so a flush drops no region of the sweep
    while (stream.size() < (mode == "dir" ? 8 : 80)) begin
        if (mode == "dir" && !draining) begin
            gen_region();
            gen_plain(60);
        end else if (draining || pct(mode == "plain" ? 100 : 35)) gen_plain(1 + rnd(12));
        else gen_region();
    end
endtask

// =============================================================================
// Reference model of region marking
// =============================================================================

typedef struct {
    int  tag;
    bit  div;
    bit  ended;
    longint end_cycle;
    bit  dispatched;
    longint dis_cycle;
    bit  sent;
    bit  resolved;
    int  seqno;
    int  ckpt;
} region_t;

typedef struct {
    ins_t      i;
    int        seqno;
    int        role;
    int        tag;
    bit        path;
    bit        ckpt_valid;
    int        ckpt;
    int        tail_after;
    int        region;
    bit        resolved;
    longint    dis_cycle;
} uop_t;

region_t regions[int];
int      region_order[$];
int      next_region;

bit      m_open;
int      m_region;
int      m_tag;
bit      m_phase;
int      m_count;
int      m_brs;
bit      m_div;
int      m_limit;
bit      m_first;
desc_t   m_desc;
bit [63:0] m_ostart;
int      m_entry;
int      m_tail;
int      m_seq;

// diverged hold, and the one a group starts at this edge
bit      m_hold;
int      m_hold_seq;
int      m_hold_ckpt;
bit      hold_next;
int      hold_next_seq;
int      hold_next_ckpt;

int cov_closed;
int cov_diverged;
int cov_status;
int cov_rule[8];
int cov_check[8];
int cov_flush_status;
int cov_reset;
int cov_full_wait;
int cov_drop;
int cov_cut;
int cov_hold;
int cov_hold_jumper;
int cov_stall_ckpt;
int cov_hold_end[4];
int cov_hold_young;

function automatic bit takes_ckpt(input ins_t i);
    return i.flt == 0 && (i.kind == K_BR || i.kind == K_JALR);
endfunction

function automatic bit is_br(input ins_t i);
    return i.flt == 0 && i.kind == K_BR;
endfunction

task automatic end_region(input bit div, input int rule);
    regions[m_region].ended = 1;
    regions[m_region].div = div;
    regions[m_region].end_cycle = cycle;
    if (div) cov_diverged++;
    else cov_closed++;
    cov_rule[rule]++;
    m_open = 0;

    // the first diverged end of a group names the guard that holds decode
    if (div && !hold_next) begin
        hold_next = 1;
        hold_next_seq = regions[m_region].seqno;
        hold_next_ckpt = regions[m_region].ckpt;
    end
endtask

// E4 or E5 as the first rule to end the region open before the group in de
function automatic int cut_rule(input ins_t grp[$]);
    int count = m_count;
    int brs = m_brs;
    foreach (grp[k]) begin
        ins_t i = grp[k];
        if (i.pc == m_desc.reconv || i.guard && is_br(i) || i.flt == 1 || i.flt == 2) return 0;
        if (count >= m_limit) return 4;
        if (takes_ckpt(i) && brs >= SPEC_BR_MAX) return 5;
        count++;
        if (takes_ckpt(i)) brs++;
    end
    return 0;
endfunction

// Role, tag and path of the next micro-op leaving decode
task automatic model_uop(inout uop_t u);
    ins_t i = u.i;
    u.role = LV_ROLE_NONE;
    u.tag = 0;
    u.path = 0;
    u.region = -1;

    if (m_open) begin
        if (i.pc == m_desc.reconv)
            end_region(m_div || !m_desc.back && (m_desc.ctype == LV_CONV_TYPE2 || m_desc.ctype == LV_CONV_TYPE3) && !m_phase, 1);
        else if (i.guard && is_br(i))
            end_region(1, 2);
        else if (i.flt == 1 || i.flt == 2)
            end_region(1, 3);
        else if (m_count >= m_limit || takes_ckpt(i) && m_brs >= SPEC_BR_MAX) begin
            fail($sformatf("PC %h leaves decode past the limit of the open region", i.pc));
            end_region(1, m_count >= m_limit ? 4 : 5);
        end
    end

    if (m_open) begin
        u.role = i.jumper ? LV_ROLE_JUMPER : LV_ROLE_BODY;
        u.tag = m_tag;
        u.path = m_phase ? !m_first : m_first;
        u.region = m_region;
        if (i.jumper) begin
            bit ok = !m_phase && !m_desc.back &&
                     (m_desc.ctype == LV_CONV_TYPE2 || m_desc.ctype == LV_CONV_TYPE3) &&
                     i.flt == 0 && (i.kind == K_BR || i.kind == K_JAL) && i.taken &&
                     i.etarget == m_desc.reconv && i.ptarget == m_ostart;
            if (!ok) begin
                m_div = 1;
                cov_check[5]++;
            end
            m_phase = 1;
        end
        if (!i.rvalid || i.rentry != m_entry) begin
            m_div = 1;
            cov_check[6]++;
        end
        m_count++;
        if (takes_ckpt(i)) m_brs++;
    end else if (i.guard && is_br(i)) begin
        bit [63:0] ft = i.pc + ilen(i);
        bit [63:0] dt = i.etarget;
        desc_t     d = table_q[i.rentry];
        m_desc = d;
        m_entry = i.rentry;
        m_open = 1;
        m_region = next_region++;
        m_tag = m_tail % SPEC_GTAG_N;
        m_tail = (m_tail + 1) % 32;
        m_phase = 0;
        m_count = 0;
        m_brs = 0;
        m_div = 0;
        m_first = d.back || d.ctype == LV_CONV_TYPE3;
        m_ostart = d.ctype == LV_CONV_TYPE3 ? ft : d.target;
        regions[m_region] = '{tag: m_tag, div: 0, ended: 0, end_cycle: 0, dispatched: 0, dis_cycle: 0,
                              sent: 0, resolved: 0, seqno: u.seqno, ckpt: 0};
        region_order.push_back(m_region);
        u.role = LV_ROLE_GUARD;
        u.tag = m_tag;
        u.region = m_region;

        // K1 to K4
        if (dt != (!d.back && d.ctype == LV_CONV_TYPE1 ? d.reconv : d.target)) begin
            m_div = 1;
            cov_check[1]++;
        end
        if (m_first == 0 ? i.taken : !(i.taken && i.ptarget == dt)) begin
            m_div = 1;
            cov_check[2]++;
        end
        if (d.back && d.reconv != ft) begin
            m_div = 1;
            cov_check[3]++;
        end
        if (d.ctype == LV_CONV_NONE) begin
            m_div = 1;
            cov_check[4]++;
        end
    end
    u.tail_after = m_tail;
endtask

// =============================================================================
// Harness state
// =============================================================================

ins_t   ibq[$];
ins_t   dec_q[$];
// Rings for the dispatch queue and the back end, indexed by running counts
localparam RING = 1024;
uop_t   dq[RING];
int     dq_head;
int     dq_tail;
int     grp_size[$];
longint dis_ready_at[$];
uop_t   be[RING];
int     be_head;
int     be_tail;
int     be_ckpt_owner[16];
bit     draining;
int     rgn_ready_pct;
int     ret_pct;
int     bp_phase;
int     bred_pct;
int     mis_pct;

bit       offer_valid_q;
bit [3:0] offer_tag_q;
bit       offer_div_q;

task automatic fail(input string msg);
    errors++;
    if (first_error == "") first_error = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
endtask

task automatic harness_reset();
    stream.delete();
    ibq.delete();
    dq_head = dq_tail;
    grp_size.delete();
    dis_ready_at.delete();
    be_head = be_tail;
    regions.delete();
    region_order.delete();
    m_open = 0;
    m_tail = 0;
    m_hold = 0;
    hold_next = 0;
    offer_valid_q = 0;
    next_pc = 64'h0000_0000_8000_0000 + 64'(4096 * rnd(1024));
endtask

// A flush removes every micro-op younger than keep_seq (all of them when it is -1)
task automatic flush_younger(input int keep_seq);
    int   k;
    stream.delete();
    ibq.delete();
    dq_head = dq_tail;
    grp_size.delete();
    dis_ready_at.delete();
    while (be_tail > be_head && be[(be_tail - 1) % RING].seqno > keep_seq) be_tail--;
    foreach (region_order[k2]) begin
        int r = region_order[k2];
        if (regions[r].seqno > keep_seq) regions.delete(r);
    end
    k = 0;
    while (k < region_order.size()) begin
        if (!regions.exists(region_order[k])) region_order.delete(k);
        else k++;
    end
    m_open = 0;
    offer_valid_q = 0;
    next_pc = 64'h0000_0000_8000_0000 + 64'(4096 * rnd(1024));
endtask

task automatic drive_ib();
    ib_valid = 0;
    ib_rgn_valid = 0;
    ib_rgn_guard = 0;
    ib_rgn_jumper = 0;
    for (int s = 0; s < W; s++) begin
        ins_t i = s < ibq.size() ? ibq[s] : '{default: 0};
        ib_valid[s] = s < ibq.size();
        ib_pc[s*64 +: 64] = i.pc;
        ib_insn[s*32 +: 32] = i.insn;
        ib_rvc[s] = i.rvc;
        ib_ftq_idx[s*6 +: 6] = 6'(i.pc[10:5]);
        ib_blk_end[s] = i.taken;
        ib_pred_taken[s] = i.taken;
        ib_pred_target[s*64 +: 64] = i.ptarget;
        ib_br_slot[s*2 +: 2] = i.kind == K_ALU ? LV_SLOT_NONE : LV_SLOT_0;
        ib_flt[s*2 +: 2] = i.flt;
        ib_tval[s*64 +: 64] = i.flt != 0 ? i.pc : 64'd0;
        ib_rgn_valid[s] = i.rvalid;
        ib_rgn_entry[s*5 +: 5] = 5'(i.rentry);
        ib_rgn_guard[s] = i.guard;
        ib_rgn_jumper[s] = i.jumper;
    end
endtask

// Next group: up to six, at most one checkpointed instruction
task automatic form_group();
    int n = 1 + rnd(W);
    int ck = 0;
    refill();
    ibq.delete();
    while (ibq.size() < n && stream.size() > 0) begin
        if (takes_ckpt(stream[0]) && ck > 0) break;
        if (takes_ckpt(stream[0])) ck++;
        ibq.push_back(stream.pop_front());
    end
endtask

// =============================================================================
// Main loop
// =============================================================================

initial begin
    longint next_reset;
    longint drain_at;
    longint last_progress;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("trace=%d", trace));
    rng_state = 64'h2545F4914F6CDD1D ^ 64'(seed) * 64'hBF58476D1CE4E5B9;

    body_max = mode == "bmax" ? 6'(rnd(2) ? 4 : 45) : 6'(8 + rnd(25));
    m_limit = (body_max < 8 ? 8 : body_max > 32 ? 32 : int'(body_max)) + SPEC_SLACK;
    rgn_ready_pct = 70;
    bred_pct = mode == "flush" ? 8 : (mode == "dir" ? 0 : 2);
    mis_pct = mode == "flush" ? 25 : (mode == "dir" ? 0 : 8);
    next_reset = mode == "rst" ? 500 + rnd(1500) : -1;
    drain_at = cycles - 3000;
    draining = 0;
    for (int e = 0; e < ENT_N; e++) table_q[e] = '{default: 0};

    flush_all = 0;
    flush_be = 0;
    flush_ckpt_valid = 0;
    flush_ckpt = 0;
    res_valid = 0;
    res_ckpt = 0;
    dis_valid = 0;
    dis_ready = 0;
    dis_slot_valid = 0;
    dis_role = 0;
    dis_gtag = 0;
    ret_valid = 0;
    ret_role = 0;
    rgn_ready = 0;
    de_ready = 0;
    harness_reset();
    form_group();
    drive_ib();
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1;
    last_progress = 0;

    while (cycle < cycles && errors < 200) begin
        bit     bred;
        bit     fres;
        int     fres_seq;
        int     nres;
        int     res_idx[2];
        int     nret;
        bit     de_xfer;
        bit     dis_xfer;
        bit     ib_taken;
        bit     guard_out;

        // backpressure phases
        if (cycle % 2000 == 0) bp_phase = rnd(3);
        rgn_ready_pct = mode == "bp" && bp_phase == 0 ? 2 : (bp_phase == 1 ? 40 : 80);
        ret_pct = mode == "bp" && bp_phase == 2 && cycle % 2000 < 1200 ? 0 : 85;
        if (cycle >= drain_at) begin
            draining = 1;
            rgn_ready_pct = 100;
            ret_pct = 85;
        end

        // dispatch port
        dis_valid = dis_ready_at.size() > 0 && dis_ready_at[0] <= cycle;
        dis_ready = pct(80);
        dis_slot_valid = 0;
        dis_role = 0;
        dis_gtag = 0;
        if (dis_valid)
            for (int s = 0; s < grp_size[0]; s++) begin
                dis_slot_valid[s] = 1;
                dis_role[s*2 +: 2] = 2'(dq[(dq_head + s) % RING].role);
                dis_gtag[s*4 +: 4] = 4'(dq[(dq_head + s) % RING].tag);
            end

        // resolutions, oldest first, a flushing one ends the cycle's list
        nres = 0;
        fres = 0;
        fres_seq = 0;
        res_valid = 0;
        for (int k = be_head; k < be_tail && nres < 2; k++) begin
            uop_t u;
            bit   ok;
            u = be[k % RING];
            if (!u.ckpt_valid || u.resolved || u.dis_cycle >= cycle) continue;
            ok = 1;
            if (u.role == LV_ROLE_GUARD) ok = regions.exists(u.region) && regions[u.region].sent;
            if (u.role == LV_ROLE_BODY || u.role == LV_ROLE_JUMPER)
                ok = !regions.exists(u.region) || regions[u.region].resolved;
            if (!ok || !pct(40)) continue;
            res_idx[nres] = k;
            res_valid[nres] = 1;
            res_ckpt[nres*4 +: 4] = 4'(u.ckpt);
            nres++;
            if (u.role == LV_ROLE_GUARD && regions[u.region].div ||
                (u.role == LV_ROLE_NONE || u.role == LV_ROLE_BODY) && pct(mis_pct)) begin
                fres = 1;
                fres_seq = u.seqno;
                flush_ckpt = 4'(u.ckpt);
                break;
            end
        end
        bred = !draining && pct(bred_pct) && pct(10);

        // retirements in order
        nret = 0;
        ret_valid = 0;
        ret_role = 0;
        for (int k = be_head; k < be_tail && nret < LV_RET_N; k++) begin
            if (be[k % RING].ckpt_valid && !be[k % RING].resolved) break;
            if (be[k % RING].dis_cycle >= cycle || !pct(ret_pct)) break;
            ret_valid[nret] = 1;
            ret_role[nret*2 +: 2] = 2'(be[k % RING].role);
            nret++;
        end

        flush_be = bred;
        flush_ckpt_valid = fres && !bred;
        flush_all = bred || fres;
        rgn_ready = pct(rgn_ready_pct);
        de_ready = pct(85);
        drive_ib();

        #0.5;

        // pool tail after the previous edge
        if (dut.u_tag.lv_tail_q !== 5'(m_tail))
            fail($sformatf("tag pool tail %0d, model %0d", dut.u_tag.lv_tail_q, m_tail));

        // limit cut of the group in decode
        if (!flush_all && !m_hold && m_open && dec_q.size() > 0) begin
            int rule;
            rule = cut_rule(dec_q);
            if (rule != 0) begin
                if (trace) $display("CUT %0d tag %0d E%0d", cycle, m_tag, rule);
                if (de_valid !== 0 || ib_ready !== 1'b0)
                    fail($sformatf("lv_de_valid %b lv_ib_ready %b in the cycle of a limit cut (E%0d)", de_valid, ib_ready, rule));
                end_region(1, rule);
                cov_cut++;
            end
        end

        // diverged hold
        if (dut.lv_shadow_q !== m_hold)
            fail($sformatf("diverged hold %b, model %b (guard checkpoint %0d)", dut.lv_shadow_q, m_hold, m_hold_ckpt));
        if (m_hold) begin
            // an empty decode register still takes a group, which then waits
            if (de_valid !== 0 || ib_ready !== (dec_q.size() == 0))
                fail($sformatf("lv_de_valid %b lv_ib_ready %b while the guard of checkpoint %0d holds decode",
                               de_valid, ib_ready, m_hold_ckpt));
            cov_hold++;
            foreach (dec_q[k]) if (dec_q[k].jumper) begin
                cov_hold_jumper++;
                break;
            end
        end
        if (evt_stall_ckpt === 1'b1) cov_stall_ckpt++;

        // group leaving decode
        de_xfer = de_valid != 0 && de_ready && !flush_all;
        if (de_xfer) begin
            uop_t grp[$];
            grp.delete();
            for (int s = 0; s < W; s++) begin
                uop_t u;
                if (!de_valid[s]) continue;
                if (dec_q.size() == 0) begin
                    fail("decode offers more micro-ops than it took");
                    break;
                end
                u = '{default: 0};
                u.i = dec_q.pop_front();
                u.seqno = m_seq++;
                model_uop(u);
                if (u.role == LV_ROLE_GUARD) regions[u.region].ckpt = de_ckpt;
                if (trace)
                    $display("UOP %0d pc=%h kind=%0d flt=%0d g=%b j=%b rv=%b e=%0d | dut role=%0d tag=%0d path=%b ck=%b | model %0d %0d %b open=%b cnt=%0d div=%b",
                             cycle, u.i.pc, u.i.kind, u.i.flt, u.i.guard, u.i.jumper, u.i.rvalid, u.i.rentry,
                             de_role[s*2 +: 2], de_gtag[s*4 +: 4], de_path[s], de_ckpt_valid[s], u.role, u.tag, u.path,
                             m_open, m_count, m_div);
                u.ckpt_valid = de_ckpt_valid[s];
                u.ckpt = de_ckpt;
                if (de_ckpt_valid[s] !== takes_ckpt(u.i))
                    fail($sformatf("PC %h: checkpoint flag %b, expected %b", u.i.pc, de_ckpt_valid[s], takes_ckpt(u.i)));
                if (de_pc[s*64 +: 64] !== u.i.pc)
                    fail($sformatf("slot %0d PC %h, expected %h", s, de_pc[s*64 +: 64], u.i.pc));
                if (de_role[s*2 +: 2] !== 2'(u.role) || de_gtag[s*4 +: 4] !== 4'(u.tag) ||
                    (u.role == LV_ROLE_BODY || u.role == LV_ROLE_JUMPER) && de_path[s] !== u.path ||
                    u.role == LV_ROLE_NONE && de_path[s] !== 1'b0)
                    fail($sformatf("PC %h: role %0d tag %0d path %b, model %0d %0d %b", u.i.pc,
                                   de_role[s*2 +: 2], de_gtag[s*4 +: 4], de_path[s], u.role, u.tag, u.path));
                grp.push_back(u);
            end
            guard_out = 0;
            foreach (grp[k]) if (grp[k].role == LV_ROLE_GUARD) begin
                guard_out = 1;
                for (int n = be_head; n < be_tail; n++)
                    if (be[n % RING].role != LV_ROLE_NONE && be[n % RING].tag == grp[k].tag)
                        fail($sformatf("tag %0d given to a new guard while an older micro-op holds it", grp[k].tag));
                for (int n = dq_head; n < dq_tail; n++)
                    if (dq[n % RING].role != LV_ROLE_NONE && dq[n % RING].tag == grp[k].tag)
                        fail($sformatf("tag %0d given to a new guard while an older micro-op holds it", grp[k].tag));
            end
            if (evt_rgn_open !== guard_out)
                fail($sformatf("region-open event %b with a guard leaving decode %b", evt_rgn_open, guard_out));
            foreach (grp[k]) begin
                dq[dq_tail % RING] = grp[k];
                dq_tail++;
            end
            grp_size.push_back(grp.size());
            dis_ready_at.push_back(cycle + 1 + rnd(3));
            last_progress = cycle;
        end

        if (!de_xfer && evt_rgn_open !== 1'b0) fail("region-open event without a group leaving decode");
        if (evt_stall_gtag === 1'b1) cov_full_wait++;

        // status port
        if (rgn_valid) begin
            int r;
            r = -1;
            foreach (region_order[k]) if (r < 0 && !regions[region_order[k]].sent) r = region_order[k];
            if (r < 0) fail($sformatf("status for tag %0d offered with none expected", rgn_gtag));
            else if (rgn_gtag !== 4'(regions[r].tag) || rgn_diverged !== regions[r].div)
                fail($sformatf("status tag %0d diverged %b, model tag %0d diverged %b", rgn_gtag, rgn_diverged,
                               regions[r].tag, regions[r].div));
            else if (!regions[r].ended || regions[r].end_cycle >= cycle)
                fail($sformatf("status of tag %0d offered before its region ended", rgn_gtag));
            else if (!regions[r].dispatched || regions[r].dis_cycle >= cycle)
                fail($sformatf("status of tag %0d offered before its guard was dispatched", rgn_gtag));
            if (offer_valid_q && (rgn_gtag !== offer_tag_q || rgn_diverged !== offer_div_q))
                fail("offered status changed before its transfer");
            if (r >= 0 && rgn_ready && !flush_all) begin
                regions[r].sent = 1;
                cov_status++;
            end
        end else if (offer_valid_q) begin
            fail("offered status withdrawn before its transfer");
        end
        offer_valid_q = rgn_valid && !(rgn_ready && !flush_all) && !flush_all;
        offer_tag_q = rgn_gtag;
        offer_div_q = rgn_diverged;

        // dispatch transfer and the group taken from the instruction buffer
        dis_xfer = dis_valid && dis_ready && !flush_all;
        ib_taken = ib_ready && ibq.size() > 0 && !flush_all;

        @(posedge clk);
        cycle++;

        if (dis_xfer) begin
            for (int s = 0; s < grp_size[0]; s++) begin
                uop_t u;
                u = dq[(dq_head + s) % RING];
                u.dis_cycle = cycle - 1;
                if (u.role == LV_ROLE_GUARD && regions.exists(u.region)) begin
                    regions[u.region].dispatched = 1;
                    regions[u.region].dis_cycle = cycle - 1;
                end
                be[be_tail % RING] = u;
                be_tail++;
            end
            dq_head += grp_size[0];
            void'(grp_size.pop_front());
            void'(dis_ready_at.pop_front());
        end

        // resolutions and retirements take effect at the edge
        for (int k = 0; k < nres; k++) begin
            be[res_idx[k] % RING].resolved = 1;
            if (be[res_idx[k] % RING].role == LV_ROLE_GUARD && regions.exists(be[res_idx[k] % RING].region))
                regions[be[res_idx[k] % RING].region].resolved = 1;
        end
        for (int k = 0; k < nret; k++) begin
            uop_t u;
            u = be[be_head % RING];
            be_head++;
            if (u.role == LV_ROLE_GUARD && regions.exists(u.region)) begin
                regions.delete(u.region);
                region_order.delete(0);
            end
        end

        if (flush_all)
            foreach (region_order[k])
                if (regions[region_order[k]].ended && !regions[region_order[k]].sent &&
                    (bred || regions[region_order[k]].seqno > fres_seq)) cov_drop++;
        if (bred) begin
            if (trace) $display("REDIRECT %0d", cycle);
            flush_younger(-1);
            be_head = be_tail;
            regions.delete();
            region_order.delete();
            cov_flush_status++;
        end else if (fres) begin
            int t;
            t = -1;
            for (int k = be_head; k < be_tail; k++) if (be[k % RING].seqno == fres_seq) t = be[k % RING].tail_after;
            if (trace) $display("FLUSH %0d seq %0d ckpt %0d tail %0d -> %0d", cycle, fres_seq, flush_ckpt, m_tail, t);
            flush_younger(fres_seq);
            if (t >= 0) m_tail = t;
            if (trace) for (int k = be_head; k < be_tail; k++) $display("  BE %0d seq %0d ck %0d", k, be[k % RING].seqno, be[k % RING].ckpt);
        end

        // the hold ends on the guard's resolution, an older or equal flush or a redirect
        if (m_hold) begin
            int ends;
            ends = 0;
            for (int k = 0; k < nres; k++) if (res_ckpt[k*4 +: 4] == 4'(m_hold_ckpt)) ends = 1;
            if (fres && !bred && flush_ckpt == 4'(m_hold_ckpt)) ends = 1;
            if (fres && !bred && fres_seq < m_hold_seq) ends = 2;
            if (bred) ends = 3;
            if (fres && !bred && fres_seq > m_hold_seq) cov_hold_young++;
            cov_hold_end[ends]++;
            if (ends != 0) begin
                if (trace) $display("HOLD END %0d ckpt %0d", cycle, m_hold_ckpt);
                m_hold = 0;
            end
        end
        if (hold_next) begin
            if (trace) $display("HOLD %0d ckpt %0d seq %0d", cycle, hold_next_ckpt, hold_next_seq);
            m_hold = 1;
            m_hold_seq = hold_next_seq;
            m_hold_ckpt = hold_next_ckpt;
            hold_next = 0;
        end

        // instruction buffer
        if (flush_all) begin
            dec_q.delete();
            form_group();
        end else if (ib_taken) begin
            foreach (ibq[k]) dec_q.push_back(ibq[k]);
            form_group();
        end
        #0.2;

        if (cycle - last_progress > 3000) begin
            fail("decode made no progress for 3,000 cycles");
            break;
        end

        if (cycle == next_reset) begin
            rst_n = 0;
            #0.3;
            if (rgn_valid !== 0 || de_valid !== 0)
                fail("status or micro-ops offered while reset is asserted");
            repeat (1 + rnd(3)) @(posedge clk);
            harness_reset();
            dec_q.delete();
            form_group();
            drive_ib();
            #0.2 rst_n = 1;
            cov_reset++;
            next_reset = cycle + 500 + rnd(1500);
            if (next_reset > drain_at) next_reset = -1;
        end
    end

    // drained: every surviving region reported and the pool empty
    if (errors == 0) begin
        foreach (region_order[k])
            if (!regions[region_order[k]].sent) begin
                fail($sformatf("region of tag %0d never reported", regions[region_order[k]].tag));
                break;
            end
        if (dut.u_tag.lv_head_q !== dut.u_tag.lv_tail_q && be_tail == be_head)
            fail("tag pool not empty after the drain");
    end

    $display("COVER shapes=%0d/%0d/%0d/%0d closed=%0d diverged=%0d status=%0d E1=%0d E2=%0d E3=%0d E4=%0d E5=%0d K1=%0d K2=%0d K3=%0d K4=%0d K5=%0d K6=%0d resets=%0d full=%0d dropped=%0d cuts=%0d held=%0d held_jumper=%0d ckpt_wait=%0d hold_ends=%0d/%0d/%0d young_flush=%0d",
             cov_shape[0], cov_shape[1], cov_shape[2], cov_shape[3], cov_closed, cov_diverged, cov_status,
             cov_rule[1], cov_rule[2], cov_rule[3], cov_rule[4], cov_rule[5], cov_check[1], cov_check[2],
             cov_check[3], cov_check[4], cov_check[5], cov_check[6], cov_reset, cov_full_wait, cov_drop,
             cov_cut, cov_hold, cov_hold_jumper, cov_stall_ckpt, cov_hold_end[1], cov_hold_end[2], cov_hold_end[3],
             cov_hold_young);
    if (errors == 0 && mode != "plain") begin
        if (cov_closed < 20 || cov_diverged < 10 || cov_status < 20)
            fail("fewer than 20 closed, 10 diverged regions or 20 statuses");
        else if ((mode == "err" || mode == "dir") && (cov_rule[2] == 0 || cov_rule[3] == 0 || cov_rule[4] == 0 || cov_rule[5] == 0 ||
                 cov_check[1] == 0 || cov_check[2] == 0 || cov_check[3] == 0 || cov_check[4] == 0 ||
                 cov_check[5] == 0 || cov_check[6] == 0))
            fail("an end rule or a check was never reached");
        else if (cov_cut == 0 || cov_hold_jumper == 0)
            fail("no limit cut, or no jumper flag held behind a diverged guard");
        else if (mode == "flush" && (cov_hold_end[2] == 0 || cov_hold_end[3] == 0 || cov_hold_young == 0))
            fail("no hold ended by an older flush or a redirect, or kept through a younger flush");
        else if (mode == "rst" && cov_reset == 0)
            fail("no reset");
        else if (mode == "bp" && cov_full_wait == 0)
            fail("the tag pool was never full");
        else if (mode == "flush" && cov_drop == 0)
            fail("no ended region was dropped by a flush");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first at %s", test_name, errors, first_error);
    $finish;
end

endmodule
