// =============================================================================
// tb_predrgn_tab.sv : predication table against an independent model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_pred.vh"

// =============================================================================
// Settings
// =============================================================================

localparam ENT_N  = 32;
localparam POOL_N = 48;

string  test_name = "unit_predrgn_tab";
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
reg          ctl_pred_en;
reg  [5:0]   ctl_body_max;
reg  [31:0]  thr_allow;
reg          wr_valid;
reg  [63:0]  wr_pc;
reg  [1:0]   wr_type;
reg          wr_backward;
reg  [63:0]  wr_target;
reg  [63:0]  wr_reconv;
reg  [1:0]   wr_size;
wire         new_valid;
wire [4:0]   new_entry;
wire         inv_valid;
wire [4:0]   inv_entry;
reg          trn_valid;
reg  [63:0]  trn_pc;
reg  [17:0]  trn_slot;
reg  [1:0]   trn_cond;
reg  [1:0]   trn_taken;
reg  [15:0]  trn_meta;
reg  [4:0]   rd_entry;
wire [1:0]   rd_type;
wire         rd_back;
wire [63:0]  rd_target;
wire [63:0]  rd_reconv;
wire [1:0]   force_p2;
wire [1:0]   guard_dir_p2;
wire [63:0]  guard_tgt_p2;
wire [1:0]   jcand_p2;
wire [63:0]  jtarget_p2;
wire [1:0]   noshift_p2;
wire [15:0]  meta_p2;
wire         rgn_valid_f1;
wire [4:0]   rgn_entry_f1;
wire         rgn_guard_f1;
wire [3:0]   rgn_goff_f1;
wire         rgn_jumper_f1;
wire [3:0]   rgn_joff_f1;
wire         rgn_adopt_f1;
wire [4:0]   rgn_adopt_lo_f1;
wire [4:0]   rgn_adopt_hi_f1;
wire [63:0]  rgn_reconv_f1;
wire [63:0]  rgn_target_f1;
wire [63:0]  rgn_gpc_f1;
wire         rgn_type3_f1;
wire         rgn_grvc_f1;
wire [127:0] res_pc;
wire [1:0]   res_cond;
wire [1:0]   res_guard;

always #1 clk = ~clk;

lv_pred dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lv_ctl_pred_en       (ctl_pred_en),
    .lv_ctl_body_max      (ctl_body_max),
    .lv_thr_allow         (thr_allow),
    .lv_conv_wr_valid     (wr_valid),
    .lv_conv_wr_pc        (wr_pc),
    .lv_conv_wr_type      (wr_type),
    .lv_conv_wr_backward  (wr_backward),
    .lv_conv_wr_target    (wr_target),
    .lv_conv_wr_reconv    (wr_reconv),
    .lv_conv_wr_size      (wr_size),
    .lv_pred_new_valid    (new_valid),
    .lv_pred_new_entry    (new_entry),
    .lv_pred_inv_valid    (inv_valid),
    .lv_pred_inv_entry    (inv_entry),
    .lv_pred_trn_valid    (trn_valid),
    .lv_pred_trn_pc       (trn_pc),
    .lv_pred_trn_slot     (trn_slot),
    .lv_pred_trn_cond     (trn_cond),
    .lv_pred_trn_taken    (trn_taken),
    .lv_pred_trn_meta     (trn_meta),
    .lv_bp_pc_p0          (64'd0),
    .lv_blk_live_p1       (1'b0),
    .lv_blk_idx_p1        (6'd0),
    .lv_blk_live_p2       (1'b0),
    .lv_blk_upd_p2        (1'b0),
    .lv_blk_final_p2      (1'b0),
    .lv_blk_idx_p2        (6'd0),
    .lv_blk_pc_p2         (64'd0),
    .lv_blk_slot_p2       (18'd0),
    .lv_blk_tgts_p2       (128'd0),
    .lv_bpd_taken_p2      (2'd0),
    .lv_blk_taken_p2      (1'b0),
    .lv_blk_tslot_p2      (1'b0),
    .lv_blk_end_p2        (5'd16),
    .lv_pred_force_p2     (force_p2),
    .lv_pred_guard_dir_p2 (guard_dir_p2),
    .lv_pred_guard_tgt_p2 (guard_tgt_p2),
    .lv_pred_jcand_p2     (jcand_p2),
    .lv_pred_jtarget_p2   (jtarget_p2),
    .lv_pred_noshift_p2   (noshift_p2),
    .lv_pred_meta_p2      (meta_p2),
    .lv_flush_all         (1'b0),
    .lv_pd_valid_f2       (1'b0),
    .lv_pd_idx_f2         (6'd0),
    .lv_pd_off_f2         (4'd0),
    .lv_pd_rvc_f2         (1'b0),
    .lv_pd_jumper_f2      (1'b0),
    .lv_al_idx_f1         (6'd0),
    .lv_rgn_valid_f1      (rgn_valid_f1),
    .lv_rgn_entry_f1      (rgn_entry_f1),
    .lv_rgn_guard_f1      (rgn_guard_f1),
    .lv_rgn_goff_f1       (rgn_goff_f1),
    .lv_rgn_jumper_f1     (rgn_jumper_f1),
    .lv_rgn_joff_f1       (rgn_joff_f1),
    .lv_rgn_adopt_f1      (rgn_adopt_f1),
    .lv_rgn_adopt_lo_f1   (rgn_adopt_lo_f1),
    .lv_rgn_adopt_hi_f1   (rgn_adopt_hi_f1),
    .lv_rgn_reconv_f1     (rgn_reconv_f1),
    .lv_rgn_target_f1     (rgn_target_f1),
    .lv_rgn_gpc_f1        (rgn_gpc_f1),
    .lv_rgn_type3_f1      (rgn_type3_f1),
    .lv_rgn_grvc_f1       (rgn_grvc_f1),
    .lv_pred_rd_entry_de  (rd_entry),
    .lv_pred_rd_type_de   (rd_type),
    .lv_pred_rd_back_de   (rd_back),
    .lv_pred_rd_target_de (rd_target),
    .lv_pred_rd_reconv_de (rd_reconv),
    .lv_dis_valid         (1'b0),
    .lv_dis_ready         (1'b0),
    .lv_dis_slot_valid    (6'd0),
    .lv_dis_pc            (384'd0),
    .lv_dis_cfi           (18'd0),
    .lv_dis_ckpt_valid    (6'd0),
    .lv_dis_ckpt          (4'd0),
    .lv_dis_role          (12'd0),
    .lv_res_ckpt          (8'd0),
    .lv_res_pc            (res_pc),
    .lv_res_cond          (res_cond),
    .lv_res_guard         (res_guard)
);

// =============================================================================
// Reference model
// =============================================================================

typedef struct {
    bit        valid;
    bit [62:0] pc;
    bit [62:0] target;
    bit [62:0] reconv;
    bit [1:0]  ctype;
    bit        back;
    bit [1:0]  size;
    int        conf;
} entry_t;

typedef struct {
    bit        valid;
    bit [63:0] pc;
    bit [1:0]  ctype;
    bit        back;
    bit [63:0] target;
    bit [63:0] reconv;
    bit [1:0]  size;
} write_t;

typedef struct {
    bit        valid;
    bit [63:0] pc;
    bit [17:0] slot;
    bit [1:0]  cond;
    bit [1:0]  taken;
    bit [15:0] meta;
} block_t;

entry_t m_tab[ENT_N];
bit [15:0] m_lfsr;
int        m_repl;

// Pipeline of the model, named by the cycle the value belongs to
write_t m_wr_q;
block_t m_trn_q;
bit     m_upd_valid[2];
int     m_upd_entry[2];
bit     m_upd_inc[2];
bit     m_upd_dec[2];
bit     m_new_valid;
int     m_new_entry;
bit     m_inv_valid;
int     m_inv_entry;
bit [31:0] m_mask;
bit [31:0] m_learn;

// Cover counts
int cov_order[5];
int cov_event_mis;
int cov_event_dec;
int cov_event_keep;
int cov_two_events;
int cov_sat_hi;
int cov_sat_lo;
int cov_wr_on_trained;
int cov_inv;
int cov_stale;
int cov_reset;

function automatic int draw_k(input bit [1:0] size);
    case (size)
        2'd0: return LV_PRED_DRAW_K0;
        2'd1: return LV_PRED_DRAW_K1;
        2'd2: return LV_PRED_DRAW_K2;
        default: return LV_PRED_DRAW_K3;
    endcase
endfunction

function automatic bit [15:0] lfsr_next(input bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
endfunction

task automatic model_reset();
    for (int e = 0; e < ENT_N; e++) begin
        m_tab[e] = '{default: 0};
    end
    m_lfsr = LV_PRED_LFSR_SEED;
    m_repl = 0;
    m_wr_q = '{default: 0};
    m_trn_q = '{default: 0};
    m_upd_valid = '{0, 0};
    m_new_valid = 0;
    m_inv_valid = 0;
    m_mask = 0;
    m_learn = 0;
endtask

// One clock edge of the model: the state seen in the next cycle
task automatic model_step(input bit wr_in, input write_t wr_new, input bit trn_in, input block_t trn_new);
    entry_t    prior[ENT_N];
    bit        ev_valid[2];
    int        ev_entry[2];
    bit        ev_inc[2];
    bit        ev_dec[2];
    bit [31:0] mask;
    bit [31:0] learn;
    bit [31:0] written;
    int        chosen;
    int        order;

    prior = m_tab;
    mask = 0;
    learn = 0;
    written = 0;
    m_inv_valid = 0;

    // training cycle: events against the table before this cycle's write
    ev_valid = '{0, 0};
    if (m_trn_q.valid) begin
        int nev = 0;
        for (int s = 0; s < 2; s++) begin
            bit [8:0]  sd   = m_trn_q.slot[s*9 +: 9];
            bit [7:0]  sm   = m_trn_q.meta[s*8 +: 8];
            int        e    = sm[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO];
            bit [63:0] spc  = m_trn_q.pc + 64'(2 * sd[LV_SI_OFF_HI:LV_SI_OFF_LO]);
            if (m_trn_q.cond[s] && sm[LV_PRED_SM_HIT]) begin
                if (prior[e].valid && prior[e].pc == spc[63:1]) begin
                    bit ok = m_lfsr[7:0] < draw_k(prior[e].size);
                    m_lfsr = lfsr_next(m_lfsr);
                    ev_valid[s] = 1;
                    ev_entry[s] = e;
                    ev_inc[s] = sm[LV_PRED_SM_DIR] != m_trn_q.taken[s];
                    ev_dec[s] = !ev_inc[s] && ok;
                    nev++;
                    if (ev_inc[s]) cov_event_mis++;
                    else if (ok) cov_event_dec++;
                    else cov_event_keep++;
                end else begin
                    cov_stale++;
                end
            end
            if (m_trn_q.cond[s] && sm[LV_PRED_SM_GUARD] && !m_inv_valid) begin
                m_inv_valid = 1;
                cov_inv++;
            end
        end
        if (nev == 2) cov_two_events++;
    end

    // counters of the previous training cycle are written at this edge
    for (int s = 0; s < 2; s++) begin
        if (m_upd_valid[s]) begin
            int e = m_upd_entry[s];
            if (m_upd_inc[s]) begin
                if (m_tab[e].conf == LV_PRED_CONF_MAX) cov_sat_hi++;
                else m_tab[e].conf++;
            end else if (m_upd_dec[s]) begin
                if (m_tab[e].conf == 0) cov_sat_lo++;
                else m_tab[e].conf--;
            end
            mask[e] = 1;
        end
    end

    // learner write applied in this cycle
    m_new_valid = 0;
    if (m_wr_q.valid) begin
        chosen = -1;
        order = 0;
        for (int e = 0; e < ENT_N; e++) begin
            if (chosen < 0 && prior[e].valid && prior[e].pc == m_wr_q.pc[63:1]) begin
                chosen = e;
                order = 1;
            end
        end
        for (int e = 0; e < ENT_N; e++) begin
            if (chosen < 0 && !prior[e].valid) begin
                chosen = e;
                order = 2;
            end
        end
        for (int k = 0; k < ENT_N; k++) begin
            int e = (m_repl + k) % ENT_N;
            if (chosen < 0 && prior[e].conf < LV_PRED_CONF_HALF) begin
                chosen = e;
                order = 3;
            end
        end
        if (chosen < 0) begin
            chosen = m_repl;
            order = 4;
        end
        cov_order[order]++;
        m_tab[chosen].target = m_wr_q.target[63:1];
        m_tab[chosen].reconv = m_wr_q.reconv[63:1];
        m_tab[chosen].ctype  = m_wr_q.ctype;
        m_tab[chosen].back   = m_wr_q.back;
        m_tab[chosen].size   = m_wr_q.size;
        if (order != 1) begin
            m_tab[chosen].valid = 1;
            m_tab[chosen].pc    = m_wr_q.pc[63:1];
            m_tab[chosen].conf  = 0;
            m_new_valid = 1;
            m_new_entry = chosen;
            written[chosen] = 1;
            if (ev_valid[0] && ev_entry[0] == chosen || ev_valid[1] && ev_entry[1] == chosen)
                cov_wr_on_trained++;
        end
        if (order >= 3) m_repl = (chosen + 1) % ENT_N;
        mask[chosen] = 1;
        learn[chosen] = 1;
    end

    // a replacing write outranks the pending counter update of its entry
    for (int s = 0; s < 2; s++) begin
        m_upd_valid[s] = ev_valid[s] && !written[ev_entry[s]];
        m_upd_entry[s] = ev_entry[s];
        m_upd_inc[s]   = ev_inc[s];
        m_upd_dec[s]   = ev_dec[s];
    end

    m_mask  = mask;
    m_learn = learn;
    m_wr_q  = wr_in ? wr_new : '{default: 0};
    m_trn_q = trn_in ? trn_new : '{default: 0};
endtask

// =============================================================================
// Checks
// =============================================================================

task automatic fail(input string msg);
    errors++;
    if (first_error == "") first_error = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
endtask

task automatic check_cycle();
    // involvement is raised in the training cycle itself
    m_inv_valid = 0;
    for (int s = 0; s < 2; s++) begin
        bit [7:0] sm = m_trn_q.meta[s*8 +: 8];
        if (m_trn_q.valid && m_trn_q.cond[s] && sm[LV_PRED_SM_GUARD] && !m_inv_valid) begin
            m_inv_valid = 1;
            m_inv_entry = sm[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO];
        end
    end
    for (int e = 0; e < ENT_N; e++) begin
        if (dut.u_table.lv_tab_valid_q[e] !== m_tab[e].valid)
            fail($sformatf("entry %0d valid %b, model %b", e, dut.u_table.lv_tab_valid_q[e], m_tab[e].valid));
        if (m_tab[e].valid) begin
            if (dut.u_table.lv_tab_pc_q[e] !== m_tab[e].pc)
                fail($sformatf("entry %0d guard PC %h, model %h", e, {dut.u_table.lv_tab_pc_q[e], 1'b0}, {m_tab[e].pc, 1'b0}));
            if (dut.u_table.lv_tab_target_q[e] !== m_tab[e].target)
                fail($sformatf("entry %0d target differs", e));
            if (dut.u_table.lv_tab_reconv_q[e] !== m_tab[e].reconv)
                fail($sformatf("entry %0d reconvergence differs", e));
            if (dut.u_table.lv_tab_type_q[e] !== m_tab[e].ctype || dut.u_table.lv_tab_back_q[e] !== m_tab[e].back)
                fail($sformatf("entry %0d type or backward flag differs", e));
            if (dut.u_table.lv_tab_size_q[e] !== m_tab[e].size)
                fail($sformatf("entry %0d size code differs", e));
            if (dut.u_table.lv_tab_conf_q[e] !== 6'(m_tab[e].conf))
                fail($sformatf("entry %0d confidence %0d, model %0d", e, dut.u_table.lv_tab_conf_q[e], m_tab[e].conf));
        end
    end
    if (dut.u_table.lv_lfsr_q !== m_lfsr)
        fail($sformatf("LFSR %h, model %h", dut.u_table.lv_lfsr_q, m_lfsr));
    if (dut.u_table.lv_repl_q !== 5'(m_repl))
        fail($sformatf("replacement pointer %0d, model %0d", dut.u_table.lv_repl_q, m_repl));
    if (dut.u_table.lv_obs_mask_q !== m_mask)
        fail($sformatf("written mask %h, model %h", dut.u_table.lv_obs_mask_q, m_mask));
    if (dut.u_table.lv_obs_learn_q !== m_learn)
        fail($sformatf("learner mask %h, model %h", dut.u_table.lv_obs_learn_q, m_learn));
    if (new_valid !== m_new_valid || m_new_valid && new_entry !== 5'(m_new_entry))
        fail($sformatf("new entry %b/%0d, model %b/%0d", new_valid, new_entry, m_new_valid, m_new_entry));
    if (inv_valid !== m_inv_valid || m_inv_valid && inv_entry !== 5'(m_inv_entry))
        fail($sformatf("involvement %b/%0d, model %b/%0d", inv_valid, inv_entry, m_inv_valid, m_inv_entry));
    if (m_tab[rd_entry].valid) begin
        if (rd_type !== m_tab[rd_entry].ctype || rd_back !== m_tab[rd_entry].back ||
            rd_target[63:1] !== m_tab[rd_entry].target || rd_reconv[63:1] !== m_tab[rd_entry].reconv)
            fail($sformatf("descriptor read of entry %0d differs", rd_entry));
    end
endtask

// =============================================================================
// Stimulus
// =============================================================================

bit [63:0] pool[POOL_N];
int        mis_pct;
int        wr_pct;
int        trn_pct;
bit        hot;

task automatic draw_write(output bit valid, output write_t w);
    valid = pct(wr_pct);
    w.valid  = valid;
    w.pc     = hot ? {m_tab[rnd(ENT_N)].pc, 1'b0} : pool[rnd(POOL_N)];
    w.ctype  = 2'(1 + rnd(3));
    w.back   = pct(15);
    w.target = {rnd64()[63:1], 1'b0};
    w.reconv = {rnd64()[63:1], 1'b0};
    w.size   = 2'(rnd(4));
endtask

// A block around one or two learned guards, sometimes with a stale index
task automatic draw_block(output bit valid, output block_t b);
    int        e0;
    int        off0;
    int        off1;
    bit [63:0] start;
    valid = pct(trn_pct);
    b = '{default: 0};
    b.valid = valid;
    e0 = rnd(ENT_N);
    off0 = rnd(12);
    start = pct(90) ? {m_tab[e0].pc, 1'b0} - 64'(2 * off0) : pool[rnd(POOL_N)] - 64'(2 * off0);
    off1 = off0 + 1 + rnd(15 - off0);
    b.pc = start;
    b.slot[8:0]  = {1'b1, 4'(off0), LV_CFI_BR, 1'b0};
    b.slot[17:9] = {1'b1, 4'(off1), pct(80) ? LV_CFI_BR : LV_CFI_JAL, 1'b0};
    b.cond  = {pct(70), pct(90)};
    b.taken = 2'(rnd(4));
    for (int s = 0; s < 2; s++) begin
        bit [63:0] spc = start + 64'(2 * (s ? off1 : off0));
        int        e   = pct(95) ? e0 : rnd(ENT_N);
        for (int k = 0; k < ENT_N; k++)
            if (m_tab[k].valid && m_tab[k].pc == spc[63:1] && pct(95)) e = k;
        b.meta[s*8 +: 8] = {pct(20), pct(mis_pct) ? ~b.taken[s] : b.taken[s], 5'(e), pct(85)};
    end
endtask

task automatic drive(input bit wv, input write_t w, input bit tv, input block_t b);
    wr_valid    = wv;
    wr_pc       = w.pc;
    wr_type     = w.ctype;
    wr_backward = w.back;
    wr_target   = w.target;
    wr_reconv   = w.reconv;
    wr_size     = w.size;
    trn_valid   = tv;
    trn_pc      = b.pc;
    trn_slot    = b.slot;
    trn_cond    = b.cond;
    trn_taken   = b.taken;
    trn_meta    = b.meta;
endtask

// =============================================================================
// Main loop
// =============================================================================

initial begin
    bit     wv;
    bit     tv;
    write_t w;
    block_t b;
    longint next_reset;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("trace=%d", trace));
    rng_state = 64'h9E3779B97F4A7C15 ^ 64'(seed) * 64'hBF58476D1CE4E5B9;
    if (rng_state == 0) rng_state = 1;

    // guards cluster in a few blocks so two can share a block
    for (int i = 0; i < POOL_N; i++)
        pool[i] = 64'h0000_0040_0000_0000 + 64'(32 * (i / 4)) * 64'h101 + 64'(2 * rnd(16));

    ctl_pred_en  = 0;
    ctl_body_max = 6'd16;
    thr_allow    = '1;
    rd_entry     = 0;
    drive(0, '{default: 0}, 0, '{default: 0});
    mis_pct = 60;
    wr_pct  = mode == "wr" ? 50 : 10;
    trn_pct = 70;
    next_reset = mode == "rst" ? 300 + rnd(2000) : -1;

    model_reset();
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1;

    while (cycle < cycles && errors < 200) begin
        // phases that push the counters up and down
        case ((cycle / 1500) % 4)
            0: begin mis_pct = 65; hot = 0; end
            1, 2: begin mis_pct = 97; hot = 1; end
            default: begin mis_pct = 5; hot = 0; end
        endcase

        draw_write(wv, w);
        draw_block(tv, b);
        // a transfer is offered in the first cycle after every reset
        if (cycle == 0) begin
            wv = 1;
            w.valid = 1;
        end
        drive(wv, w, tv, b);
        rd_entry = 5'(rnd(ENT_N));

        #0.5;
        check_cycle();

        @(posedge clk);
        model_step(wv, w, tv, b);
        #0.2;
        cycle++;

        if (cycle == next_reset) begin
            rst_n = 0;
            drive(0, '{default: 0}, 0, '{default: 0});
            #0.3;
            if (dut.u_table.lv_tab_valid_q !== 0 || dut.u_table.lv_lfsr_q !== LV_PRED_LFSR_SEED ||
                dut.u_table.lv_repl_q !== 0 || new_valid !== 0 || inv_valid !== 0)
                fail("state not cleared while reset is asserted");
            repeat (1 + rnd(3)) @(posedge clk);
            #0.2 rst_n = 1;
            model_reset();
            cov_reset++;
            next_reset = cycle + 300 + rnd(2000);
        end
    end

    $display("COVER order1=%0d order2=%0d order3=%0d order4=%0d mis=%0d dec=%0d keep=%0d two=%0d sat_hi=%0d sat_lo=%0d wr_on_trained=%0d inv=%0d stale=%0d resets=%0d",
             cov_order[1], cov_order[2], cov_order[3], cov_order[4], cov_event_mis, cov_event_dec,
             cov_event_keep, cov_two_events, cov_sat_hi, cov_sat_lo, cov_wr_on_trained, cov_inv,
             cov_stale, cov_reset);
    if (errors == 0) begin
        if (cov_order[1] == 0 || cov_order[2] == 0 || cov_order[3] == 0 || mode != "rst" && cov_order[4] == 0)
            fail("a replacement order was never reached");
        else if (cov_event_dec == 0 || cov_event_keep == 0 || cov_two_events == 0 || cov_sat_hi == 0 || cov_sat_lo == 0)
            fail("a training outcome was never reached");
        else if (cov_inv == 0 || cov_stale == 0)
            fail("no involvement pulse or no stale match");
        else if (mode == "rst" && cov_reset == 0)
            fail("no reset");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first at %s", test_name, errors, first_error);
    $finish;
end

endmodule
