// =============================================================================
// tb_uopc.sv : lv_uopc unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb;

import uopc_ref_pkg::*;

// =============================================================================
// Settings
// =============================================================================

localparam LIVE_MAX = 40;
localparam STALL_LIMIT = 3000;

string       test_name;
string       mode;
int unsigned seed;
int          run_cycles;
int          trace;

// Stimulus knobs, per mille unless named otherwise
int fetch_pm;
int uc_ok_pm;
int ic_ready_pm;
int take_pm;
int de_ready_pm;
int bad_info_pm;
int fix_pm;
int mask_pm;
int flush_pm;
int bred_pm;
int inval_pm;
int en_pm;
int fault_pm;
int cfi_pm;
int path_min;
int path_max;
int pool_n;
int one_set;
int short_pm;
int rst_min;
int rst_max;
int multi_pm;
int steer_pm;

// =============================================================================
// Clock, reset and ports
// =============================================================================

reg clk = 1'b0;
reg rst_n = 1'b1;

always #5 clk = ~clk;

reg                 lv_ctl_uopc_en;
reg                 lv_bred_valid;
reg  [2:0]          lv_bred_kind;
reg  [1:0]          lv_bred_priv;
reg  [63:0]         lv_bred_satp;
reg                 lv_flush_all;
reg  [47:0]         lv_flush_mask;

reg                 lv_fetch_valid_f0;
reg  [63:0]         lv_fetch_pc_f0;
reg  [5:0]          lv_fetch_idx_f0;
reg                 lv_fetch_uc_ok_f0;
reg                 lv_fetch_drop_f0;
reg  [4:0]          lv_fetch_base_f0;
reg                 lv_fetch_join_f0;
wire                lv_fetch_ready_f0;
wire                lv_ic_fetch_valid_f0;
reg                 lv_ic_fetch_ready_f0;
wire                lv_uc_hit_f0;
wire [4:0]          lv_uc_end_f0;
wire                lv_uc_strad_f0;

wire [5:0]          lv_uc_idx_u1;
wire [4:0]          lv_ubi_end_u1;
wire                lv_ubi_taken_u1;
wire                lv_ubi_tslot_u1;
wire [63:0]         lv_ubi_target_u1;
wire [17:0]         lv_ubi_slot_u1;
wire                lv_urgn_valid_u1;
wire [4:0]          lv_urgn_entry_u1;
wire                lv_urgn_guard_u1;
wire [3:0]          lv_urgn_goff_u1;
wire                lv_urgn_jumper_u1;
wire [3:0]          lv_urgn_joff_u1;
wire                lv_urgn_adopt_u1     = 1'b0;
wire [4:0]          lv_urgn_adopt_lo_u1  = 5'd0;
wire [4:0]          lv_urgn_adopt_hi_u1  = 5'd0;
wire [63:0]         lv_urgn_reconv_u1    = 64'd0;
wire [63:0]         lv_urgn_target_u1    = 64'd0;
wire [63:0]         lv_urgn_gpc_u1       = 64'd0;
wire                lv_urgn_type3_u1     = 1'b0;
wire                lv_urgn_grvc_u1      = 1'b0;
wire                lv_upd_valid_u2;
wire [5:0]          lv_upd_idx_u2;
wire [3:0]          lv_upd_off_u2;
wire                lv_upd_rvc_u2;
wire [2:0]          lv_upd_cfi_u2;
wire [63:0]         lv_upd_target_u2;
wire                lv_upd_jumper_u2;
wire                lv_uc_done_u2;
wire [5:0]          lv_uc_done_idx_u2;

reg                 lv_ufix_valid_p2;
reg  [5:0]          lv_ufix_idx_p2;
reg  [4:0]          lv_ufix_end_p2;
reg                 lv_ufix_taken_p2;
reg  [63:0]         lv_ufix_target_p2;
reg                 lv_rgn_valid_p2;
reg  [4:0]          lv_rgn_entry_p2;
reg                 lv_rgn_guard_p2;
reg  [3:0]          lv_rgn_goff_p2;
reg                 lv_rgn_jumper_p2;
reg  [3:0]          lv_rgn_joff_p2;

wire [5:0]          lv_uq_valid;
reg                 lv_uq_ready;
wire [6*64-1:0]     lv_uq_pc;
wire [6*32-1:0]     lv_uq_insn;
wire [5:0]          lv_uq_rvc;
wire [6*4-1:0]      lv_uq_off;
wire [6*6-1:0]      lv_uq_ftq_idx;
wire [5:0]          lv_uq_blk_end;
wire [5:0]          lv_uq_seg_end;
wire [5:0]          lv_uq_pred_taken;
wire [6*64-1:0]     lv_uq_pred_target;
wire [6*2-1:0]      lv_uq_br_slot;
wire [6*4-1:0]      lv_uq_fu;
wire [6*6-1:0]      lv_uq_op;
wire [6*32-1:0]     lv_uq_imm;
wire [5:0]          lv_uq_use_imm;
wire [5:0]          lv_uq_src1_valid;
wire [5:0]          lv_uq_src1_class;
wire [6*5-1:0]      lv_uq_src1_lreg;
wire [5:0]          lv_uq_src2_valid;
wire [5:0]          lv_uq_src2_class;
wire [6*5-1:0]      lv_uq_src2_lreg;
wire [5:0]          lv_uq_src3_valid;
wire [5:0]          lv_uq_src3_class;
wire [6*5-1:0]      lv_uq_src3_lreg;
wire [5:0]          lv_uq_dst_valid;
wire [5:0]          lv_uq_dst_class;
wire [6*5-1:0]      lv_uq_dst_lreg;
wire [6*3-1:0]      lv_uq_cfi;
wire [5:0]          lv_uq_ckpt;
wire [5:0]          lv_uq_rgn_valid;
wire [6*5-1:0]      lv_uq_rgn_entry;
wire [5:0]          lv_uq_rgn_guard;
wire [5:0]          lv_uq_rgn_jumper;
wire                lv_uq_fix_valid;
wire [5:0]          lv_uq_fix_idx;
wire [4:0]          lv_uq_fix_end;
wire                lv_uq_fix_taken;
wire [63:0]         lv_uq_fix_target;
wire                lv_uq_fix_rgn_valid;
wire [4:0]          lv_uq_fix_rgn_entry;
wire                lv_uq_fix_rgn_guard;
wire [3:0]          lv_uq_fix_rgn_goff;
wire                lv_uq_fix_rgn_jumper;
wire [3:0]          lv_uq_fix_rgn_joff;
wire                lv_uo_src;
wire [2:0]          lv_uo_fetch_run;
reg  [2:0]          lv_uo_pop;

reg  [5:0]          lv_de_valid;
reg                 lv_de_ready;
reg                 lv_de_src;
reg  [6*64-1:0]     lv_de_pc;
reg  [6*4-1:0]      lv_de_off;
reg  [5:0]          lv_de_tail;
reg  [6*32-1:0]     lv_de_insn;
reg  [5:0]          lv_de_rvc;
reg  [6*6-1:0]      lv_de_ftq_idx;
reg  [5:0]          lv_de_blk_end;
reg  [6*4-1:0]      lv_de_fu;
reg  [6*6-1:0]      lv_de_op;
reg  [6*32-1:0]     lv_de_imm;
reg  [5:0]          lv_de_use_imm;
reg  [5:0]          lv_de_src1_valid;
reg  [5:0]          lv_de_src1_class;
reg  [6*5-1:0]      lv_de_src1_lreg;
reg  [5:0]          lv_de_src2_valid;
reg  [5:0]          lv_de_src2_class;
reg  [6*5-1:0]      lv_de_src2_lreg;
reg  [5:0]          lv_de_src3_valid;
reg  [5:0]          lv_de_src3_class;
reg  [6*5-1:0]      lv_de_src3_lreg;
reg  [5:0]          lv_de_dst_valid;
reg  [5:0]          lv_de_dst_class;
reg  [6*5-1:0]      lv_de_dst_lreg;
reg  [6*3-1:0]      lv_de_cfi;
reg  [5:0]          lv_de_ckpt_valid;
reg  [6*2-1:0]      lv_de_flt;

wire                lv_evt_uc_hit;
wire                lv_evt_uc_miss;
wire [2:0]          lv_evt_uc_blk_cache;
wire [2:0]          lv_evt_uc_blk_fetch;
wire                lv_evt_uc_build;
wire                lv_evt_uc_drop;
wire                lv_evt_uc_inval;

lv_uopc u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lv_ctl_uopc_en        (lv_ctl_uopc_en),
    .lv_bred_valid         (lv_bred_valid),
    .lv_bred_kind          (lv_bred_kind),
    .lv_bred_priv          (lv_bred_priv),
    .lv_bred_satp          (lv_bred_satp),
    .lv_flush_all          (lv_flush_all),
    .lv_flush_mask         (lv_flush_mask),
    .lv_fetch_valid_f0     (lv_fetch_valid_f0),
    .lv_fetch_pc_f0        (lv_fetch_pc_f0),
    .lv_fetch_idx_f0       (lv_fetch_idx_f0),
    .lv_fetch_uc_ok_f0     (lv_fetch_uc_ok_f0),
    .lv_fetch_drop_f0      (lv_fetch_drop_f0),
    .lv_fetch_base_f0      (lv_fetch_base_f0),
    .lv_fetch_join_f0      (lv_fetch_join_f0),
    .lv_fetch_ready_f0     (lv_fetch_ready_f0),
    .lv_ic_fetch_valid_f0  (lv_ic_fetch_valid_f0),
    .lv_ic_fetch_ready_f0  (lv_ic_fetch_ready_f0),
    .lv_uc_hit_f0          (lv_uc_hit_f0),
    .lv_uc_end_f0          (lv_uc_end_f0),
    .lv_uc_strad_f0        (lv_uc_strad_f0),
    .lv_uc_idx_u1          (lv_uc_idx_u1),
    .lv_ubi_end_u1         (lv_ubi_end_u1),
    .lv_ubi_taken_u1       (lv_ubi_taken_u1),
    .lv_ubi_tslot_u1       (lv_ubi_tslot_u1),
    .lv_ubi_target_u1      (lv_ubi_target_u1),
    .lv_ubi_slot_u1        (lv_ubi_slot_u1),
    .lv_urgn_valid_u1      (lv_urgn_valid_u1),
    .lv_urgn_entry_u1      (lv_urgn_entry_u1),
    .lv_urgn_guard_u1      (lv_urgn_guard_u1),
    .lv_urgn_goff_u1       (lv_urgn_goff_u1),
    .lv_urgn_jumper_u1     (lv_urgn_jumper_u1),
    .lv_urgn_joff_u1       (lv_urgn_joff_u1),
    .lv_urgn_adopt_u1      (lv_urgn_adopt_u1),
    .lv_urgn_adopt_lo_u1   (lv_urgn_adopt_lo_u1),
    .lv_urgn_adopt_hi_u1   (lv_urgn_adopt_hi_u1),
    .lv_urgn_reconv_u1     (lv_urgn_reconv_u1),
    .lv_urgn_target_u1     (lv_urgn_target_u1),
    .lv_urgn_gpc_u1        (lv_urgn_gpc_u1),
    .lv_urgn_type3_u1      (lv_urgn_type3_u1),
    .lv_urgn_grvc_u1       (lv_urgn_grvc_u1),
    .lv_upd_valid_u2       (lv_upd_valid_u2),
    .lv_upd_idx_u2         (lv_upd_idx_u2),
    .lv_upd_off_u2         (lv_upd_off_u2),
    .lv_upd_rvc_u2         (lv_upd_rvc_u2),
    .lv_upd_cfi_u2         (lv_upd_cfi_u2),
    .lv_upd_target_u2      (lv_upd_target_u2),
    .lv_upd_jumper_u2      (lv_upd_jumper_u2),
    .lv_uc_done_u2         (lv_uc_done_u2),
    .lv_uc_done_idx_u2     (lv_uc_done_idx_u2),
    .lv_ufix_valid_p2      (lv_ufix_valid_p2),
    .lv_ufix_idx_p2        (lv_ufix_idx_p2),
    .lv_ufix_end_p2        (lv_ufix_end_p2),
    .lv_ufix_taken_p2      (lv_ufix_taken_p2),
    .lv_ufix_target_p2     (lv_ufix_target_p2),
    .lv_rgn_valid_p2       (lv_rgn_valid_p2),
    .lv_rgn_entry_p2       (lv_rgn_entry_p2),
    .lv_rgn_guard_p2       (lv_rgn_guard_p2),
    .lv_rgn_goff_p2        (lv_rgn_goff_p2),
    .lv_rgn_jumper_p2      (lv_rgn_jumper_p2),
    .lv_rgn_joff_p2        (lv_rgn_joff_p2),
    .lv_uq_valid           (lv_uq_valid),
    .lv_uq_ready           (lv_uq_ready),
    .lv_uq_pc              (lv_uq_pc),
    .lv_uq_insn            (lv_uq_insn),
    .lv_uq_rvc             (lv_uq_rvc),
    .lv_uq_off             (lv_uq_off),
    .lv_uq_ftq_idx         (lv_uq_ftq_idx),
    .lv_uq_blk_end         (lv_uq_blk_end),
    .lv_uq_seg_end         (lv_uq_seg_end),
    .lv_uq_pred_taken      (lv_uq_pred_taken),
    .lv_uq_pred_target     (lv_uq_pred_target),
    .lv_uq_br_slot         (lv_uq_br_slot),
    .lv_uq_fu              (lv_uq_fu),
    .lv_uq_op              (lv_uq_op),
    .lv_uq_imm             (lv_uq_imm),
    .lv_uq_use_imm         (lv_uq_use_imm),
    .lv_uq_src1_valid      (lv_uq_src1_valid),
    .lv_uq_src1_class      (lv_uq_src1_class),
    .lv_uq_src1_lreg       (lv_uq_src1_lreg),
    .lv_uq_src2_valid      (lv_uq_src2_valid),
    .lv_uq_src2_class      (lv_uq_src2_class),
    .lv_uq_src2_lreg       (lv_uq_src2_lreg),
    .lv_uq_src3_valid      (lv_uq_src3_valid),
    .lv_uq_src3_class      (lv_uq_src3_class),
    .lv_uq_src3_lreg       (lv_uq_src3_lreg),
    .lv_uq_dst_valid       (lv_uq_dst_valid),
    .lv_uq_dst_class       (lv_uq_dst_class),
    .lv_uq_dst_lreg        (lv_uq_dst_lreg),
    .lv_uq_cfi             (lv_uq_cfi),
    .lv_uq_ckpt            (lv_uq_ckpt),
    .lv_uq_rgn_valid       (lv_uq_rgn_valid),
    .lv_uq_rgn_entry       (lv_uq_rgn_entry),
    .lv_uq_rgn_guard       (lv_uq_rgn_guard),
    .lv_uq_rgn_jumper      (lv_uq_rgn_jumper),
    .lv_uq_fix_valid       (lv_uq_fix_valid),
    .lv_uq_fix_idx         (lv_uq_fix_idx),
    .lv_uq_fix_end         (lv_uq_fix_end),
    .lv_uq_fix_taken       (lv_uq_fix_taken),
    .lv_uq_fix_target      (lv_uq_fix_target),
    .lv_uq_fix_rgn_valid   (lv_uq_fix_rgn_valid),
    .lv_uq_fix_rgn_entry   (lv_uq_fix_rgn_entry),
    .lv_uq_fix_rgn_guard   (lv_uq_fix_rgn_guard),
    .lv_uq_fix_rgn_goff    (lv_uq_fix_rgn_goff),
    .lv_uq_fix_rgn_jumper  (lv_uq_fix_rgn_jumper),
    .lv_uq_fix_rgn_joff    (lv_uq_fix_rgn_joff),
    .lv_uo_src             (lv_uo_src),
    .lv_uo_fetch_run       (lv_uo_fetch_run),
    .lv_uo_pop             (lv_uo_pop),
    .lv_de_valid           (lv_de_valid),
    .lv_de_ready           (lv_de_ready),
    .lv_de_src             (lv_de_src),
    .lv_de_pc              (lv_de_pc),
    .lv_de_off             (lv_de_off),
    .lv_de_tail            (lv_de_tail),
    .lv_de_insn            (lv_de_insn),
    .lv_de_rvc             (lv_de_rvc),
    .lv_de_ftq_idx         (lv_de_ftq_idx),
    .lv_de_blk_end         (lv_de_blk_end),
    .lv_de_fu              (lv_de_fu),
    .lv_de_op              (lv_de_op),
    .lv_de_imm             (lv_de_imm),
    .lv_de_use_imm         (lv_de_use_imm),
    .lv_de_src1_valid      (lv_de_src1_valid),
    .lv_de_src1_class      (lv_de_src1_class),
    .lv_de_src1_lreg       (lv_de_src1_lreg),
    .lv_de_src2_valid      (lv_de_src2_valid),
    .lv_de_src2_class      (lv_de_src2_class),
    .lv_de_src2_lreg       (lv_de_src2_lreg),
    .lv_de_src3_valid      (lv_de_src3_valid),
    .lv_de_src3_class      (lv_de_src3_class),
    .lv_de_src3_lreg       (lv_de_src3_lreg),
    .lv_de_dst_valid       (lv_de_dst_valid),
    .lv_de_dst_class       (lv_de_dst_class),
    .lv_de_dst_lreg        (lv_de_dst_lreg),
    .lv_de_cfi             (lv_de_cfi),
    .lv_de_ckpt_valid      (lv_de_ckpt_valid),
    .lv_de_flt             (lv_de_flt),
    .lv_evt_uc_hit         (lv_evt_uc_hit),
    .lv_evt_uc_miss        (lv_evt_uc_miss),
    .lv_evt_uc_blk_cache   (lv_evt_uc_blk_cache),
    .lv_evt_uc_blk_fetch   (lv_evt_uc_blk_fetch),
    .lv_evt_uc_build       (lv_evt_uc_build),
    .lv_evt_uc_drop        (lv_evt_uc_drop),
    .lv_evt_uc_inval       (lv_evt_uc_inval)
);

// =============================================================================
// Random numbers
// =============================================================================

longint unsigned rng_state;

function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545F4914F6CDD1D) >> 32);
endfunction

function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
endfunction

function automatic bit chance(input int permille);
    return below(1000) < permille;
endfunction

function automatic int span(input int low, input int high);
    return low + int'(below(high - low + 1));
endfunction

// =============================================================================
// FTQ entries and the block generator
// =============================================================================

typedef struct {
    bit          live;
    logic [63:0] start;
    bit          tail;
    uop_t        list [16];
    int          n;
    int          fend;
    int          last;
    binfo_t      bi;
    bit          cache;
    int          lend;
    bit          strad;
    bit          started;
    bit          rest_wait;
    bit          rest_sent;
    longint      t_hit;
    longint      t_p2;
    bit          fixed;
    bit          redirected;
    bit          done_seen;
} entry_t;

uopc_model   model;
entry_t      ent [48];
int          live [$];
int          alloc_idx;
logic [63:0] pool [$];
longint unsigned ctx_gen;
logic [15:0] ctx_asid;
logic [1:0]  ctx_priv;

// Block information read by u1, from the entry the DUT names
binfo_t bi_u1;
always @* bi_u1 = ent[lv_uc_idx_u1].bi;
assign lv_ubi_end_u1     = bi_u1.bend;
assign lv_ubi_taken_u1   = bi_u1.taken;
assign lv_ubi_tslot_u1   = bi_u1.tslot;
assign lv_ubi_target_u1  = bi_u1.target;
assign lv_ubi_slot_u1    = bi_u1.slot;
assign lv_urgn_valid_u1  = bi_u1.rgn_valid;
assign lv_urgn_entry_u1  = bi_u1.rgn_entry;
assign lv_urgn_guard_u1  = bi_u1.rgn_guard;
assign lv_urgn_goff_u1   = bi_u1.rgn_goff;
assign lv_urgn_jumper_u1 = bi_u1.rgn_jumper;
assign lv_urgn_joff_u1   = bi_u1.rgn_joff;

function automatic longint unsigned ctx_word();
    return (ctx_gen << 20) ^ (longint'(ctx_asid) << 2) ^ longint'(ctx_priv);
endfunction

function automatic logic [8:0] slot_of(input uop_t u);
    logic [8:0] s;
    s = '0;
    s[LV_SI_VALID] = 1;
    s[LV_SI_OFF_HI:LV_SI_OFF_LO] = u.off;
    s[LV_SI_CFI_HI:LV_SI_CFI_LO] = u.cfi;
    s[LV_SI_RVC] = u.rvc;
    return s;
endfunction

function automatic int uop_end(input uop_t u);
    return int'(u.off) + (u.rvc ? 1 : 2);
endfunction

// Pool of block starts. With one_set every start maps to set 13.
function automatic void make_pool();
    logic [63:0] va;
    pool.delete();
    for (int i = 0; i < pool_n; i++) begin
        va = {32'h0, rand32()} & 64'h0000_0000_001F_FFFE;
        va = va | 64'h8000_0000;
        if (chance(150)) va[11:1] = 11'h7F0 | 11'(below(16));
        // Outside the set modes every set holds at most two starts, so no way is replaced
        if (one_set) va[9:5] = 5'd13 ^ {1'b0, va[4:1]} ^ va[14:10];
        else va[9:5] = 5'(i) ^ {1'b0, va[4:1]} ^ va[14:10];
        pool.push_back(va);
    end
endfunction

function automatic bit start_tail(input logic [63:0] start);
    return (mix64(start ^ 64'h5A5A) & 3) == 0;
endfunction

// Prediction of one block: end, direction, target and slots
function automatic void predict(inout entry_t e);
    int first_jal, pick, other, lim;
    uop_t u;
    int cands [$];
    lim = page_limit(e.start);
    first_jal = e.n - 1;
    for (int i = e.n - 1; i >= 0; i--) if (is_jal(e.list[i].cfi)) first_jal = i;
    if (one_set == 1 && first_jal > 7) first_jal = 7;
    foreach (e.list[i]) if (i <= first_jal && e.list[i].cfi != LV_CFI_NONE) cands.push_back(i);
    if (cands.size() > 0 && (chance(500) || is_jal(e.list[first_jal].cfi)))
        pick = cands[below(cands.size())];
    else
        pick = first_jal;
    if (chance(short_pm)) pick = below(pick + 1);
    u = e.list[pick];
    e.bi = '0;
    e.bi.taken = u.cfi != LV_CFI_NONE && (is_jal(u.cfi) || chance(700));
    if (!u.rvc && int'(u.off) == lim - 1 && lim < 16) e.bi.taken = 0;
    if (e.bi.taken) begin
        e.fend = uop_end(u);
        e.bi.target = (u.cfi == LV_CFI_BR || is_jal(u.cfi)) ? enc_target(u) : {32'h0, rand32() & 32'hFFFF_FFFE};
    end else begin
        e.fend = (pick == e.n - 1) ? lim : uop_end(u);
    end
    if (e.fend > 16 && !e.bi.taken) e.fend = 16;
    e.bi.bend = 5'(e.fend);
    e.last = pick;

    // Slots: the ending one and a not-taken branch before it
    other = -1;
    for (int i = 0; i < pick; i++) if (e.list[i].cfi == LV_CFI_BR && chance(400)) other = i;
    if (e.bi.taken && other >= 0) begin
        e.bi.slot = {slot_of(u), slot_of(e.list[other])};
        e.bi.tslot = 1;
    end else if (e.bi.taken) begin
        e.bi.slot = {9'h0, slot_of(u)};
        e.bi.tslot = 0;
    end else if (other >= 0) begin
        e.bi.slot = {9'h0, slot_of(e.list[other])};
    end

    // Region fields
    if (chance(300)) begin
        e.bi.rgn_valid = 1;
        e.bi.rgn_entry = 5'(below(32));
        for (int i = 0; i <= pick; i++)
            if (e.list[i].cfi == LV_CFI_BR && chance(500)) begin
                e.bi.rgn_guard = 1;
                e.bi.rgn_goff = e.list[i].off;
            end
        if (chance(200)) begin
            e.bi.rgn_jumper = 1;
            e.bi.rgn_joff = e.list[below(pick + 1)].off;
        end
    end
endfunction

// A p1 rewrite at the u1 read that the predecode check must catch
function automatic void spoil(inout entry_t e);
    int k, c;
    uop_t u;
    c = below(4);
    case (c)
        0: begin
            e.bi.target = e.bi.target ^ 64'h40;
        end
        1: begin
            k = below(e.last + 1);
            u = e.list[k];
            e.bi.slot[8:0] = slot_of(u);
            e.bi.slot[LV_SI_CFI_HI:LV_SI_CFI_LO] = u.cfi ^ 3'b011;
            if (e.bi.tslot == 0) e.bi.taken = 0;
        end
        2: begin
            for (int i = 0; i <= e.last; i++)
                if (!e.list[i].rvc && uop_end(e.list[i]) <= page_limit(e.start) && uop_end(e.list[i]) <= e.fend) begin
                    e.bi.bend = 5'(e.list[i].off + 1);
                    e.bi.taken = 0;
                    e.bi.slot = '0;
                    break;
                end
        end
        default: begin
            e.bi.taken = 0;
        end
    endcase
endfunction

function automatic int alloc_block();
    int idx;
    entry_t e;
    idx = alloc_idx;
    alloc_idx = (alloc_idx + 1) % 48;
    e = ent[idx];
    e.live = 1;
    e.start = pool[below(pool.size())];
    // Fetch the block whose longer line is half written, to hit between the two writes
    if (steer_pm > 0 && model.wr_state == LV_UC_WR_PART0 && model.bq.size() > 0 && model.bq[0].two &&
        chance(steer_pm))
        e.start = model.bq[0].start;
    e.tail = start_tail(e.start);
    e.n = gen_block(e.start, e.tail, ctx_word(), cfi_pm, e.list);
    for (int i = 0; i < e.n; i++) e.list[i].idx = 6'(idx);
    predict(e);
    if (chance(fault_pm)) e.list[e.last].flt = 2'(1 + below(3));
    e.cache = 0;
    e.started = 0;
    e.rest_wait = 0;
    e.rest_sent = 0;
    e.fixed = 0;
    e.redirected = 0;
    e.done_seen = 0;
    e.t_p2 = -1;
    ent[idx] = e;
    live.push_back(idx);
    return idx;
endfunction

// =============================================================================
// Fetch path, order and decode
// =============================================================================

typedef struct {
    int     idx;
    longint ready_at;
    uop_t   uops [$];
} seg_t;

seg_t   fpath [$];
ord_t   segs [$];

// Current f0 request
bit          req_valid;
int          req_idx;
bit          req_rest;
bit          req_uc_ok;

// Decode register
int          de_n;
int          fetch_take_n;
bit          de_src_q;
uop_t        de [6];
bit          col_closed;

// Mask issued this cycle and last cycle
logic [47:0] mask_now;
logic [47:0] mask_last;

cyc_in_t     cin;
longint      cyc;
int          errors;
string       first_error;
longint      last_progress;

// Event totals
int dut_ev [7];
int mod_ev [7];
int mod_ev_prev [7];

// Cover counts of the testbench
int cv_rest, cv_fault, cv_spoil, cv_fix_sent, cv_mask, cv_flush, cv_inval [3], cv_en_toggle, cv_resets;
int cv_first_after_rst, cv_mixed_take, cv_pd_cut, fix_pops;

function automatic void fail(input string what);
    errors++;
    if (errors == 1) first_error = what;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
    if (errors >= 200) begin
        $display("FAIL %s: %s", test_name, first_error);
        $finish;
    end
endfunction

function automatic int live_pos(input int idx);
    foreach (live[i]) if (live[i] == idx) return i;
    return -1;
endfunction

function automatic void drop_entries(input logic [47:0] m);
    for (int i = live.size() - 1; i >= 0; i--)
        if (m[live[i]]) begin
            ent[live[i]].live = 0;
            live.delete(i);
        end
    for (int i = fpath.size() - 1; i >= 0; i--) if (m[fpath[i].idx]) fpath.delete(i);
    for (int i = segs.size() - 1; i >= 0; i--) if (m[segs[i].idx]) segs.delete(i);
    if (req_valid && m[req_idx]) req_valid = 0;
endfunction

function automatic void flush_everything();
    foreach (live[i]) ent[live[i]].live = 0;
    live.delete();
    fpath.delete();
    segs.delete();
    req_valid = 0;
    de_n = 0;
    col_closed = 1;
endfunction

// Younger entries than live position pos, as a mask
function automatic logic [47:0] younger_mask(input int pos);
    logic [47:0] m;
    m = '0;
    for (int i = pos + 1; i < live.size(); i++) m[live[i]] = 1;
    return m;
endfunction

// =============================================================================
// Port packing
// =============================================================================

function automatic uop_t uq_slot(input int k);
    uop_t u;
    u = '0;
    u.pc          = lv_uq_pc[k*64 +: 64];
    u.insn        = lv_uq_insn[k*32 +: 32];
    u.rvc         = lv_uq_rvc[k];
    u.off         = lv_uq_off[k*4 +: 4];
    u.idx         = lv_uq_ftq_idx[k*6 +: 6];
    u.blk_end     = lv_uq_blk_end[k];
    u.seg_end     = lv_uq_seg_end[k];
    u.pred_taken  = lv_uq_pred_taken[k];
    u.pred_target = lv_uq_pred_target[k*64 +: 64];
    u.br_slot     = lv_uq_br_slot[k*2 +: 2];
    u.fu          = lv_uq_fu[k*4 +: 4];
    u.op          = lv_uq_op[k*6 +: 6];
    u.imm         = lv_uq_imm[k*32 +: 32];
    u.use_imm     = lv_uq_use_imm[k];
    u.src1        = {lv_uq_src1_lreg[k*5 +: 5], lv_uq_src1_class[k], lv_uq_src1_valid[k]};
    u.src2        = {lv_uq_src2_lreg[k*5 +: 5], lv_uq_src2_class[k], lv_uq_src2_valid[k]};
    u.src3        = {lv_uq_src3_lreg[k*5 +: 5], lv_uq_src3_class[k], lv_uq_src3_valid[k]};
    u.dst         = {lv_uq_dst_lreg[k*5 +: 5], lv_uq_dst_class[k], lv_uq_dst_valid[k]};
    u.cfi         = lv_uq_cfi[k*3 +: 3];
    u.ckpt        = lv_uq_ckpt[k];
    u.rgn_valid   = lv_uq_rgn_valid[k];
    u.rgn_entry   = lv_uq_rgn_entry[k*5 +: 5];
    u.rgn_guard   = lv_uq_rgn_guard[k];
    u.rgn_jumper  = lv_uq_rgn_jumper[k];
    return u;
endfunction

function automatic uop_t de_slot(input int k);
    uop_t u;
    u = '0;
    u.pc      = lv_de_pc[k*64 +: 64];
    u.off     = lv_de_off[k*4 +: 4];
    u.tail    = lv_de_tail[k];
    u.insn    = lv_de_insn[k*32 +: 32];
    u.rvc     = lv_de_rvc[k];
    u.idx     = lv_de_ftq_idx[k*6 +: 6];
    u.blk_end = lv_de_blk_end[k];
    u.fu      = lv_de_fu[k*4 +: 4];
    u.op      = lv_de_op[k*6 +: 6];
    u.imm     = lv_de_imm[k*32 +: 32];
    u.use_imm = lv_de_use_imm[k];
    u.src1    = {lv_de_src1_lreg[k*5 +: 5], lv_de_src1_class[k], lv_de_src1_valid[k]};
    u.src2    = {lv_de_src2_lreg[k*5 +: 5], lv_de_src2_class[k], lv_de_src2_valid[k]};
    u.src3    = {lv_de_src3_lreg[k*5 +: 5], lv_de_src3_class[k], lv_de_src3_valid[k]};
    u.dst     = {lv_de_dst_lreg[k*5 +: 5], lv_de_dst_class[k], lv_de_dst_valid[k]};
    u.cfi     = lv_de_cfi[k*3 +: 3];
    u.ckpt    = lv_de_ckpt_valid[k];
    u.flt     = lv_de_flt[k*2 +: 2];
    return u;
endfunction

task automatic drive_de();
    lv_de_valid = '0;
    lv_de_src   = de_src_q;
    for (int k = 0; k < 6; k++) begin
        uop_t u;
        u = (k < de_n) ? de[k] : '0;
        lv_de_valid[k]           = k < de_n;
        lv_de_pc[k*64 +: 64]     = u.pc;
        lv_de_off[k*4 +: 4]      = u.off;
        lv_de_tail[k]            = u.tail;
        lv_de_insn[k*32 +: 32]   = u.insn;
        lv_de_rvc[k]             = u.rvc;
        lv_de_ftq_idx[k*6 +: 6]  = u.idx;
        lv_de_blk_end[k]         = u.blk_end;
        lv_de_fu[k*4 +: 4]       = u.fu;
        lv_de_op[k*6 +: 6]       = u.op;
        lv_de_imm[k*32 +: 32]    = u.imm;
        lv_de_use_imm[k]         = u.use_imm;
        lv_de_src1_valid[k]      = u.src1[0];
        lv_de_src1_class[k]      = u.src1[1];
        lv_de_src1_lreg[k*5 +: 5] = u.src1[6:2];
        lv_de_src2_valid[k]      = u.src2[0];
        lv_de_src2_class[k]      = u.src2[1];
        lv_de_src2_lreg[k*5 +: 5] = u.src2[6:2];
        lv_de_src3_valid[k]      = u.src3[0];
        lv_de_src3_class[k]      = u.src3[1];
        lv_de_src3_lreg[k*5 +: 5] = u.src3[6:2];
        lv_de_dst_valid[k]       = u.dst[0];
        lv_de_dst_class[k]       = u.dst[1];
        lv_de_dst_lreg[k*5 +: 5] = u.dst[6:2];
        lv_de_cfi[k*3 +: 3]      = u.cfi;
        lv_de_ckpt_valid[k]      = u.ckpt;
        lv_de_flt[k*2 +: 2]      = u.flt;
    end
endtask

// =============================================================================
// Stimulus of one cycle, driven after the clock edge
// =============================================================================

int  rst_left;
int  next_rst;
bit  first_after_rst;

task automatic drive_inputs();
    int pos, x, idx, ctx_pick;
    entry_t e;

    lv_bred_valid     = 0;
    lv_flush_all      = 0;
    lv_ufix_valid_p2  = 0;
    mask_now          = '0;
    lv_fetch_valid_f0 = 0;
    lv_fetch_join_f0  = 0;

    // Reset schedule. The decode register is reset too, so the build port stays idle.
    if (rst_left > 0) begin
        rst_n = 0;
        rst_left--;
        de_n = 0;
        lv_flush_mask = '0;
        drive_de();
        return;
    end
    if (!rst_n) first_after_rst = 1;
    rst_n = 1;
    if (next_rst > 0 && cyc >= next_rst) begin
        rst_left = span(rst_min, rst_max);
        next_rst = cyc + span(100, 1500);
        rst_n = 0;
        rst_left--;
        de_n = 0;
        cv_resets++;
        lv_flush_mask = '0;
        drive_de();
        return;
    end

    // Enable toggles only between blocks, so that no block straddles the change
    if (en_pm > 0 && col_closed && de_n == 0 && chance(en_pm)) begin
        lv_ctl_uopc_en = !lv_ctl_uopc_en;
        cv_en_toggle++;
    end

    // Full flush, with a back-end redirect most of the time
    if (chance(flush_pm) && !first_after_rst) begin
        lv_flush_all = 1;
        if (chance(bred_pm)) begin
            lv_bred_valid = 1;
            lv_bred_kind  = chance(inval_pm) ? 3'(LV_BRK_FENCEI + below(3)) : (chance(500) ? LV_BRK_TRAP : LV_BRK_XRET);
            // Two contexts, ASID 0 in U mode as after reset and ASID 1 in S mode
            ctx_pick      = below(2);
            lv_bred_priv  = ctx_pick ? LV_PRIV_S : LV_PRIV_U;
            lv_bred_satp  = {4'd8, 16'(ctx_pick), 44'h0};
        end
    end

    // Predecode redirect of u2 squashes younger blocks
    if (!lv_flush_all && lv_upd_valid_u2) begin
        pos = live_pos(lv_upd_idx_u2);
        if (pos >= 0) mask_now |= younger_mask(pos);
    end

    // p2 change of a cache-path block, with its younger blocks squashed
    if (!lv_flush_all) foreach (live[i]) begin
        e = ent[live[i]];
        if (e.cache && e.t_p2 == cyc && !lv_ufix_valid_p2 && !mask_last[live[i]] && !mask_now[live[i]]) begin
            int ends [$];
            int keep;
            keep = (e.fend < e.lend + e.strad) ? e.fend : e.lend + e.strad;
            for (int k = 0; k <= e.last; k++)
                if (uop_end(e.list[k]) <= keep && uop_end(e.list[k]) > (e.tail ? 1 : 0)) ends.push_back(uop_end(e.list[k]));
            if (ends.size() == 0) continue;
            lv_ufix_valid_p2  = 1;
            lv_ufix_idx_p2    = 6'(live[i]);
            lv_ufix_end_p2    = 5'(ends[below(ends.size())]);
            lv_ufix_taken_p2  = chance(500);
            lv_ufix_target_p2 = {32'h0, rand32() & 32'hFFFF_FFFE};
            lv_rgn_valid_p2   = chance(500);
            lv_rgn_entry_p2   = 5'(below(32));
            lv_rgn_guard_p2   = lv_rgn_valid_p2 && chance(300);
            lv_rgn_goff_p2    = e.list[below(e.last + 1)].off;
            lv_rgn_jumper_p2  = lv_rgn_valid_p2 && chance(200);
            lv_rgn_joff_p2    = e.list[below(e.last + 1)].off;
            mask_now |= younger_mask(i);
            cv_fix_sent++;
        end
    end

    // Random partial flush of blocks that decode has not started
    if (!lv_flush_all && chance(mask_pm) && live.size() > 0) begin
        pos = live.size();
        for (int i = live.size() - 1; i >= 0; i--)
            if (!ent[live[i]].started && !(ent[live[i]].cache && ent[live[i]].t_p2 >= cyc)) pos = i;
            else break;
        if (pos < live.size()) begin
            x = span(pos - 1, live.size() - 1);
            mask_now |= younger_mask(x);
            if (chance(300)) begin
                idx = below(48);
                if (!ent[idx].live) mask_now[idx] = 1;
            end
            cv_mask++;
        end
    end
    lv_flush_mask = lv_flush_all ? '1 : mask_now;

    // f0 request
    // A flush cycle offers no new block, which the flush would have missed
    if (!req_valid && !lv_flush_all && mask_now == '0) begin
        // A rest goes first, and nothing younger waits ahead of it
        bit blocked;
        blocked = 0;
        foreach (live[i]) begin
            e = ent[live[i]];
            if (e.cache && e.rest_wait && !e.rest_sent) begin
                blocked = 1;
                if (!e.redirected && e.done_seen && e.t_p2 < cyc) begin
                    req_valid = 1;
                    req_idx   = live[i];
                    req_rest  = 1;
                    req_uc_ok = chance(500);
                end
                break;
            end
        end
        if (!blocked && live.size() < LIVE_MAX && (chance(fetch_pm) || first_after_rst)) begin
            req_idx   = alloc_block();
            req_valid = 1;
            req_rest  = 0;
            req_uc_ok = chance(uc_ok_pm);
        end
    end
    if (req_valid && !lv_flush_all) begin
        e = ent[req_idx];
        lv_fetch_valid_f0 = 1;
        lv_fetch_idx_f0   = 6'(req_idx);
        lv_fetch_uc_ok_f0 = req_uc_ok;
        lv_fetch_drop_f0  = req_rest ? 1'b0 : e.tail;
        lv_fetch_base_f0  = req_rest ? 5'(e.lend) : 5'd0;
        lv_fetch_pc_f0    = req_rest ? e.start + 64'(2 * e.lend) : e.start;
    end
    lv_ic_fetch_ready_f0 = chance(ic_ready_pm);
    lv_de_ready = chance(de_ready_pm);
    drive_de();
endtask

// p2 change in the decode register
function automatic void fix_de(input logic [5:0] idx, input logic [4:0] fend);
    int n, last;
    n = 0;
    last = -1;
    for (int k = 0; k < de_n; k++) begin
        if (de[k].idx == idx && de[k].off >= fend) continue;
        de[n] = de[k];
        if (de[k].idx == idx) last = n;
        n++;
    end
    de_n = n;
    if (last >= 0 && uop_end(de[last]) >= int'(fend)) begin
        de[last].blk_end = 1;
        de[last].seg_end = 1;
    end
endfunction

// Decode takes a group once the cache outputs of the cycle have settled
task automatic drive_take();
    int n, pops, runs, ck;
    bit take;
    lv_uq_ready = 0;
    lv_uo_pop   = 0;
    take = rst_n && !lv_flush_all && mask_last == '0 && (de_n == 0 || lv_de_ready) && chance(take_pm);

    // A p2 change that ends a block inside the decode register completes its segment there
    if (rst_n && !lv_flush_all && lv_uq_fix_valid) begin
        int last;
        bit ended;
        last = -1;
        ended = 0;
        for (int k = 0; k < de_n; k++) begin
            if (de[k].idx == lv_uq_fix_idx && de[k].off < lv_uq_fix_end) last = k;
            if (de[k].idx == lv_uq_fix_idx && de[k].seg_end) ended = 1;
        end

        // The register shows the change in this cycle, also to rename
        fix_de(lv_uq_fix_idx, lv_uq_fix_end);
        drive_de();

        if (last >= 0 && !ended && uop_end(de[last]) >= int'(lv_uq_fix_end)) begin
            lv_uo_pop = 1;
            fix_pops++;
            return;
        end
    end
    if (!take || segs.size() == 0) return;
    if (segs[0].path == LV_UC_PATH_CACHE) begin
        // A partial flush never reaches the decode register, so decode holds off a masked block
        for (int k = 0; k < 6; k++) if (lv_uq_valid[k] && mask_now[lv_uq_ftq_idx[k*6 +: 6]]) return;
        lv_uq_ready = 1;
        pops = 0;
        for (int k = 0; k < 6; k++) if (lv_uq_valid[k] && lv_uq_seg_end[k]) pops++;
        lv_uo_pop = 3'(pops);
    end else begin
        runs = 0;
        while (runs < segs.size() && segs[runs].path == LV_UC_PATH_FETCH) runs++;
        n = 0;
        pops = 0;
        ck = 0;
        if (!chance(multi_pm)) runs = (runs > 0) ? 1 : 0;
        for (int s = 0; s < fpath.size() && s < runs && n < 6 && pops == s; s++) begin
            if (fpath[s].ready_at > cyc) break;
            for (int k = 0; k < fpath[s].uops.size(); k++) begin
                if (n == 6 || (fpath[s].uops[k].ckpt && ck > 0)) break;
                if (fpath[s].uops[k].ckpt) ck++;
                n++;
                if (k == fpath[s].uops.size() - 1) pops++;
            end
            if (n < 6 && pops == s && ck > 0) break;
        end
        for (int s = 0; s < fpath.size() && s <= pops && n > 0; s++) if (mask_now[fpath[s].idx]) return;
        lv_uo_pop = 3'(pops);
        fetch_take_n = n;
    end
endtask


// =============================================================================
// End of cycle: sample, check, and move the testbench state on
// =============================================================================

function automatic void sample_inputs();
    cin.rst         = !rst_n;
    cin.en          = lv_ctl_uopc_en;
    cin.bred_valid  = lv_bred_valid;
    cin.bred_kind   = lv_bred_kind;
    cin.bred_priv   = lv_bred_priv;
    cin.bred_satp   = lv_bred_satp;
    cin.flush_all   = lv_flush_all;
    cin.flush_mask  = lv_flush_mask;
    cin.fetch_valid = lv_fetch_valid_f0;
    cin.fetch_pc    = lv_fetch_pc_f0;
    cin.fetch_idx   = lv_fetch_idx_f0;
    cin.uc_ok       = lv_fetch_uc_ok_f0;
    cin.drop        = lv_fetch_drop_f0;
    cin.base        = lv_fetch_base_f0;
    cin.join_       = lv_fetch_join_f0;
    cin.ic_ready    = lv_ic_fetch_ready_f0;
    cin.ubi.bend       = lv_ubi_end_u1;
    cin.ubi.taken      = lv_ubi_taken_u1;
    cin.ubi.tslot      = lv_ubi_tslot_u1;
    cin.ubi.target     = lv_ubi_target_u1;
    cin.ubi.slot       = lv_ubi_slot_u1;
    cin.ubi.rgn_valid  = lv_urgn_valid_u1;
    cin.ubi.rgn_entry  = lv_urgn_entry_u1;
    cin.ubi.rgn_guard  = lv_urgn_guard_u1;
    cin.ubi.rgn_goff   = lv_urgn_goff_u1;
    cin.ubi.rgn_jumper = lv_urgn_jumper_u1;
    cin.ubi.rgn_joff   = lv_urgn_joff_u1;
    cin.ufix_valid       = lv_ufix_valid_p2;
    cin.ufix.idx         = lv_ufix_idx_p2;
    cin.ufix.fend        = lv_ufix_end_p2;
    cin.ufix.taken       = lv_ufix_taken_p2;
    cin.ufix.target      = lv_ufix_target_p2;
    cin.ufix.rgn_valid   = lv_rgn_valid_p2;
    cin.ufix.rgn_entry   = lv_rgn_entry_p2;
    cin.ufix.rgn_guard   = lv_rgn_guard_p2;
    cin.ufix.rgn_goff    = lv_rgn_goff_p2;
    cin.ufix.rgn_jumper  = lv_rgn_jumper_p2;
    cin.ufix.rgn_joff    = lv_rgn_joff_p2;
    cin.uq_ready    = lv_uq_ready;
    cin.uo_pop      = lv_uo_pop;
    cin.de_valid    = lv_de_valid;
    cin.de_ready    = lv_de_ready;
    cin.de_src      = lv_de_src;
    for (int k = 0; k < 6; k++) cin.de[k] = de_slot(k);
endfunction

function automatic string uop_diff(input uop_t a, input uop_t b);
    string s;
    s = "";
    if (a.pc != b.pc) s = {s, $sformatf(" pc %h/%h", a.pc, b.pc)};
    if (a.off != b.off) s = {s, $sformatf(" off %0d/%0d", a.off, b.off)};
    if (a.insn != b.insn || a.rvc != b.rvc) s = {s, " insn"};
    if (a.idx != b.idx) s = {s, $sformatf(" idx %0d/%0d", a.idx, b.idx)};
    if (a.blk_end != b.blk_end) s = {s, $sformatf(" blk_end %0d/%0d", a.blk_end, b.blk_end)};
    if (a.seg_end != b.seg_end) s = {s, $sformatf(" seg_end %0d/%0d", a.seg_end, b.seg_end)};
    if (a.pred_taken != b.pred_taken || a.pred_target != b.pred_target)
        s = {s, $sformatf(" pred %0d %h/%0d %h", a.pred_taken, a.pred_target, b.pred_taken, b.pred_target)};
    if (a.br_slot != b.br_slot) s = {s, $sformatf(" br_slot %0d/%0d", a.br_slot, b.br_slot)};
    if (a.fu != b.fu || a.op != b.op || a.imm != b.imm || a.use_imm != b.use_imm) s = {s, " fu/op/imm"};
    if (a.src1 != b.src1 || a.src2 != b.src2 || a.src3 != b.src3 || a.dst != b.dst) s = {s, " operands"};
    if (a.cfi != b.cfi || a.ckpt != b.ckpt) s = {s, " cfi/ckpt"};
    if (a.rgn_valid != b.rgn_valid || a.rgn_entry != b.rgn_entry || a.rgn_guard != b.rgn_guard ||
        (a.rgn_jumper != b.rgn_jumper && !b.jumper_free))
        s = {s, $sformatf(" region %0d %0d %0d %0d/%0d %0d %0d %0d", a.rgn_valid, a.rgn_entry, a.rgn_guard, a.rgn_jumper,
                          b.rgn_valid, b.rgn_entry, b.rgn_guard, b.rgn_jumper)};
    return s;
endfunction

function automatic void check_outputs();
    int ev [7];
    string d;

    if (!rst_n) begin
        if (lv_fetch_ready_f0 || lv_ic_fetch_valid_f0 || lv_uc_hit_f0 || lv_upd_valid_u2 || lv_uq_valid != 0 ||
            lv_evt_uc_hit || lv_evt_uc_miss || lv_evt_uc_blk_cache != 0 || lv_evt_uc_blk_fetch != 0 ||
            lv_evt_uc_build || lv_evt_uc_drop || lv_evt_uc_inval)
            fail("output high during reset");
        return;
    end

    // f0
    if (lv_fetch_valid_f0) begin
        if (model.x_ready_known && lv_fetch_ready_f0 !== model.x_ready)
            fail($sformatf("f0 ready %0d, expected %0d (idx %0d pc %h hit %0d)", lv_fetch_ready_f0,
                           model.x_ready, lv_fetch_idx_f0, lv_fetch_pc_f0, model.x_hit));
        if (!model.x_ready_known) model.x_ready = lv_fetch_ready_f0;
        if (model.x_ic_valid_known && lv_ic_fetch_valid_f0 !== model.x_ic_valid)
            fail($sformatf("ic fetch valid %0d, expected %0d (pc %h)", lv_ic_fetch_valid_f0, model.x_ic_valid,
                           lv_fetch_pc_f0));
        if (lv_fetch_ready_f0 && lv_uc_hit_f0 !== model.x_hit)
            fail($sformatf("f0 hit %0d, expected %0d (idx %0d pc %h uc_ok %0d tail %0d base %0d en %0d)", lv_uc_hit_f0,
                           model.x_hit, lv_fetch_idx_f0, lv_fetch_pc_f0, lv_fetch_uc_ok_f0, lv_fetch_drop_f0,
                           lv_fetch_base_f0, lv_ctl_uopc_en));
        if (lv_fetch_ready_f0 && model.x_hit && (lv_uc_end_f0 !== model.x_end || lv_uc_strad_f0 !== model.x_strad))
            fail($sformatf("hit end %0d strad %0d, expected %0d %0d", lv_uc_end_f0, lv_uc_strad_f0,
                           model.x_end, model.x_strad));
    end else if (lv_ic_fetch_valid_f0) begin
        fail("ic fetch valid without a fetch");
    end

    // u1 and u2
    if (model.x_u1_first && !model.mask_q[model.x_u1_idx] && lv_uc_idx_u1 !== 6'(model.x_u1_idx))
        fail($sformatf("u1 index %0d, expected %0d", lv_uc_idx_u1, model.x_u1_idx));
    if (model.x_u2_known) begin
        if (lv_uc_done_u2 !== model.x_u2_out || (model.x_u2_out && lv_uc_done_idx_u2 !== 6'(model.x_u2_idx)))
            fail($sformatf("u2 done %0d idx %0d, expected %0d %0d", lv_uc_done_u2, lv_uc_done_idx_u2,
                           model.x_u2_out, model.x_u2_idx));
        if (lv_upd_valid_u2 !== model.x_upd)
            fail($sformatf("u2 redirect %0d, expected %0d (idx %0d)", lv_upd_valid_u2, model.x_upd, model.x_u2_idx));
        else if (model.x_upd && (lv_upd_idx_u2 !== 6'(model.x_u2_idx) || lv_upd_off_u2 !== model.x_upd_off ||
                                 lv_upd_rvc_u2 !== model.x_upd_rvc || lv_upd_cfi_u2 !== model.x_upd_cfi ||
                                 lv_upd_target_u2 !== model.x_upd_target || lv_upd_jumper_u2 !== 1'b0))
            fail($sformatf("u2 redirect idx %0d off %0d rvc %0d cfi %0d target %h, expected %0d %0d %0d %0d %h",
                           lv_upd_idx_u2, lv_upd_off_u2, lv_upd_rvc_u2, lv_upd_cfi_u2, lv_upd_target_u2,
                           model.x_u2_idx, model.x_upd_off, model.x_upd_rvc, model.x_upd_cfi, model.x_upd_target));
    end else if (lv_upd_valid_u2) begin
        fail($sformatf("u2 redirect for idx %0d dropped by the mask", lv_upd_idx_u2));
    end

    // Group
    if (model.x_group_known) begin
        if (lv_uq_valid !== 6'((1 << model.x_nvalid) - 1))
            fail($sformatf("group valid %b, expected %0d slots", lv_uq_valid, model.x_nvalid));
        for (int k = 0; k < model.x_nvalid && k < 6; k++) begin
            d = uop_diff(uq_slot(k), model.x_group[k]);
            if (d != "") fail($sformatf("group slot %0d (idx %0d off %0d):%s", k, model.x_group[k].idx,
                                        model.x_group[k].off, d));
        end
    end
    // A flush empties the fix registers, so the change need not show in the flush cycle
    if (!model.x_fix_known) ;
    else if (lv_uq_fix_valid !== model.x_fix)
        fail($sformatf("fix valid %0d, expected %0d", lv_uq_fix_valid, model.x_fix));
    else if (model.x_fix && (lv_uq_fix_idx !== model.x_fix_val.idx || lv_uq_fix_end !== model.x_fix_val.fend ||
                             lv_uq_fix_taken !== model.x_fix_val.taken || lv_uq_fix_target !== model.x_fix_val.target ||
                             lv_uq_fix_rgn_valid !== model.x_fix_val.rgn_valid ||
                             lv_uq_fix_rgn_entry !== model.x_fix_val.rgn_entry ||
                             lv_uq_fix_rgn_guard !== model.x_fix_val.rgn_guard ||
                             lv_uq_fix_rgn_goff !== model.x_fix_val.rgn_goff ||
                             lv_uq_fix_rgn_jumper !== model.x_fix_val.rgn_jumper ||
                             lv_uq_fix_rgn_joff !== model.x_fix_val.rgn_joff))
        fail($sformatf("fix fields of idx %0d", model.x_fix_val.idx));
    if (model.x_src_known && lv_uo_src !== model.x_src)
        fail($sformatf("order head path %0d, expected %0d", lv_uo_src, model.x_src));
    if (model.x_run >= 0 && lv_uo_fetch_run != 3'(model.x_run) && lv_uo_fetch_run != 3'(model.x_run_alt))
        fail($sformatf("fetch run %0d, expected %0d", lv_uo_fetch_run, model.x_run));
endfunction

function automatic void check_events();
    int dut [7];
    int mod [7];
    string names [7];
    names = '{"hit", "miss", "blk_cache", "blk_fetch", "build", "drop", "inval"};
    dut = '{int'(lv_evt_uc_hit), int'(lv_evt_uc_miss), int'(lv_evt_uc_blk_cache), int'(lv_evt_uc_blk_fetch),
            int'(lv_evt_uc_build), int'(lv_evt_uc_drop), int'(lv_evt_uc_inval)};
    mod = '{model.ev_hit, model.ev_miss, model.ev_blk_cache, model.ev_blk_fetch, model.ev_build,
            model.ev_drop, model.ev_inval};
    for (int i = 0; i < 7; i++) begin
        mod_ev_prev[i] = mod_ev[i];
        mod_ev[i] += mod[i];
        dut_ev[i] += dut[i];
        // An event may be registered once before it reaches the output
        if (dut_ev[i] > mod_ev[i] || dut_ev[i] < mod_ev_prev[i])
            fail($sformatf("event %s total %0d, expected %0d to %0d", names[i], dut_ev[i], mod_ev_prev[i], mod_ev[i]));
    end
endfunction

// Testbench state after the edge
function automatic void advance();
    entry_t e;
    int n, left;

    if (!rst_n) begin
        flush_everything();
        model.reset();
        ctx_asid = 0;
        ctx_priv = 0;
        for (int i = 0; i < 7; i++) begin
            dut_ev[i] = 0;
            mod_ev[i] = 0;
        end
        mask_last = '0;
        return;
    end
    if (first_after_rst && lv_fetch_valid_f0) begin
        cv_first_after_rst++;
        first_after_rst = 0;
    end

    // Accepted fetch
    if (lv_fetch_valid_f0 && lv_fetch_ready_f0 && !lv_flush_all) begin
        e = ent[req_idx];
        if (req_rest) begin
            seg_t s;
            s.idx = req_idx;
            s.ready_at = cyc + span(path_min, path_max);
            for (int i = 0; i <= e.last; i++) if (int'(e.list[i].off) >= e.lend) s.uops.push_back(e.list[i]);
            s.uops[s.uops.size() - 1].blk_end = 1;
            fpath.push_back(s);
            ent[req_idx].rest_sent = 1;
            cv_rest++;
        end else if (lv_uc_hit_f0) begin
            ent[req_idx].cache = 1;
            ent[req_idx].lend  = lv_uc_end_f0;
            ent[req_idx].strad = lv_uc_strad_f0;
            ent[req_idx].t_hit = cyc;
            ent[req_idx].rest_wait = e.fend > int'(lv_uc_end_f0) + int'(lv_uc_strad_f0);
            ent[req_idx].t_p2 = -1;
            if (!ent[req_idx].rest_wait && chance(fix_pm))
                ent[req_idx].t_p2 = cyc + span(1, 2);
            if (chance(bad_info_pm)) begin
                spoil(ent[req_idx]);
                cv_spoil++;
            end
        end else begin
            seg_t s;
            s.idx = req_idx;
            s.ready_at = cyc + span(path_min, path_max);
            for (int i = 0; i <= e.last; i++) s.uops.push_back(e.list[i]);
            s.uops[s.uops.size() - 1].blk_end = 1;
            fpath.push_back(s);
            if (e.list[e.last].flt != LV_FLT_NONE) cv_fault++;
        end
        begin
            ord_t o;
            o.idx = req_idx;
            o.path = (lv_uc_hit_f0 && !req_rest) ? LV_UC_PATH_CACHE : LV_UC_PATH_FETCH;
            segs.push_back(o);
        end
        req_valid = 0;
        last_progress = cyc;
    end

    if (lv_uc_done_u2 && ent[lv_uc_done_idx_u2].live) ent[lv_uc_done_idx_u2].done_seen = 1;

    // u2 redirect ends the block at the reported instruction
    if (lv_upd_valid_u2 && ent[lv_upd_idx_u2].live) begin
        ent[lv_upd_idx_u2].redirected = 1;
        ent[lv_upd_idx_u2].rest_wait  = 0;
    end

    // Rename takes the decode register
    if (de_n > 0 && lv_de_ready && !lv_flush_all) begin
        for (int k = 0; k < de_n; k++) begin
            col_closed = de[k].blk_end;
            if (de[k].blk_end) begin
                n = live_pos(de[k].idx);
                if (n >= 0) begin
                    ent[de[k].idx].live = 0;
                    live.delete(n);
                end
            end
        end
        de_n = 0;
        last_progress = cyc;
    end

    // Decode takes a group
    if (lv_uq_ready && !lv_flush_all) begin
        n = 0;
        for (int k = 0; k < 6; k++)
            if (lv_uq_valid[k]) begin
                de[n] = uq_slot(k);
                de[n].tail = ent[de[n].idx].tail;
                ent[de[n].idx].started = 1;
                n++;
            end
        if (n > 0) begin
            de_n = n;
            de_src_q = LV_UC_PATH_CACHE;
        end
    end else if (fetch_take_n > 0) begin
        if (!lv_flush_all) begin
            n = 0;
            while (n < fetch_take_n) begin
                de[n] = fpath[0].uops.pop_front();
                ent[de[n].idx].started = 1;
                n++;
                if (fpath[0].uops.size() == 0) void'(fpath.pop_front());
            end
            de_n = n;
            de_src_q = LV_UC_PATH_FETCH;
        end
    end
    if (!lv_flush_all) for (int k = 0; k < lv_uo_pop && segs.size() > 0; k++) void'(segs.pop_front());
    fetch_take_n = 0;

    // p2 change reaches the decode register when the cache applies it
    if (lv_uq_fix_valid) begin
        fix_de(lv_uq_fix_idx, lv_uq_fix_end);
        if (ent[lv_uq_fix_idx].live) begin
            ent[lv_uq_fix_idx].fixed = 1;
            ent[lv_uq_fix_idx].fend  = lv_uq_fix_end;
        end
    end

    // Flushes
    if (lv_flush_all) begin
        flush_everything();
        cv_flush++;
        if (lv_bred_valid) begin
            ctx_asid = lv_bred_satp[59:44];
            ctx_priv = lv_bred_priv;
            if (lv_bred_kind == LV_BRK_FENCEI) ctx_gen++;
            if (lv_bred_kind >= LV_BRK_FENCEI && lv_bred_kind <= LV_BRK_SATP && model.inval_busy)
                cv_inval[lv_bred_kind - LV_BRK_FENCEI]++;
        end
        alloc_idx = below(48);
    end else if (lv_flush_mask != '0) begin
        drop_entries(lv_flush_mask);
        if (live.size() > 0) alloc_idx = (live[live.size() - 1] + 1) % 48;
    end
    mask_last = lv_flush_all ? '0 : lv_flush_mask;

    if (cyc - last_progress > STALL_LIMIT) begin
        fail($sformatf("no progress for %0d cycles (live %0d, segs %0d, fetch path %0d)", STALL_LIMIT,
                       live.size(), segs.size(), fpath.size()));
        last_progress = cyc;
    end
endfunction

// =============================================================================
// Main loop
// =============================================================================

task automatic set_mode();
    fetch_pm = 800; uc_ok_pm = 800; ic_ready_pm = 800; take_pm = 800; de_ready_pm = 800;
    bad_info_pm = 0; fix_pm = 0; mask_pm = 0; flush_pm = 2; bred_pm = 500; inval_pm = 0;
    en_pm = 0; fault_pm = 20; cfi_pm = 150; path_min = 2; path_max = 6; pool_n = 24; one_set = 0;
    short_pm = 100; rst_min = 1; rst_max = 5; next_rst = 0; multi_pm = 0; steer_pm = 0;
    case (mode)
        "basic": begin
            flush_pm = 1;
        end
        "set": begin
            one_set = 1; pool_n = 16; short_pm = 0; flush_pm = 1;
        end
        "set2": begin
            one_set = 2; pool_n = 12; short_pm = 0; flush_pm = 1;
        end
        "range": begin
            pool_n = 6; short_pm = 500;
        end
        "check": begin
            bad_info_pm = 300; cfi_pm = 300;
        end
        "order": begin
            path_min = 1; path_max = 30; take_pm = 500; de_ready_pm = 600; pool_n = 40;
        end
        "fix": begin
            fix_pm = 500; bad_info_pm = 100;
        end
        "flush": begin
            mask_pm = 40; flush_pm = 15; bad_info_pm = 50; fix_pm = 100;
        end
        "inval": begin
            flush_pm = 8; bred_pm = 900; inval_pm = 700;
        end
        "bq": begin
            take_pm = 1000; de_ready_pm = 1000; ic_ready_pm = 1000; pool_n = 64; fault_pm = 0; path_min = 1;
            path_max = 2; short_pm = 400;
        end
        "qfull": begin
            take_pm = 150; de_ready_pm = 300; pool_n = 8; uc_ok_pm = 1000;
        end
        "en": begin
            en_pm = 20;
        end
        "rst": begin
            next_rst = 200; mask_pm = 10; fix_pm = 100; bad_info_pm = 50;
        end
        "grow": begin
            fetch_pm = 1000; uc_ok_pm = 500; take_pm = 1000; de_ready_pm = 1000; ic_ready_pm = 1000;
            pool_n = 6; short_pm = 300; cfi_pm = 40; fault_pm = 0; flush_pm = 6; bred_pm = 1000; inval_pm = 800;
            path_min = 1; path_max = 2; steer_pm = 800;
        end
        "rand": begin
            bad_info_pm = 60; fix_pm = 150; mask_pm = 10; flush_pm = 4; inval_pm = 300; en_pm = 2;
            pool_n = 32; multi_pm = 300;
        end
        default: begin
            $display("FAIL %s: unknown mode %s", test_name, mode);
            $finish;
        end
    endcase
endtask

task automatic require(input string what, input int count);
    if (count == 0) fail($sformatf("cover point not reached: %s", what));
endtask

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_uopc";
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    rng_state = 64'h1234_5678_9ABC_DEF1 ^ (longint'(seed) * 64'h9E37_79B9_7F4A_7C15);
    set_mode();
    make_pool();
    model = new();

    ctx_gen = 1; ctx_asid = 0; ctx_priv = 0;
    for (int i = 0; i < 48; i++) ent[i].live = 0;
    alloc_idx = 0;
    req_valid = 0;
    de_n = 0;
    de_src_q = 0;
    col_closed = 1;
    mask_last = '0;
    fetch_take_n = 0;
    lv_ctl_uopc_en = 1;
    lv_bred_kind = 0; lv_bred_priv = 0; lv_bred_satp = 0;
    lv_fetch_pc_f0 = 0; lv_fetch_idx_f0 = 0; lv_fetch_uc_ok_f0 = 0; lv_fetch_drop_f0 = 0; lv_fetch_base_f0 = 0;
    lv_ufix_idx_p2 = 0; lv_ufix_end_p2 = 0; lv_ufix_taken_p2 = 0; lv_ufix_target_p2 = 0;
    lv_rgn_valid_p2 = 0; lv_rgn_entry_p2 = 0; lv_rgn_guard_p2 = 0; lv_rgn_goff_p2 = 0;
    lv_rgn_jumper_p2 = 0; lv_rgn_joff_p2 = 0;
    lv_uq_ready = 0; lv_uo_pop = 0;
    errors = 0;
    cyc = 0;
    last_progress = 0;
    rst_left = 3;
    first_after_rst = 0;
    drive_inputs();

    repeat (run_cycles + 8) begin
        @(posedge clk);
        #1;
        cyc++;
        drive_inputs();
        #1;
        drive_take();
        @(negedge clk);
        sample_inputs();
        model.comb(cin);
        check_outputs();
        model.clock_edge(cin);
        if (rst_n) check_events();
        advance();
        if (trace) $display("%0d f0 %0d/%0d hit %0d idx %0d pc %h | uq %b rdy %0d pop %0d src %0d | de %b/%0d end %b | fix %0d upd %0d | bq %0d wr %0d build %0d drop %0d",
                            cyc, lv_fetch_valid_f0, lv_fetch_ready_f0, lv_uc_hit_f0, lv_fetch_idx_f0, lv_fetch_pc_f0,
                            lv_uq_valid, lv_uq_ready, lv_uo_pop, lv_uo_src, cin.de_valid, cin.de_ready,
                            cin.de_valid & lv_de_blk_end, lv_uq_fix_valid, lv_upd_valid_u2, model.bq.size(),
                            model.wr_state, lv_evt_uc_build, lv_evt_uc_drop);
    end

    $display("cover hit %0d miss %0d hit2 %0d tail %0d wr_miss %0d skip %0d replace %0d new %0d build %0d drop %0d",
             model.cv_hit, model.cv_miss, model.cv_hit2, model.cv_hit_tail, model.cv_wr_miss, model.cv_skip,
             model.cv_replace, model.cv_new, model.cv_build, model.cv_drop);
    $display("cover room_wait %0d q_max %0d fix_applied %0d fix_dropped %0d upd %0d mask_drop %0d victim %0d",
             model.cv_room_wait, model.cv_q_max, model.cv_fix_applied, model.cv_fix_dropped, model.cv_upd,
             model.cv_mask_drop, model.cv_plru_victim);
    $display("cover rest %0d fault %0d spoil %0d fix_sent %0d mask %0d flush %0d inval %0d/%0d/%0d en %0d resets %0d first %0d",
             cv_rest, cv_fault, cv_spoil, cv_fix_sent, cv_mask, cv_flush, cv_inval[0], cv_inval[1], cv_inval[2],
             cv_en_toggle, cv_resets, cv_first_after_rst);
    $display("cover fix_in_de %0d hit_between %0d", fix_pops, model.cv_hit_between);

    require("hit", model.cv_hit);
    require("miss", model.cv_miss);
    require("build", model.cv_build);
    case (mode)
        "basic": begin
            require("two-line hit", model.cv_hit2);
            require("hit with tail flag", model.cv_hit_tail);
            require("rest", cv_rest);
        end
        "set", "set2": begin
            require("same-cycle write-way miss", model.cv_wr_miss);
            require("pseudo-LRU victim", model.cv_plru_victim);
        end
        "range": begin
            require("skip of an equal or shorter range", model.cv_skip);
            require("replacement by a longer range", model.cv_replace);
            require("rest", cv_rest);
        end
        "check": require("u2 redirect", model.cv_upd);
        "fix": begin
            require("fix applied", model.cv_fix_applied);
            require("fix dropped", model.cv_fix_dropped);
        end
        "flush": begin
            require("partial flush", cv_mask);
            require("masked order entry", model.cv_mask_drop);
            require("full flush", cv_flush);
        end
        "inval": begin
            require("FENCE.I with a build in flight", cv_inval[0]);
            require("SFENCE.VMA with a build in flight", cv_inval[1]);
            require("satp with a build in flight", cv_inval[2]);
        end
        "bq": require("build queue drop", model.cv_drop);
        "grow": require("hit between the part 1 and part 0 writes of its key", model.cv_hit_between);
        "qfull": require("hit waiting for queue room", model.cv_room_wait);
        "en": require("enable toggled", cv_en_toggle);
        "rst": begin
            require("reset", cv_resets);
            require("fetch in the first cycle after reset", cv_first_after_rst);
        end
        default: ;
    endcase

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, first_error);
    $finish;
end

endmodule
