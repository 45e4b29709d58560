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

// Values of the predication chapter, kept apart from the design's include file
localparam int        SPEC_K[4]      = '{14, 30, 48, 69};
localparam bit [15:0] SPEC_SEED      = 16'hACE1;
localparam int        SPEC_CONF_HALF = 32;
localparam int        SPEC_CONF_MAX  = 63;
localparam int        SPEC_SLACK     = 8;
localparam int        SPEC_CNT_MAX   = 127;

string  test_name = "unit_predrgn_tab";
string  mode      = "mix";
int     seed      = 1;
longint cycles    = 20000;
longint cycle     = 0;
int     errors    = 0;
string  first_error = "";
bit     trace     = 0;
longint trace_from = 0;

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
wire         gmoved_p2;
wire         jmoved_p2;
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
reg  [63:0]  bp_pc_p0;
reg          blk_live_p1;
reg  [5:0]   blk_idx_p1;
reg          blk_live_p2;
reg          blk_upd_p2;
reg          blk_final_p2;
reg  [17:0]  blk_slot_p1;
reg  [127:0] blk_tgts_p1;
reg  [63:0]  blk_target_p1;
reg  [1:0]   bpd_taken_p2;
reg          blk_taken_p2;
reg          blk_tslot_p2;
reg  [4:0]   blk_end_p2;
reg          flush_all;
reg  [5:0]   al_idx_f1;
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
    .lv_pred_flush_avoid  (),
    .lv_pred_trn_valid    (trn_valid),
    .lv_pred_trn_pc       (trn_pc),
    .lv_pred_trn_slot     (trn_slot),
    .lv_pred_trn_cond     (trn_cond),
    .lv_pred_trn_taken    (trn_taken),
    .lv_pred_trn_meta     (trn_meta),
    .lv_tq_head           (7'd0),
    .lv_r2_tq_new         (6'd0),
    .lv_r2_tq_idx         (36'd0),
    .lv_bp_pc_p0          (bp_pc_p0),
    .lv_blk_live_p1       (blk_live_p1),
    .lv_blk_idx_p1        (blk_idx_p1),
    .lv_blk_slot_p1       (blk_slot_p1),
    .lv_blk_tgts_p1       (blk_tgts_p1),
    .lv_blk_target_p1     (blk_target_p1),
    .lv_blk_live_p2       (blk_live_p2),
    .lv_blk_upd_p2        (blk_upd_p2),
    .lv_blk_final_p2      (blk_final_p2),
    .lv_bpd_taken_p2      (bpd_taken_p2),
    .lv_blk_taken_p2      (blk_taken_p2),
    .lv_blk_tslot_p2      (blk_tslot_p2),
    .lv_blk_end_p2        (blk_end_p2),
    .lv_pred_force_p2     (force_p2),
    .lv_pred_guard_dir_p2 (guard_dir_p2),
    .lv_pred_guard_tgt_p2 (guard_tgt_p2),
    .lv_pred_jcand_p2     (jcand_p2),
    .lv_pred_jtarget_p2   (jtarget_p2),
    .lv_pred_gmoved_p2    (gmoved_p2),
    .lv_pred_jmoved_p2    (jmoved_p2),
    .lv_pred_noshift_p2   (noshift_p2),
    .lv_pred_meta_p2      (meta_p2),
    .lv_flush_all         (flush_all),
    .lv_pd_valid_f2       (1'b0),
    .lv_pd_idx_f2         (6'd0),
    .lv_pd_off_f2         (4'd0),
    .lv_pd_rvc_f2         (1'b0),
    .lv_pd_jumper_f2      (1'b0),
    .lv_al_idx_f1         (al_idx_f1),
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
    .lv_pred_rd_entry_ib  (rd_entry),
    .lv_pred_rd_type_ib   (rd_type),
    .lv_pred_rd_back_ib   (rd_back),
    .lv_pred_rd_target_ib (rd_target),
    .lv_pred_rd_reconv_ib (rd_reconv),
    .lv_dis_valid         (1'b0),
    .lv_dis_ready         (1'b0),
    .lv_dis_slot_valid    (6'd0),
    .lv_dis_pc            (384'd0),
    .lv_dis_cfi           (18'd0),
    .lv_dis_ckpt_valid    (6'd0),
    .lv_dis_ckpt          (4'd0),
    .lv_dis_role          (12'd0),
    .lv_dis_tq_valid      (6'd0),
    .lv_bred_valid        (1'b0),
    .lv_res_valid         (2'b00),
    .lv_res_ckpt          (8'd0),
    .lv_res_tq_idx        (12'd0),
    .lv_res_mispredict    (2'b00),
    .lv_res_diverged      (2'b00),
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
int        m_wr_entry;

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
    return SPEC_K[size];
endfunction

function automatic bit [15:0] lfsr_next(input bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
endfunction

task automatic model_reset();
    for (int e = 0; e < ENT_N; e++) begin
        m_tab[e] = '{default: 0};
    end
    m_lfsr = SPEC_SEED;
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
                if (m_tab[e].conf == SPEC_CONF_MAX) cov_sat_hi++;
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
    m_wr_entry = -1;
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
            if (chosen < 0 && prior[e].conf < SPEC_CONF_HALF) begin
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
        m_wr_entry = chosen;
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
    if (errors <= 50) $display("ERROR cycle %0d: %s", cycle, msg);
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
    w.pc     = pool[rnd(POOL_N)];
    if (hot) begin
        int e = rnd(ENT_N);
        if (m_tab[e].valid) w.pc = {m_tab[e].pc, 1'b0};
    end
    w.ctype  = 2'(1 + rnd(3));
    w.back   = pct(15);
    // shapes of the convergence types, some with unrelated addresses
    w.target = w.pc + 64'(8 + 2 * rnd(24));
    case (w.ctype)
        LV_CONV_TYPE1: w.reconv = w.target;
        LV_CONV_TYPE2: w.reconv = w.target + 64'(4 + 2 * rnd(24));
        default: w.reconv = w.pc + 64'(4 + 2 * rnd(int'(w.target - w.pc) / 2 - 2));
    endcase
    if (w.back) begin
        w.target = w.pc - 64'(4 + 2 * rnd(40));
        w.reconv = w.pc + (pct(50) ? 64'd2 : 64'd4);
    end
    if (pct(5)) w.target = {rnd64()[63:1], 1'b0};
    if (pct(5)) w.reconv = {rnd64()[63:1], 1'b0};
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
// Prediction pipeline model
// =============================================================================

typedef struct {
    bit        live;
    bit [63:0] pc;
    int        idx;
    bit [17:0] slot;
    bit [127:0] tgts;
    bit [1:0]  bpd;
    bit        upd;
    bit        final_ok;
    bit        inblk[ENT_N];
    int        off[ENT_N];
    bit        apply[ENT_N];
} pblk_t;

typedef struct {
    bit        open;
    int        entry;
    bit        other;
    bit        back;
    bit [1:0]  ctype;
    bit [63:0] target;
    bit [63:0] reconv;
    bit [63:0] ostart;
    int        count;
} rgn_t;

typedef struct {
    bit valid;
    int entry;
    bit guard;
    int goff;
    bit jumper;
    int joff;
} ftqr_t;

pblk_t p0b;
bit    p2_on;
int    flush_pct;
int    p2_hist[64];
int    p2_hist_w;
int    p2_hist_n;
bit    f1_ok[48];
pblk_t p1b;
pblk_t p2b;
rgn_t  m_rg;
rgn_t  rg_start;
rgn_t  rg_apply;
ftqr_t m_ftq[48];
int    blk_seq;
int    idx_hist[64];

// Expected p2 outputs of the current cycle
bit [1:0]  e_force;
bit [1:0]  e_dir;
bit [63:0] e_gtgt;
bit [1:0]  e_noshift;
bit [1:0]  e_hit;
int        e_entry[2];
int        e_guard_slot;
bit        e_taken;
int        e_tslot;
int        e_end;

int cov_open[4];
int cov_close_r;
int cov_close_cnt;
int cov_jumper;
int cov_back_again;
int cov_wr_close;
int cov_flush_open;
int cov_straddle;
int cov_blocked_open;
int cov_no_allow;
int cov_killed;
int cov_f1;
int cov_resync;
int dir_idx = 40;
int wr_pending = -1;
bit first_after_reset = 1;
bit jc_unsettled;
bit resync;

function automatic int fall_len(input bit [63:0] pc);
    int to_page = (4096 - int'(pc[11:0])) / 2;
    return to_page < 16 ? to_page : 16;
endfunction

function automatic bit [8:0] sd(input pblk_t b, input int s);
    return b.slot[s*9 +: 9];
endfunction

function automatic int soff(input pblk_t b, input int s);
    bit [8:0] d = b.slot[s*9 +: 9];
    return int'(d[LV_SI_OFF_HI:LV_SI_OFF_LO]);
endfunction

function automatic bit [2:0] scfi(input pblk_t b, input int s);
    bit [8:0] d = b.slot[s*9 +: 9];
    return d[LV_SI_CFI_HI:LV_SI_CFI_LO];
endfunction

function automatic bit straddles(input pblk_t b, input int s);
    bit [8:0] d = b.slot[s*9 +: 9];
    return !d[LV_SI_RVC] && soff(b, s) == fall_len(b.pc) - 1;
endfunction

// A straddling guard is predicated only in a block of 16 halfwords
function automatic bit guard_cut(input pblk_t b, input int s);
    return straddles(b, s) && fall_len(b.pc) < 16;
endfunction

task automatic p0_match(inout pblk_t b);
    for (int e = 0; e < ENT_N; e++) begin
        bit [63:0] gpc = {m_tab[e].pc, 1'b0};
        bit [63:0] diff = gpc - b.pc;
        b.inblk[e] = m_tab[e].valid && gpc >= b.pc && diff < 64'd32;
        b.off[e]   = int'(diff[4:1]);
        b.apply[e] = 0;
    end
endtask

task automatic p1_sample(inout pblk_t b);
    for (int e = 0; e < ENT_N; e++)
        b.apply[e] = m_tab[e].conf >= SPEC_CONF_HALF && thr_allow[e] && ctl_pred_en;
endtask

// Guard choice and overrides of the p2 block, against the region state at its start
task automatic p2_eval();
    bit open_before;
    e_force = 0;
    e_dir = 0;
    e_gtgt = 0;
    e_noshift = 0;
    e_hit = 0;
    e_guard_slot = -1;
    open_before = m_rg.open;
    for (int s = 0; s < 2; s++) begin
        bit [8:0] d = sd(p2b, s);
        bit       reached;
        e_entry[s] = -1;
        for (int e = 0; e < ENT_N; e++)
            if (p2b.inblk[e] && p2b.off[e] == soff(p2b, s) && d[LV_SI_VALID] && scfi(p2b, s) == LV_CFI_BR) begin
                e_hit[s] = 1;
                e_entry[s] = e;
            end
        if (!p2b.live) continue;

        // slot 1 is reached when slot 0 does not end the block
        reached = 1;
        if (s == 1) begin
            bit [8:0] d0 = sd(p2b, 0);
            if (d0[LV_SI_VALID]) begin
                if (e_force[0]) reached = !e_dir[0];
                else reached = scfi(p2b, 0) == LV_CFI_BR && !p2b.bpd[0];
            end
        end
        if (!e_hit[s]) continue;

        // the open backward region's own guard again
        if (m_rg.open && m_rg.back && m_rg.entry == e_entry[s]) begin
            e_force[s] = 1;
            e_dir[s] = 0;
            cov_back_again++;
            continue;
        end

        if (e_guard_slot < 0 && !open_before && reached && p2b.upd && p2b.final_ok &&
            p2b.apply[e_entry[s]] && !guard_cut(p2b, s)) begin
            int e = e_entry[s];
            if (straddles(p2b, s)) cov_straddle++;
            e_guard_slot = s;
            e_force[s] = 1;
            e_dir[s] = m_tab[e].back || m_tab[e].ctype == LV_CONV_TYPE3;
            e_noshift[s] = 1;
            if (e_dir[s]) e_gtgt = {m_tab[e].target, 1'b0};
            open_before = 1;
        end else begin
            if (open_before && !m_rg.open) cov_blocked_open++;
            if (!p2b.apply[e_entry[s]]) cov_no_allow++;
        end
    end

    // final prediction of the FTQ
    e_taken = 0;
    e_tslot = 0;
    e_end = fall_len(p2b.pc);
    for (int s = 0; s < 2; s++) begin
        bit [8:0] d = sd(p2b, s);
        bit       tk;
        if (!d[LV_SI_VALID] || e_taken) continue;
        tk = e_force[s] ? e_dir[s] : (scfi(p2b, s) == LV_CFI_BR ? p2b.bpd[s] : 1'b1);
        if (tk) begin
            e_taken = 1;
            e_tslot = s;
            e_end = soff(p2b, s) + (d[LV_SI_RVC] ? 1 : 2);
        end
    end
endtask

// Region register and FTQ fields after the p2 block
task automatic p2_update(output bit jc_exp, output bit [63:0] jt_exp);
    ftqr_t     f;
    bit [63:0] rstart;
    bit [63:0] rend;
    bit        jumper_here;
    int        limit;

    jc_exp = 0;
    jt_exp = 0;
    f = '{default: 0};
    rstart = p2b.pc;
    jumper_here = 0;

    if (e_guard_slot >= 0) begin
        int        e = e_entry[e_guard_slot];
        bit [8:0]  d = sd(p2b, e_guard_slot);
        bit [63:0] gpc = p2b.pc + 64'(2 * soff(p2b, e_guard_slot));
        bit [63:0] ft = gpc + (d[LV_SI_RVC] ? 64'd2 : 64'd4);
        m_rg.open   = 1;
        m_rg.entry  = e;
        m_rg.other  = 0;
        m_rg.back   = m_tab[e].back;
        m_rg.ctype  = m_tab[e].ctype;
        m_rg.target = {m_tab[e].target, 1'b0};
        m_rg.reconv = {m_tab[e].reconv, 1'b0};
        m_rg.ostart = m_tab[e].ctype == LV_CONV_TYPE3 ? ft : {m_tab[e].target, 1'b0};
        m_rg.count  = 0;
        rstart = ft;
        f.guard = 1;
        f.goff = soff(p2b, e_guard_slot);
        cov_open[m_rg.back ? 0 : m_rg.ctype]++;
    end

    if (m_rg.open) begin
        f.valid = 1;
        f.entry = m_rg.entry;

        // jumper: the ending slot of a type 2 or 3 region without one, in a block still
        // open to override
        if (p2b.final_ok && !m_rg.back && (m_rg.ctype == LV_CONV_TYPE2 || m_rg.ctype == LV_CONV_TYPE3) && !m_rg.other && e_taken) begin
            int s = e_tslot;
            if ((scfi(p2b, s) == LV_CFI_JAL || scfi(p2b, s) == LV_CFI_BR) &&
                p2b.tgts[s*64 +: 64] == m_rg.reconv && !straddles(p2b, s) &&
                (e_guard_slot < 0 || s > e_guard_slot)) begin
                jc_exp = 1;
                jt_exp = m_rg.ostart;
                jumper_here = 1;
                m_rg.other = 1;
                f.jumper = 1;
                f.joff = soff(p2b, s);
                cov_jumper++;
            end
        end

        rend = p2b.pc + 64'(2 * e_end);

        // R before the jumper in the jumper's own block is not settled by the chapter, so
        // the testbench flushes and skips that block's fields
        if (jumper_here && m_rg.reconv >= rstart && m_rg.reconv < rend) begin
            resync = 1;
            cov_resync++;
        end

        // likewise R in the second half of a straddling taken slot
        if (m_rg.reconv >= p2b.pc + 64'(2 * fall_len(p2b.pc)) && m_rg.reconv < rend) begin
            resync = 1;
            cov_resync++;
        end
        if (rend > rstart) m_rg.count += int'((rend - rstart) / 2);
        if (m_rg.count > SPEC_CNT_MAX) m_rg.count = SPEC_CNT_MAX;
        limit = 2 * (int'(ctl_body_max) + SPEC_SLACK);
        if (m_rg.reconv >= rstart && m_rg.reconv < rend && !jumper_here) begin
            m_rg.open = 0;
            cov_close_r++;
        end else if (m_rg.count > limit) begin
            m_rg.open = 0;
            cov_close_cnt++;

            // a jumper in the block that reaches the count limit is not settled either
            if (jumper_here) begin
                jc_unsettled = 1;
                resync = 1;
                cov_resync++;
            end
        end
    end
    m_ftq[p2b.idx] = f;
    if (resync) f1_ok[p2b.idx] = 0;
endtask

// The FTQ drops every p2 output of a block whose update is cancelled
task automatic check_p2();
    bit [7:0] m;
    if (!p2b.live && p2b.upd && force_p2 !== 2'b00)
        fail($sformatf("p2 block %h is not live and has force %b", p2b.pc, force_p2));
    if (!p2b.live || !p2b.upd) return;
    if (force_p2 !== e_force)
        fail($sformatf("p2 block %h: force %b, model %b", p2b.pc, force_p2, e_force));
    for (int s = 0; s < 2; s++) begin
        m = meta_p2[s*8 +: 8];
        if (e_force[s] && guard_dir_p2[s] !== e_dir[s])
            fail($sformatf("p2 block %h slot %0d: forced direction %b, model %b", p2b.pc, s, guard_dir_p2[s], e_dir[s]));
        if (m[LV_PRED_SM_HIT] !== e_hit[s] || e_hit[s] && m[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO] !== 5'(e_entry[s]))
            fail($sformatf("p2 block %h slot %0d: match %b/%0d, model %b/%0d", p2b.pc, s, m[LV_PRED_SM_HIT],
                           m[LV_PRED_SM_ENTRY_HI:LV_PRED_SM_ENTRY_LO], e_hit[s], e_entry[s]));
        if (e_hit[s] && m[LV_PRED_SM_DIR] !== p2b.bpd[s])
            fail($sformatf("p2 block %h slot %0d: stored direction differs", p2b.pc, s));
        if (m[LV_PRED_SM_GUARD] !== (e_guard_slot == s))
            fail($sformatf("p2 block %h slot %0d: guard flag %b", p2b.pc, s, m[LV_PRED_SM_GUARD]));
    end
    if (noshift_p2 !== e_noshift)
        fail($sformatf("p2 block %h: no-shift %b, model %b", p2b.pc, noshift_p2, e_noshift));
    if (e_guard_slot >= 0 && e_dir[e_guard_slot] && guard_tgt_p2 !== e_gtgt)
        fail($sformatf("p2 block %h: guard target %h, model %h", p2b.pc, guard_tgt_p2, e_gtgt));
    if (e_guard_slot >= 0 && e_dir[e_guard_slot] && gmoved_p2 !== (e_gtgt != p2b.tgts[63:0]))
        fail($sformatf("p2 block %h: guard target moved %b against p1 target %h", p2b.pc, gmoved_p2, p2b.tgts[63:0]));
endtask

task automatic check_f1();
    ftqr_t f = m_ftq[al_idx_f1];
    cov_f1++;
    if (rgn_valid_f1 !== f.valid)
        fail($sformatf("f1 index %0d: region %b, model %b", al_idx_f1, rgn_valid_f1, f.valid));
    else if (f.valid) begin
        if (rgn_entry_f1 !== 5'(f.entry))
            fail($sformatf("f1 index %0d: entry %0d, model %0d", al_idx_f1, rgn_entry_f1, f.entry));
        if (rgn_guard_f1 !== f.guard || f.guard && rgn_goff_f1 !== 4'(f.goff))
            fail($sformatf("f1 index %0d: guard %b/%0d, model %b/%0d", al_idx_f1, rgn_guard_f1, rgn_goff_f1, f.guard, f.goff));
        if (rgn_jumper_f1 !== f.jumper || f.jumper && rgn_joff_f1 !== 4'(f.joff))
            fail($sformatf("f1 index %0d: jumper %b/%0d, model %b/%0d", al_idx_f1, rgn_jumper_f1, rgn_joff_f1, f.jumper, f.joff));
    end
endtask

task automatic draw_p0(output pblk_t b);
    int        e;
    int        o0;
    int        o1;
    bit [63:0] start;
    b = '{default: 0};
    b.live = pct(85);
    e = rnd(ENT_N);
    o0 = rnd(14);
    case (rnd(10))
        0, 1, 2, 3, 4, 5: start = m_tab[e].valid ? {m_tab[e].pc, 1'b0} - 64'(2 * o0) : pool[rnd(POOL_N)];
        6, 7: start = m_rg.open ? m_rg.reconv - 64'(2 * rnd(16)) : pool[rnd(POOL_N)];
        default: start = pool[rnd(POOL_N)] - 64'(2 * rnd(16));
    endcase
    // a start near the page end shortens the fall-through
    if (pct(5)) start = {start[63:12], 12'hFE0} + 64'(2 * rnd(16));
    b.pc = start;
    if (rnd(10) < 7 && m_tab[e].valid && {m_tab[e].pc, 1'b0} - start < 32) o0 = int'(({m_tab[e].pc, 1'b0} - start) / 2);
    o1 = o0 + 1 + rnd(16 - o0);
    if (o1 > 15) o1 = 15;
    b.slot[8:0] = {pct(90), 4'(o0), pct(85) ? LV_CFI_BR : LV_CFI_JAL, pct(30)};
    if (o1 > o0)
        b.slot[17:9] = {pct(80), 4'(o1), LV_CFI_W'(rnd(4) == 0 ? LV_CFI_BR : (rnd(6) == 0 ? LV_CFI_JALR : LV_CFI_JAL)), pct(30)};
    // no slot lies past the fall-through end of the block
    if (o0 >= fall_len(start)) b.slot[8] = 0;
    if (o1 >= fall_len(start)) b.slot[17] = 0;
    for (int s = 0; s < 2; s++)
        b.tgts[s*64 +: 64] = pct(50) && m_rg.open ? m_rg.reconv : {rnd64()[63:1], 1'b0};
    b.bpd = 2'(rnd(4));
    b.idx = blk_seq % 48;
    blk_seq++;
endtask

task automatic drive_p2();
    bp_pc_p0     = p0b.pc;
    blk_live_p1  = p1b.live;
    blk_idx_p1   = 6'(p1b.idx);
    blk_live_p2  = p2b.live;
    blk_upd_p2   = p2b.upd;
    blk_final_p2 = p2b.final_ok;
    blk_slot_p1  = p1b.slot;
    blk_tgts_p1  = p1b.tgts;
    blk_target_p1 = p1b.tgts[63:0];
    bpd_taken_p2 = p2b.bpd;
endtask


// =============================================================================
// Directed cases
// =============================================================================

// A type 1 guard far from its reconvergence point, trained confident and fetched, then
// blocks that end in a jump before reaching it, so only the count can close the region
localparam [63:0] DIR_GUARD = 64'h0000_0040_0000_1000;
localparam [63:0] DIR_RECONV = 64'h0000_0040_0009_0000;

task automatic directed(inout bit wv, inout write_t w, inout bit tv, inout block_t b);
    int step = int'(cycle % 300);
    wv = 0;
    tv = 0;
    thr_allow = '1;
    ctl_pred_en = 1;
    if (cycle < 300 && step == 0) begin
        wv = 1;
        w = '{valid: 1, pc: DIR_GUARD, ctype: LV_CONV_TYPE1, back: 0, target: DIR_RECONV,
              reconv: DIR_RECONV, size: 0};
    end
    if (cycle < 300 && step >= 2 && step < 60) begin
        tv = 1;
        b = '{default: 0};
        b.valid = 1;
        b.pc = DIR_GUARD;
        b.slot[8:0] = {1'b1, 4'd0, LV_CFI_BR, 1'b0};
        b.cond = 2'b01;
        b.taken = 2'b01;
        b.meta[7:0] = {1'b0, 1'b0, 5'd0, 1'b1};
    end
    p0b.live = 0;
    // one halfword a block after the guard's block, so the close shows the exact limit
    if (step >= 70 && step < 200) begin
        p0b.live = 1;
        p0b.slot = 0;
        p0b.bpd = 0;
        p0b.pc = step == 70 ? DIR_GUARD : 64'h0000_0040_0000_2000 + 64'(32 * (step - 71));
        if (step == 70) p0b.slot[8:0] = {1'b1, 4'd0, LV_CFI_BR, 1'b0};
        else p0b.slot[8:0] = {1'b1, 4'd0, LV_CFI_JAL, 1'b1};
        p0b.idx = (dir_idx + step - 70) % 48;
        p0_match(p0b);
    end
    flush_pct = 0;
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
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("dir_idx=%d", dir_idx));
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
    next_reset = mode == "rst" ? 1500 + rnd(4000) : -1;
    p2_on = mode != "tab";
    flush_pct = mode == "redir" ? 4 : 1;
    ctl_body_max = 6'(8 + rnd(25));
    p0b = '{default: 0};
    p1b = '{default: 0};
    p2b = '{default: 0};
    m_rg = '{default: 0};
    for (int i = 0; i < 48; i++) m_ftq[i] = '{default: 0};

    model_reset();
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1;

    while (cycle < cycles && errors < 200) begin
        bit        jc_exp;
        bit [63:0] jt_exp;
        bit        flush;

        // phases that push the counters up and down
        case ((cycle / 1500) % 4)
            0: begin mis_pct = 65; hot = 0; end
            1, 2: begin mis_pct = 97; hot = 1; end
            default: begin mis_pct = 5; hot = 0; end
        endcase

        draw_write(wv, w);
        draw_block(tv, b);
        // a transfer is offered in the first cycle after every reset
        if (first_after_reset) begin
            wv = 1;
            w.valid = 1;
            first_after_reset = 0;
        end
        drive(wv, w, tv, b);
        rd_entry = 5'(rnd(ENT_N));

        // prediction pipeline
        thr_allow = pct(90) ? '1 : 32'(rnd64());
        ctl_pred_en = pct(97);
        draw_p0(p0b);
        if (!p2_on) p0b.live = 0;
        if (mode == "dir") begin
            directed(wv, w, tv, b);
            drive(wv, w, tv, b);
        end
        p0_match(p0b);
        p1_sample(p1b);
        flush = p2_on && (pct(flush_pct) || resync);
        resync = 0;
        p2b.upd = !flush && pct(95) && (p2b.live || mode == "dead");
        p2b.final_ok = pct(92);
        flush_all = flush;
        drive_p2();
        p2_eval();
        blk_taken_p2 = e_taken;
        blk_tslot_p2 = 1'(e_tslot);
        blk_end_p2   = 5'(e_end);
        if (mode == "dir" && p2_hist_n > 0) al_idx_f1 = 6'(p2_hist[(p2_hist_w - 1 + 64) % 64]);
        else if (p2_hist_n > 8 && pct(50)) al_idx_f1 = 6'(p2_hist[(p2_hist_w - 1 + 64) % 64]);
        else if (p2_hist_n > 8 && pct(60)) al_idx_f1 = 6'(p2_hist[(p2_hist_w - 2 - rnd(5) + 64) % 64]);
        else al_idx_f1 = 6'(rnd(48));
        if (p2b.live && p2b.upd) f1_ok[p2b.idx] = 0;

        #0.5;
        if (trace && cycle >= trace_from)
            $display("TRACE %0d p2 idx=%0d live=%b upd=%b fin=%b pc=%h slot=%h bpd=%b hit=%b/%0d/%0d guard=%0d taken=%b/%0d end=%0d | rgn open=%b e=%0d other=%b type=%0d back=%b R=%h cnt=%0d | dut force=%b dir=%b jc=%b flush=%b",
                     cycle, p2b.idx, p2b.live, p2b.upd, p2b.final_ok, p2b.pc, p2b.slot, p2b.bpd, e_hit, e_entry[0], e_entry[1],
                     e_guard_slot, e_taken, e_tslot, e_end, m_rg.open, m_rg.entry, m_rg.other, m_rg.ctype, m_rg.back,
                     m_rg.reconv, m_rg.count, force_p2, guard_dir_p2, jcand_p2, flush);
        check_cycle();
        if (p2_on) begin
            check_p2();
            if (f1_ok[al_idx_f1] && al_idx_f1 != 6'(p1b.idx) && al_idx_f1 != 6'(p2b.idx)) check_f1();
        end
        rg_start = m_rg;
        jc_unsettled = 0;
        if (p2b.live && p2b.upd) begin
            p2_update(jc_exp, jt_exp);
            if (e_taken && !jc_unsettled && jcand_p2[e_tslot] !== jc_exp)
                fail($sformatf("p2 block %h slot %0d: jumper candidate %b, model %b", p2b.pc, e_tslot, jcand_p2[e_tslot], jc_exp));
            if (jc_exp && !jc_unsettled && jtarget_p2 !== jt_exp)
                fail($sformatf("p2 block %h: jumper target %h, model %h", p2b.pc, jtarget_p2, jt_exp));
            if (jc_exp && !jc_unsettled && jmoved_p2 !== (jt_exp != p2b.tgts[63:0]))
                fail($sformatf("p2 block %h: jumper target moved %b against p1 target %h", p2b.pc, jmoved_p2, p2b.tgts[63:0]));
            f1_ok[p2b.idx] = !resync;
            p2_hist[p2_hist_w] = p2b.idx;
            p2_hist_w = (p2_hist_w + 1) % 64;
            p2_hist_n++;
        end

        @(posedge clk);
        model_step(wv, w, tv, b);

        // a learner write hides its entry from blocks in p0 and p1
        if (m_wr_entry >= 0) begin
            p0b.inblk[m_wr_entry] = 0;
            p1b.inblk[m_wr_entry] = 0;
        end

        // the region of a rewritten entry closes at the end of the next cycle
        if (wr_pending >= 0) begin
            if (m_rg.open && m_rg.entry == wr_pending) begin
                m_rg.open = 0;
                cov_wr_close++;
                // a guard block keeps its fields, its guard is already forced
                for (int i = 0; i < 48; i++)
                    if (m_ftq[i].valid && m_ftq[i].entry == wr_pending && !m_ftq[i].guard)
                        m_ftq[i] = '{default: 0};
                // the block that wrote its fields at the same edge is not settled
                if (p2b.live && p2b.upd) f1_ok[p2b.idx] = 0;
            end else if (rg_start.open && rg_start.entry == wr_pending ||
                         rg_apply.open && rg_apply.entry == wr_pending) begin
                // closed by a p2 block since the write, not settled either
                for (int i = 0; i < 48; i++)
                    if (m_ftq[i].valid && m_ftq[i].entry == wr_pending) f1_ok[i] = 0;
            end
        end
        wr_pending = m_wr_entry;
        rg_apply = rg_start;
        if (flush) begin
            if (m_rg.open) cov_flush_open++;
            m_rg.open = 0;
            for (int i = 0; i < 48; i++) m_ftq[i] = '{default: 0};
            p0b.live = 0;
            p1b.live = 0;
            p2_hist_n = 0;
        end
        if (!(p2b.live && p2b.upd)) f1_ok[p2b.idx] = 0;
        p2b = p1b;
        p1b = p0b;
        #0.2;
        cycle++;

        if (cycle == next_reset) begin
            rst_n = 0;
            drive(0, '{default: 0}, 0, '{default: 0});
            #0.3;
            if (dut.u_table.lv_tab_valid_q !== 0 || dut.u_table.lv_lfsr_q !== SPEC_SEED ||
                dut.u_table.lv_repl_q !== 0 || new_valid !== 0 || inv_valid !== 0)
                fail("state not cleared while reset is asserted");
            repeat (1 + rnd(3)) @(posedge clk);
            #0.2 rst_n = 1;
            first_after_reset = 1;
            model_reset();
            wr_pending = -1;
            m_rg.open = 0;
            for (int i = 0; i < 48; i++) m_ftq[i] = '{default: 0};
            p1b.live = 0;
            p2b.live = 0;
            p2_hist_n = 0;
            cov_reset++;
            next_reset = cycle + 1500 + rnd(4000);
        end
    end

    $display("body maximum %0d", ctl_body_max);
    $display("COVER open1=%0d open2=%0d open3=%0d openb=%0d close_r=%0d close_cnt=%0d jumper=%0d back_again=%0d wr_close=%0d flush_open=%0d straddle=%0d no_allow=%0d f1=%0d",
             cov_open[1], cov_open[2], cov_open[3], cov_open[0], cov_close_r, cov_close_cnt, cov_jumper,
             cov_back_again, cov_wr_close, cov_flush_open, cov_straddle, cov_no_allow, cov_f1);
    $display("COVER resync=%0d", cov_resync);
    $display("COVER order1=%0d order2=%0d order3=%0d order4=%0d mis=%0d dec=%0d keep=%0d two=%0d sat_hi=%0d sat_lo=%0d wr_on_trained=%0d inv=%0d stale=%0d resets=%0d",
             cov_order[1], cov_order[2], cov_order[3], cov_order[4], cov_event_mis, cov_event_dec,
             cov_event_keep, cov_two_events, cov_sat_hi, cov_sat_lo, cov_wr_on_trained, cov_inv,
             cov_stale, cov_reset);
    if (errors == 0 && mode == "dir") begin
        if (cov_open[1] < 2 || cov_close_cnt < 2)
            fail("the directed region did not open and close twice");
    end else if (errors == 0) begin
        if (cov_order[1] == 0 || cov_order[2] == 0 || cov_order[3] == 0 || mode != "rst" && cov_order[4] == 0)
            fail("a replacement order was never reached");
        else if (cov_event_dec == 0 || cov_event_keep == 0 || cov_two_events == 0 || cov_sat_hi == 0 || cov_sat_lo == 0)
            fail("a training outcome was never reached");
        else if (cov_inv == 0 || cov_stale == 0)
            fail("no involvement pulse or no stale match");
        else if (mode == "rst" && cov_reset == 0)
            fail("no reset");
        else if (p2_on && (cov_open[0] == 0 || cov_open[1] == 0 || cov_open[2] == 0 || cov_open[3] == 0))
            fail("a region type never opened");
        else if (p2_on && (cov_close_r == 0 || cov_close_cnt == 0 || cov_jumper == 0 || cov_back_again == 0))
            fail("a close, a jumper or a repeated backward guard was never reached");
        else if (p2_on && (cov_wr_close == 0 || cov_flush_open == 0 || cov_straddle == 0 || cov_f1 == 0))
            fail("no write or flush into an open region, no straddling guard or no f1 read");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first at %s", test_name, errors, first_error);
    $finish;
end

endmodule
