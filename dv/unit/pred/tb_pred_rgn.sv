// =============================================================================
// tb_pred_rgn.sv : directed region steering cases of lv_pred
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_ctl.vh"
`include "lv_pred.vh"

localparam N       = LV_PRED_N;
localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg                         pred_en;
reg  [N-1:0]                thr_allow;
reg                         wr_valid;
reg  [LV_VA_W-1:0]          wr_pc;
reg  [LV_CONV_W-1:0]        wr_type;
reg                         wr_back;
reg  [LV_VA_W-1:0]          wr_target;
reg  [LV_VA_W-1:0]          wr_reconv;
reg                         trn_valid;
reg  [LV_VA_W-1:0]          trn_pc;
reg  [SLOTS_W-1:0]          trn_slot;
reg  [LV_FB_SLOTS-1:0]      trn_cond;
reg  [LV_FB_SLOTS-1:0]      trn_taken;
reg  [LV_PRED_META_W-1:0]   trn_meta;
reg  [LV_VA_W-1:0]          pc_p0;
reg                         live_p1;
reg  [LV_FTQ_IDX_W-1:0]     idx_p1;
reg                         live_p2;
reg  [SLOTS_W-1:0]          slot_p1;
reg  [2*LV_VA_W-1:0]        tgts_p1;
reg  [LV_VA_W-1:0]          target_p1;
reg  [LV_FB_SLOTS-1:0]      bpd_p2;
reg                         taken_p2;
reg                         tslot_p2;
reg  [LV_FB_END_W-1:0]      end_p2;
reg                         flush_all;
reg                         pd_valid;
reg  [LV_FTQ_IDX_W-1:0]     pd_idx;
reg  [LV_FB_HW_W-1:0]       pd_off;
reg                         pd_rvc;
reg                         pd_jumper;
reg  [LV_FTQ_IDX_W-1:0]     al_idx;
reg                         dis_valid;
reg  [LV_VA_W-1:0]          dis_pc;
reg  [3:0]                  dis_ckpt;
reg                         bred_valid;
reg                         dis_tq_valid;
reg  [11:0]                 res_tq_idx;
reg  [LV_TQ_IDX_W:0]        tq_head;
reg  [5:0]                  r2_tq_new;
reg  [6*LV_TQ_IDX_W-1:0]    r2_tq_idx;
reg  [1:0]                  res_valid;
reg  [7:0]                  res_ckpt;
reg  [1:0]                  res_mispredict;
reg  [1:0]                  res_diverged;

wire [LV_FB_SLOTS-1:0]      force_p2;
wire [LV_FB_SLOTS-1:0]      force_taken_p2;
wire [LV_VA_W-1:0]          force_target_p2;
wire [LV_FB_SLOTS-1:0]      jcand_p2;
wire [LV_VA_W-1:0]          jtarget_p2;
wire                        gmoved_p2;
wire                        jmoved_p2;
wire [LV_FB_SLOTS-1:0]      noshift_p2;
wire [LV_PRED_META_W-1:0]   meta_p2;
wire                        rgn_valid;
wire [LV_PRED_IDX_W-1:0]    rgn_entry;
wire                        rgn_guard;
wire [LV_FB_HW_W-1:0]       rgn_goff;
wire                        rgn_jumper;
wire [LV_FB_HW_W-1:0]       rgn_joff;
wire                        rgn_adopt;
wire [LV_FB_END_W-1:0]      rgn_adopt_lo;
wire [LV_FB_END_W-1:0]      rgn_adopt_hi;
wire [LV_VA_W-1:0]          rgn_reconv;
wire [LV_VA_W-1:0]          rgn_target;
wire [LV_VA_W-1:0]          rgn_gpc;
wire                        rgn_type3;
wire                        rgn_grvc;
wire                        new_valid;
wire [LV_PRED_IDX_W-1:0]    new_entry;
wire                        inv_valid;
wire [LV_PRED_IDX_W-1:0]    inv_entry;
wire                        flush_avoid;
wire [LV_CONV_W-1:0]        rd_type;
wire                        rd_back;
wire [LV_VA_W-1:0]          rd_target;
wire [LV_VA_W-1:0]          rd_reconv;
wire [2*LV_VA_W-1:0]        res_pc;
wire [1:0]                  res_cond;
wire [1:0]                  res_guard;

lv_pred dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lv_ctl_pred_en         (pred_en),
    .lv_ctl_body_max        (6'd32),
    .lv_thr_allow           (thr_allow),
    .lv_conv_wr_valid       (wr_valid),
    .lv_conv_wr_pc          (wr_pc),
    .lv_conv_wr_type        (wr_type),
    .lv_conv_wr_backward    (wr_back),
    .lv_conv_wr_target      (wr_target),
    .lv_conv_wr_reconv      (wr_reconv),
    .lv_conv_wr_size        (2'd1),
    .lv_pred_new_valid      (new_valid),
    .lv_pred_new_entry      (new_entry),
    .lv_pred_inv_valid      (inv_valid),
    .lv_pred_inv_entry      (inv_entry),
    .lv_pred_flush_avoid    (flush_avoid),
    .lv_pred_trn_valid      (trn_valid),
    .lv_pred_trn_pc         (trn_pc),
    .lv_pred_trn_slot       (trn_slot),
    .lv_pred_trn_cond       (trn_cond),
    .lv_pred_trn_taken      (trn_taken),
    .lv_pred_trn_meta       (trn_meta),
    .lv_tq_head             (tq_head),
    .lv_r2_tq_new           (r2_tq_new),
    .lv_r2_tq_idx           (r2_tq_idx),
    .lv_bp_pc_p0            (pc_p0),
    .lv_blk_live_p1         (live_p1),
    .lv_blk_idx_p1          (idx_p1),
    .lv_blk_slot_p1         (slot_p1),
    .lv_blk_tgts_p1         (tgts_p1),
    .lv_blk_target_p1       (target_p1),
    .lv_blk_live_p2         (live_p2),
    .lv_blk_upd_p2          (live_p2 && !flush_all && !pd_valid),
    .lv_blk_final_p2        (1'b1),
    .lv_bpd_taken_p2        (bpd_p2),
    .lv_blk_taken_p2        (taken_p2),
    .lv_blk_tslot_p2        (tslot_p2),
    .lv_blk_end_p2          (end_p2),
    .lv_pred_force_p2       (force_p2),
    .lv_pred_guard_dir_p2 (force_taken_p2),
    .lv_pred_guard_tgt_p2(force_target_p2),
    .lv_pred_jcand_p2       (jcand_p2),
    .lv_pred_jtarget_p2     (jtarget_p2),
    .lv_pred_gmoved_p2      (gmoved_p2),
    .lv_pred_jmoved_p2      (jmoved_p2),
    .lv_pred_noshift_p2     (noshift_p2),
    .lv_pred_meta_p2        (meta_p2),
    .lv_flush_all           (flush_all),
    .lv_pd_valid_f2         (pd_valid),
    .lv_pd_idx_f2           (pd_idx),
    .lv_pd_off_f2           (pd_off),
    .lv_pd_rvc_f2           (pd_rvc),
    .lv_pd_jumper_f2        (pd_jumper),
    .lv_al_idx_f1           (al_idx),
    .lv_rgn_valid_f1        (rgn_valid),
    .lv_rgn_entry_f1        (rgn_entry),
    .lv_rgn_guard_f1        (rgn_guard),
    .lv_rgn_goff_f1         (rgn_goff),
    .lv_rgn_jumper_f1       (rgn_jumper),
    .lv_rgn_joff_f1         (rgn_joff),
    .lv_rgn_adopt_f1        (rgn_adopt),
    .lv_rgn_adopt_lo_f1     (rgn_adopt_lo),
    .lv_rgn_adopt_hi_f1     (rgn_adopt_hi),
    .lv_rgn_reconv_f1       (rgn_reconv),
    .lv_rgn_target_f1       (rgn_target),
    .lv_rgn_gpc_f1          (rgn_gpc),
    .lv_rgn_type3_f1        (rgn_type3),
    .lv_rgn_grvc_f1         (rgn_grvc),
    .lv_pred_rd_entry_ib    (5'd0),
    .lv_pred_rd_type_ib     (rd_type),
    .lv_pred_rd_back_ib     (rd_back),
    .lv_pred_rd_target_ib   (rd_target),
    .lv_pred_rd_reconv_ib   (rd_reconv),
    .lv_dis_valid           (dis_valid),
    .lv_dis_ready           (1'b1),
    .lv_dis_slot_valid      (6'd1),
    .lv_dis_pc              ({{5 * LV_VA_W{1'b0}}, dis_pc}),
    .lv_dis_cfi             ({15'd0, LV_CFI_BR[2:0]}),
    .lv_dis_ckpt_valid      (6'd1),
    .lv_dis_ckpt            ({20'd0, dis_ckpt}),
    .lv_dis_role            ({10'd0, LV_ROLE_GUARD[1:0]}),
    .lv_dis_tq_valid        ({5'd0, dis_tq_valid}),
    .lv_bred_valid          (bred_valid),
    .lv_res_valid           (res_valid),
    .lv_res_ckpt            (res_ckpt),
    .lv_res_tq_idx          (res_tq_idx),
    .lv_res_mispredict      (res_mispredict),
    .lv_res_diverged        (res_diverged),
    .lv_res_pc              (res_pc),
    .lv_res_cond            (res_cond),
    .lv_res_guard           (res_guard)
);

initial clk = 1'b0;
always #1 clk = ~clk;

// =============================================================================
// Program blocks: slot descriptors, targets and the predictor's direction
// =============================================================================

typedef struct {
    bit [LV_VA_W-1:0] pc;
    bit               v0;
    bit [3:0]         off0;
    bit [2:0]         cfi0;
    bit [LV_VA_W-1:0] tgt0;
    bit               v1;
    bit [3:0]         off1;
    bit [2:0]         cfi1;
    bit [LV_VA_W-1:0] tgt1;
    bit [1:0]         bpd;
} blk_t;

// Result of one block in p2
typedef struct {
    bit [LV_VA_W-1:0] next;
    bit [1:0]         force_mask;
    bit [1:0]         force_dir;
    bit               jumper;
    bit               open_after;
} res_t;

string test_name;
int    errors;
int    idx;

task automatic fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
endtask

function automatic bit [SLOTS_W-1:0] slots_of(blk_t b);
    bit [SLOTS_W-1:0] s = '0;
    s[LV_SI_VALID] = b.v0;
    s[LV_SI_OFF_LO+:4] = b.off0;
    s[LV_SI_CFI_LO+:3] = b.cfi0;
    s[LV_SI_W+LV_SI_VALID] = b.v1;
    s[LV_SI_W+LV_SI_OFF_LO+:4] = b.off1;
    s[LV_SI_W+LV_SI_CFI_LO+:3] = b.cfi1;
    return s;
endfunction

function automatic blk_t mk(bit [LV_VA_W-1:0] pc);
    blk_t b;
    b.pc = pc;
    b.v0 = 0; b.off0 = 0; b.cfi0 = 0; b.tgt0 = 0;
    b.v1 = 0; b.off1 = 0; b.cfi1 = 0; b.tgt1 = 0;
    b.bpd = 0;
    return b;
endfunction

// One block through p0, p1 and p2, with the FTQ's final prediction in p2
task automatic run_block(input blk_t b, output res_t r);
    bit d0, d1, e0, e1;
    @(negedge clk);
    pc_p0 = b.pc;
    @(negedge clk);
    live_p1 = 1;
    idx_p1 = 6'(idx);
    slot_p1 = slots_of(b);
    tgts_p1 = {b.tgt1, b.tgt0};
    target_p1 = b.tgt0;
    @(negedge clk);
    live_p1 = 0;
    live_p2 = 1;
    bpd_p2 = b.bpd;
    #0.1;
    d0 = force_p2[0] ? force_taken_p2[0] : b.bpd[0];
    d1 = force_p2[1] ? force_taken_p2[1] : b.bpd[1];
    e0 = b.v0 && ((b.cfi0 != LV_CFI_BR) || d0);
    e1 = b.v1 && ((b.cfi1 != LV_CFI_BR) || d1);
    taken_p2 = e0 || e1;
    tslot_p2 = !e0;
    end_p2 = !taken_p2 ? 5'd16 : (e0 ? 5'(b.off0) + 5'd2 : 5'(b.off1) + 5'd2);
    if (gmoved_p2 !== (force_target_p2 != b.tgt0))
        fail($sformatf("block %h: guard target moved %b against p1 target %h", b.pc, gmoved_p2, b.tgt0));
    if (jmoved_p2 !== (jtarget_p2 != b.tgt0))
        fail($sformatf("block %h: jumper target moved %b against p1 target %h", b.pc, jmoved_p2, b.tgt0));
    r.force_mask = force_p2;
    r.force_dir = force_taken_p2;
    r.jumper = taken_p2 && jcand_p2[tslot_p2];
    if (!taken_p2) r.next = b.pc + 32;
    else if (jcand_p2[tslot_p2]) r.next = jtarget_p2;
    else if (force_taken_p2[tslot_p2]) r.next = force_target_p2;
    else r.next = tslot_p2 ? b.tgt1 : b.tgt0;
    @(negedge clk);
    live_p2 = 0;
    r.open_after = dut.u_rgn.lv_open_q;
    idx = (idx + 1) % LV_FTQ_N;
endtask

// Region fields of an FTQ entry as the aligner reads them
task automatic check_fields(int at, bit valid, bit guard, int goff, bit jumper, int joff,
                            string what);
    al_idx = 6'(at);
    #0.1;
    if (rgn_valid !== valid) fail($sformatf("%s: region valid %b", what, rgn_valid));
    if (rgn_guard !== guard) fail($sformatf("%s: guard flag %b", what, rgn_guard));
    if (guard && rgn_goff !== 4'(goff)) fail($sformatf("%s: guard offset %0d", what, rgn_goff));
    if (rgn_jumper !== jumper) fail($sformatf("%s: jumper flag %b", what, rgn_jumper));
    if (jumper && rgn_joff !== 4'(joff)) fail($sformatf("%s: jumper offset %0d", what, rgn_joff));
endtask

// Learn an entry and add the given number of mispredictions to its confidence
task automatic learn(bit [LV_VA_W-1:0] g, bit [1:0] kind, bit back, bit [LV_VA_W-1:0] t,
                     bit [LV_VA_W-1:0] r, int ups);
    int e;
    int conf_before;
    @(negedge clk);
    wr_valid = 1; wr_pc = g; wr_type = kind; wr_back = back; wr_target = t; wr_reconv = r;
    @(negedge clk);
    wr_valid = 0;
    @(negedge clk);
    e = -1;
    for (int k = 0; k < N; k++) begin
        if (dut.u_table.lv_tab_valid_q[k] && dut.u_table.lv_tab_pc_q[k] == g[LV_VA_W-1:1]) e = k;
    end
    if (e < 0) begin
        fail("learner write left no entry for the guard");
        return;
    end
    conf_before = dut.u_table.lv_tab_conf_q[e];
    for (int i = 0; i < ups; i++) begin
        trn_valid = 1;
        trn_pc = g;
        trn_slot = '0;
        trn_slot[LV_SI_VALID] = 1;
        trn_slot[LV_SI_CFI_LO+:3] = LV_CFI_BR;
        trn_cond = 2'b01;
        trn_taken = 2'b01;
        trn_meta = '0;
        trn_meta[LV_PRED_SM_HIT] = 1;
        trn_meta[LV_PRED_SM_ENTRY_LO+:5] = 5'(e);
        trn_meta[LV_PRED_SM_DIR] = 0;
        @(negedge clk);
    end
    trn_valid = 0;
    @(negedge clk);
    @(negedge clk);
    if (dut.u_table.lv_tab_conf_q[e] !== 6'((conf_before + ups > 63) ? 63 : conf_before + ups))
        fail($sformatf("confidence %0d after training", dut.u_table.lv_tab_conf_q[e]));
endtask

// Guard PC on a checkpoint, as a dispatch transfer writes it
task automatic dispatch_guard(bit [LV_VA_W-1:0] pc, int ck);
    @(negedge clk);
    dis_valid = 1; dis_pc = pc; dis_ckpt = 4'(ck);
    @(negedge clk);
    dis_valid = 0;
endtask

// One cycle of resolutions, and the confidence of the entry three cycles later
task automatic resolve(bit [1:0] valid, int ck0, int ck1, bit [1:0] mis, bit [1:0] div, bit bred,
                       bit [LV_VA_W-1:0] g, int want, string what);
    int e;
    @(negedge clk);
    res_valid = valid; res_ckpt = {4'(ck1), 4'(ck0)}; res_mispredict = mis; res_diverged = div;
    bred_valid = bred;
    @(negedge clk);
    res_valid = 0; res_mispredict = 0; res_diverged = 0; bred_valid = 0;
    repeat (2) @(negedge clk);
    e = -1;
    for (int k = 0; k < N; k++) begin
        if (dut.u_table.lv_tab_valid_q[k] && dut.u_table.lv_tab_pc_q[k] == g[LV_VA_W-1:1]) e = k;
    end
    if (e < 0) fail($sformatf("%s: no entry for the guard", what));
    else if (dut.u_table.lv_tab_conf_q[e] !== 6'(want))
        fail($sformatf("%s: confidence %0d, expected %0d", what, dut.u_table.lv_tab_conf_q[e], want));
endtask

// Training of a block whose guard slot 0 retired against its recorded
// direction, with the training-queue head already past the block's entry
task automatic train_guard(int head, bit want_avoid, string what);
    @(negedge clk);
    tq_head = 7'(head);
    trn_valid = 1; trn_pc = 64'h9000; trn_slot = '0;
    trn_slot[LV_SI_VALID] = 1; trn_slot[LV_SI_CFI_LO+:3] = LV_CFI_BR;
    trn_cond = 2'b01; trn_taken = 2'b01; trn_meta = '0;
    trn_meta[LV_PRED_SM_HIT] = 1; trn_meta[LV_PRED_SM_GUARD] = 1; trn_meta[LV_PRED_SM_DIR] = 0;
    @(negedge clk);
    trn_valid = 0;
    #0.1;
    if (!inv_valid) fail($sformatf("%s: no involvement pulse", what));
    if (flush_avoid !== want_avoid)
        fail($sformatf("%s: flush-avoided pulse %0b, expected %0b", what, flush_avoid, want_avoid));
endtask

// One cycle of resolutions naming training-queue entries
task automatic diverge(bit [1:0] valid, int ck0, int ck1, bit [1:0] mis, bit [1:0] div, bit bred,
                       int tq0, int tq1);
    @(negedge clk);
    res_valid = valid; res_ckpt = {4'(ck1), 4'(ck0)}; res_mispredict = mis; res_diverged = div;
    res_tq_idx = {6'(tq1), 6'(tq0)}; bred_valid = bred;
    @(negedge clk);
    res_valid = 0; res_mispredict = 0; res_diverged = 0; bred_valid = 0;
endtask

// =============================================================================
// Cases
// =============================================================================

initial begin
    blk_t b;
    res_t r;
    int first;
    int body;

    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_pred_rgn";
    errors = 0;
    idx = 0;
    pred_en = 1; thr_allow = '1;
    wr_valid = 0; wr_pc = 0; wr_type = 0; wr_back = 0; wr_target = 0; wr_reconv = 0;
    trn_valid = 0; trn_pc = 0; trn_slot = 0; trn_cond = 0; trn_taken = 0; trn_meta = 0;
    pc_p0 = 0; live_p1 = 0; idx_p1 = 0; live_p2 = 0; slot_p1 = 0;
    tgts_p1 = 0; target_p1 = 0; bpd_p2 = 0; taken_p2 = 0; tslot_p2 = 0; end_p2 = 0;
    flush_all = 0; pd_valid = 0; pd_idx = 0; pd_off = 0; pd_rvc = 0; pd_jumper = 0; al_idx = 0;
    dis_valid = 0; dis_pc = 0; dis_ckpt = 0; bred_valid = 0;
    dis_tq_valid = 1; res_tq_idx = 0; tq_head = 0; r2_tq_new = 0; r2_tq_idx = 0;
    res_valid = 0; res_ckpt = 0; res_mispredict = 0; res_diverged = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // Type 1 below half range: predicted as an ordinary branch
    learn(64'h2000, LV_CONV_TYPE1, 0, 64'h2010, 64'h2010, 31);
    b = mk(64'h2000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h2010; b.bpd = 2'b01;
    run_block(b, r);
    if (r.force_mask != 0 || r.next != 64'h2010) fail("type 1 applied below half range");

    // Type 1 at half range: forced not-taken, closes in its own block at the target
    learn(64'h2000, LV_CONV_TYPE1, 0, 64'h2010, 64'h2010, 1);
    first = idx;
    run_block(b, r);
    if (r.force_mask != 2'b01 || r.force_dir != 2'b00) fail("type 1 guard not forced not-taken");
    if (r.next != 64'h2020) fail("type 1 next PC");
    if (r.open_after) fail("type 1 region still open after its reconvergence block");
    check_fields(first, 1, 1, 0, 0, 0, "type 1 guard block");

    // Type 2: not-taken path, jumper to R replaced by T, other path, close at R
    learn(64'h1000, LV_CONV_TYPE2, 0, 64'h1040, 64'h1060, 32);
    b = mk(64'h1000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    b.v1 = 1; b.off1 = 8; b.cfi1 = LV_CFI_JAL; b.tgt1 = 64'h1060;
    first = idx;
    run_block(b, r);
    if (r.force_mask != 2'b01 || r.force_dir != 2'b00) fail("type 2 guard not forced not-taken");
    if (!r.jumper || r.next != 64'h1040) fail("type 2 jumper not substituted with T");
    if (!r.open_after) fail("type 2 region closed at the jumper");
    run_block(mk(64'h1040), r);
    if (!r.open_after) fail("type 2 region closed before R");
    run_block(mk(64'h1060), r);
    if (r.open_after) fail("type 2 region open after R");
    run_block(mk(64'h1080), r);
    check_fields(first, 1, 1, 0, 1, 8, "type 2 guard block");
    check_fields(first + 1, 1, 0, 0, 0, 0, "type 2 other path");
    check_fields(first + 2, 1, 0, 0, 0, 0, "type 2 closing block");
    check_fields(first + 3, 0, 0, 0, 0, 0, "type 2 after the region");

    // Type 3: forced taken to T, jumper back to R replaced by F, close at R
    learn(64'h3000, LV_CONV_TYPE3, 0, 64'h3080, 64'h3010, 40);
    b = mk(64'h3000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h3080; b.bpd = 2'b00;
    first = idx;
    run_block(b, r);
    if (r.force_mask != 2'b01 || r.force_dir != 2'b01 || r.next != 64'h3080)
        fail("type 3 guard not forced taken to T");
    b = mk(64'h3080); b.v0 = 1; b.off0 = 8; b.cfi0 = LV_CFI_JAL; b.tgt0 = 64'h3010;
    run_block(b, r);
    if (!r.jumper || r.next != 64'h3004) fail("type 3 jumper not substituted with F");
    run_block(mk(64'h3004), r);
    if (r.open_after) fail("type 3 region open after R");
    check_fields(first + 1, 1, 0, 0, 1, 8, "type 3 jumper block");

    // Type 3 replayed by a predecode redirect in its first path, then a jumper
    b = mk(64'h3000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h3080; b.bpd = 2'b00;
    run_block(b, r);
    first = idx;
    run_block(mk(64'h3080), r);
    @(negedge clk);
    pd_valid = 1; pd_idx = 6'(first); pd_off = 4'd2; pd_rvc = 0;
    @(negedge clk);
    pd_valid = 0;
    @(negedge clk);
    if (!dut.u_rgn.lv_open_q || dut.u_rgn.lv_other_q) fail("type 3 replay did not keep the first path open");
    @(negedge clk);
    b = mk(64'h3084); b.v0 = 1; b.off0 = 0; b.cfi0 = LV_CFI_JAL; b.tgt0 = 64'h3010;
    run_block(b, r);
    if (!r.jumper || r.next != 64'h3004) fail("type 3 jumper after a replay not substituted with F");
    run_block(mk(64'h3004), r);

    // Adoption fields of a type 2 guard block
    b = mk(64'h1000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    first = idx;
    run_block(b, r);
    al_idx = 6'(first);
    #0.1;
    if (!rgn_adopt || rgn_adopt_lo != 5'd1 || rgn_adopt_hi != 5'd16 || rgn_reconv != 64'h1060 ||
        rgn_target != 64'h1040 || rgn_type3)
        fail("adoption fields of a type 2 guard block");
    run_block(mk(64'h1020), r);
    run_block(mk(64'h1040), r);
    run_block(mk(64'h1060), r);
    if (r.open_after) fail("type 2 region without a jumper open after R");

    // A 32-bit guard in the last halfword of a block of 16 halfwords straddles
    // and opens its region, one at the end of a block cut by the page does not
    learn(64'h5ffe, LV_CONV_TYPE1, 0, 64'h6040, 64'h6040, 32);
    b = mk(64'h5ff0); b.v0 = 1; b.off0 = 7; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h6040; b.bpd = 2'b00;
    run_block(b, r);
    if (r.force_mask != 0 || r.open_after) fail("straddling guard of a page-cut block opened a region");
    learn(64'h501e, LV_CONV_TYPE1, 0, 64'h5040, 64'h5040, 32);
    b = mk(64'h5000); b.v0 = 1; b.off0 = 15; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h5040; b.bpd = 2'b00;
    run_block(b, r);
    if (r.force_mask != 2'b01 || !r.open_after) fail("straddling guard opened no region");
    run_block(mk(64'h5020), r);
    if (!r.open_after) fail("straddling guard's region closed before its reconvergence point");
    run_block(mk(64'h5040), r);
    if (r.open_after) fail("straddling guard's region open after its reconvergence point");

    // Backward: forced taken, second instance forced not-taken, close at F
    learn(64'h4040, LV_CONV_TYPE1, 1, 64'h4000, 64'h4044, 33);
    b = mk(64'h4040); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h4000; b.bpd = 2'b00;
    run_block(b, r);
    if (r.force_dir != 2'b01 || r.next != 64'h4000) fail("backward guard not forced taken");
    run_block(mk(64'h4000), r);
    run_block(mk(64'h4020), r);
    if (!r.open_after) fail("backward region closed early");
    b.bpd = 2'b01;
    run_block(b, r);
    if (r.force_mask != 2'b01 || r.force_dir != 2'b00) fail("second backward instance not forced not-taken");
    if (r.open_after) fail("backward region open after its fall-through");

    // Predecode redirect before the guard drops the region
    b = mk(64'h1000); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    learn(64'h1008, LV_CONV_TYPE2, 0, 64'h1040, 64'h1060, 32);
    b.pc = 64'h1000;
    first = idx;
    run_block(b, r);
    if (!r.open_after) fail("type 2 region with a guard at offset 4 did not open");
    @(negedge clk);
    pd_valid = 1; pd_idx = 6'(first); pd_off = 4'd2; pd_rvc = 0;
    @(negedge clk);
    pd_valid = 0;
    @(negedge clk);
    if (dut.u_rgn.lv_open_q) fail("predecode redirect before the guard left the region open");
    check_fields(first, 0, 0, 0, 0, 0, "block cut before its guard");

    // Learner write to the open region's entry closes it
    b = mk(64'h1000); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    run_block(b, r);
    if (!r.open_after) fail("region did not open again");
    @(negedge clk);
    wr_valid = 1; wr_pc = 64'h1008; wr_type = LV_CONV_TYPE2; wr_back = 0;
    wr_target = 64'h1040; wr_reconv = 64'h1070;
    @(negedge clk);
    wr_valid = 0;
    @(negedge clk);
    if (!dut.u_rgn.lv_open_q) fail("learner write closed the region in the cycle it was applied");
    @(negedge clk);
    if (dut.u_rgn.lv_open_q) fail("learner write left the region open");

    // Back-end redirect closes an open region
    b = mk(64'h1000); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    run_block(b, r);
    if (!r.open_after) fail("region did not open a third time");
    @(negedge clk);
    flush_all = 1;
    @(negedge clk);
    flush_all = 0;
    if (dut.u_rgn.lv_open_q) fail("flush left the region open");

    // Learner write to the entry of a closed region keeps its fields
    b = mk(64'h2000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h2010; b.bpd = 2'b01;
    first = idx;
    run_block(b, r);
    if (r.open_after) fail("type 1 region open after its own block");
    @(negedge clk);
    wr_valid = 1; wr_pc = 64'h2000; wr_type = LV_CONV_TYPE1; wr_back = 0;
    wr_target = 64'h2010; wr_reconv = 64'h2010;
    @(negedge clk);
    wr_valid = 0;
    repeat (3) @(negedge clk);
    check_fields(first, 1, 1, 0, 0, 0, "closed region after a write to its entry");

    // A block written at the edge where that write acts keeps its own fields
    idx = first;
    b = mk(64'h1000); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h1040; b.bpd = 2'b01;
    fork
        run_block(b, r);
        begin
            @(negedge clk);
            wr_valid = 1; wr_pc = 64'h2000; wr_type = LV_CONV_TYPE1; wr_back = 0;
            wr_target = 64'h2010; wr_reconv = 64'h2010;
            @(negedge clk);
            wr_valid = 0;
        end
    join
    if (!r.open_after) fail("region did not open at the edge of a write to another entry");
    check_fields(first, 1, 1, 4, 0, 0, "guard block at the edge of a write to another entry");

    // A write to the open region's entry clears the body blocks that name it. The guard
    // block keeps its fields, because its guard is already forced and out of the history.
    body = idx;
    run_block(mk(64'h1020), r);
    if (!r.open_after) fail("region closed after a body block without slots");
    check_fields(body, 1, 0, 0, 0, 0, "body block before a write to its region's entry");
    @(negedge clk);
    wr_valid = 1; wr_pc = 64'h1008; wr_type = LV_CONV_TYPE2; wr_back = 0;
    wr_target = 64'h1040; wr_reconv = 64'h1070;
    @(negedge clk);
    wr_valid = 0;
    repeat (2) @(negedge clk);
    if (dut.u_rgn.lv_open_q) fail("write to the open region's entry left it open");
    check_fields(first, 1, 1, 4, 0, 0, "guard block after a write to its open region's entry");
    check_fields(body, 0, 0, 0, 0, 0, "body block after a write to its open region's entry");

    // Reconvergence PC in the second half of a straddling taken slot at a page end
    learn(64'h6fc0, LV_CONV_TYPE1, 0, 64'h7000, 64'h7000, 32);
    b = mk(64'h6fc0); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h7000; b.bpd = 2'b01;
    run_block(b, r);
    if (!r.open_after) fail("type 1 region before a page end did not open");
    b = mk(64'h6ff0); b.v0 = 1; b.off0 = 7; b.cfi0 = LV_CFI_JAL; b.tgt0 = 64'h9000;
    first = idx;
    run_block(b, r);
    if (!r.open_after) fail("reconvergence PC in a straddling slot's second half closed the region");
    check_fields(first, 1, 0, 0, 0, 0, "block ending in a straddling jump");
    run_block(mk(64'h7000), r);
    if (r.open_after) fail("type 1 region open after the block at R");

    // Type 3 with R before the jumper in the jumper's block: jumper kept, region closed
    learn(64'h7800, LV_CONV_TYPE3, 0, 64'h7880, 64'h7810, 32);
    b = mk(64'h7800); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h7880; b.bpd = 2'b00;
    run_block(b, r);
    if (r.force_dir != 2'b01 || r.next != 64'h7880) fail("type 3 guard at 7800 not forced taken");
    b = mk(64'h7810); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_JAL; b.tgt0 = 64'h7810;
    first = idx;
    run_block(b, r);
    if (!r.jumper || r.next != 64'h7804) fail("jumper after R in its own block not substituted");
    if (r.open_after) fail("region open after a jumper block that holds R");
    check_fields(first, 1, 0, 0, 1, 4, "jumper block that holds R");

    // Type 3 whose count passes the limit in the jumper's block: jumper kept, region closed
    b = mk(64'h7800); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h7880; b.bpd = 2'b00;
    run_block(b, r);
    for (int k = 0; k < 5; k++) begin
        run_block(mk(64'h7880 + 64'(32 * k)), r);
        if (!r.open_after) fail($sformatf("type 3 region closed after %0d halfwords", 16 * (k + 1)));
    end
    b = mk(64'h7920); b.v0 = 1; b.off0 = 4; b.cfi0 = LV_CFI_JAL; b.tgt0 = 64'h7810;
    first = idx;
    run_block(b, r);
    if (!r.jumper || r.next != 64'h7804) fail("jumper in the block past the count limit not substituted");
    if (r.open_after) fail("region open after its count passed the limit");
    check_fields(first, 1, 0, 0, 1, 4, "jumper block past the count limit");
    run_block(mk(64'h7804), r);
    check_fields(first + 1, 0, 0, 0, 0, 0, "other path after the count close");

    // Predecode redirect after the guard in the p2 cycle of the guard's own block
    b = mk(64'h2000); b.v0 = 1; b.cfi0 = LV_CFI_BR; b.tgt0 = 64'h2010; b.bpd = 2'b01;
    first = idx;
    @(negedge clk);
    pc_p0 = b.pc;
    @(negedge clk);
    live_p1 = 1;
    idx_p1 = 6'(first);
    slot_p1 = slots_of(b);
    tgts_p1 = {b.tgt1, b.tgt0};
    target_p1 = b.tgt0;
    @(negedge clk);
    live_p1 = 0;
    live_p2 = 1;
    bpd_p2 = b.bpd;
    taken_p2 = 0;
    tslot_p2 = 0;
    end_p2 = 5'd16;
    pd_valid = 1; pd_idx = 6'(first); pd_off = 4'd4; pd_rvc = 0;
    #0.1;
    if (!meta_p2[LV_PRED_SM_HIT]) fail("guard slot lost its hit flag under a predecode redirect");
    if (meta_p2[LV_PRED_SM_GUARD] || meta_p2[LV_PRED_SM_W+LV_PRED_SM_GUARD])
        fail("guard flag recorded for a block whose p2 update a predecode redirect cancelled");
    @(negedge clk);
    live_p2 = 0;
    pd_valid = 0;
    idx = (first + 1) % LV_FTQ_N;
    repeat (2) @(negedge clk);
    if (dut.u_rgn.lv_open_q) fail("predecode replay opened the region of a guard that was not applied");
    check_fields(first, 0, 0, 0, 0, 0, "block cut after a guard that was not applied");

    // Diverged guard resolutions that take effect clear the confidence
    learn(64'h9000, LV_CONV_TYPE1, 0, 64'h9010, 64'h9010, 40);
    learn(64'h9100, LV_CONV_TYPE1, 0, 64'h9110, 64'h9110, 40);
    dispatch_guard(64'h9000, 3);
    dispatch_guard(64'h9100, 7);
    resolve(2'b01, 3, 7, 2'b00, 2'b00, 0, 64'h9000, 40, "closed guard resolution");
    resolve(2'b01, 3, 7, 2'b00, 2'b01, 1, 64'h9000, 40, "divergence under a back-end redirect");
    resolve(2'b11, 3, 7, 2'b01, 2'b10, 0, 64'h9100, 40, "slot 1 divergence behind a slot 0 flush");
    resolve(2'b11, 3, 7, 2'b00, 2'b10, 0, 64'h9100, 0, "slot 1 divergence");
    resolve(2'b01, 3, 7, 2'b00, 2'b01, 0, 64'h9000, 0, "slot 0 divergence");

    // A trained guard that retires against its recorded direction avoided a flush
    @(negedge clk);
    trn_valid = 1; trn_pc = 64'h9000; trn_slot = '0;
    trn_slot[LV_SI_VALID] = 1; trn_slot[LV_SI_CFI_LO+:3] = LV_CFI_BR;
    trn_cond = 2'b01; trn_taken = 2'b01; trn_meta = '0;
    trn_meta[LV_PRED_SM_HIT] = 1; trn_meta[LV_PRED_SM_GUARD] = 1; trn_meta[LV_PRED_SM_DIR] = 0;
    @(negedge clk);
    trn_valid = 0;
    #0.1;
    if (!flush_avoid || !inv_valid) fail("guard retired against its recorded direction raised no pulse");
    @(negedge clk);
    trn_valid = 1; trn_meta[LV_PRED_SM_DIR] = 1;
    @(negedge clk);
    trn_valid = 0;
    #0.1;
    if (flush_avoid || !inv_valid) fail("guard retired in its recorded direction counted as an avoided flush");

    // A diverged instance counts its involvement but no avoided flush
    diverge(2'b01, 3, 7, 2'b00, 2'b01, 0, 10, 0);
    train_guard(11, 0, "diverged guard");
    train_guard(12, 1, "guard of the next training-queue entry");
    @(negedge clk);
    r2_tq_new = 6'b000100; r2_tq_idx = '0; r2_tq_idx[2*LV_TQ_IDX_W+:LV_TQ_IDX_W] = 6'd10;
    @(negedge clk);
    r2_tq_new = 0;
    train_guard(11, 1, "guard of a reallocated training-queue entry");

    // Only a divergence that takes effect on a block with a queue entry counts
    dispatch_guard(64'h9100, 5);
    dis_tq_valid = 0;
    dispatch_guard(64'h9200, 6);
    dis_tq_valid = 1;
    diverge(2'b01, 6, 7, 2'b00, 2'b01, 0, 20, 0);
    train_guard(21, 1, "diverged guard of a block without a queue entry");
    diverge(2'b01, 5, 7, 2'b00, 2'b01, 1, 30, 0);
    train_guard(31, 1, "divergence under a back-end redirect");
    diverge(2'b11, 3, 5, 2'b01, 2'b10, 0, 33, 34);
    train_guard(35, 1, "slot 1 divergence behind a slot 0 flush");
    diverge(2'b11, 3, 5, 2'b00, 2'b10, 0, 40, 41);
    train_guard(41, 1, "slot 0 entry of a slot 1 divergence");
    train_guard(42, 0, "slot 1 divergence");

    // The entry below a head that wrapped is the last one
    diverge(2'b01, 3, 7, 2'b00, 2'b01, 0, 63, 0);
    train_guard(64, 0, "diverged guard in the last queue entry");

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

initial begin
    #200000;
    $display("FAIL %s: time-out", test_name);
    $finish;
end

endmodule
