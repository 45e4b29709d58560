// =============================================================================
// tb_ftq.sv : lv_ftq unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"

// =============================================================================
// Settings
// =============================================================================

localparam HIST_W = LV_HIST_W;
localparam RAS_W  = LV_RAS_CKPT_W;
localparam POOL   = 64;

string       test_name;
string       mode;
int unsigned seed;
int          run_cycles;

// Stimulus knobs, per mille
int steal_pm;
int fetch_ready_pm;
int pf_ready_pm;
int take_pm;
int pd_pm;
int rename_pm;
int mispredict_pm;
int diverge_pm;
int resolve_pm;
int retire_pm;
int bred_pm;
int upd_ready_pm;
int false_path_pm;
int noshift_pm;
int guard_pm;

// =============================================================================
// Clock, reset and ports
// =============================================================================

reg clk = 1'b0;
reg rst_n = 1'b1;

always #5 clk = ~clk;

wire                     lv_bp_valid_p0;
wire [63:0]              lv_bp_pc_p0;
reg  [LV_PATH_W-1:0]     lv_bp_path_p0;
reg                      lv_l0_hit_p0;
reg  [2*LV_SI_W-1:0]     lv_l0_slot_p0;
reg  [1:0]               lv_l0_taken_p0;
reg  [63:0]              lv_l0_target_p0;
reg                      lv_btb_hit_p1;
reg  [2*LV_SI_W-1:0]     lv_btb_slot_p1;
reg  [127:0]             lv_btb_target_p1;
reg  [LV_BTB_META_W-1:0] lv_btb_meta_p1;
reg  [63:0]              lv_ras_top_p2;
reg                      lv_ind_hit_p2;
reg  [63:0]              lv_ind_target_p2;
wire                     lv_ras_push_p2;
wire                     lv_ras_pop_p2;
wire [63:0]              lv_ras_addr_p2;
reg  [RAS_W-1:0]         lv_ras_ckpt_p2;
wire                     lv_ras_fix_valid;
wire [RAS_W-1:0]         lv_ras_fix_ckpt;
wire                     lv_ras_fix_push;
wire                     lv_ras_fix_pop;
wire [63:0]              lv_ras_fix_addr;
wire                     lv_ras_cmt_restore;
wire [5:0]               lv_ras_cmt_valid;
wire [5:0]               lv_ras_cmt_push;
wire [5:0]               lv_ras_cmt_pop;
wire [6*64-1:0]          lv_ras_cmt_addr;
wire                     lv_l0_wr_valid;
wire [63:0]              lv_l0_wr_pc;
wire [2*LV_SI_W-1:0]     lv_l0_wr_slot;
wire [1:0]               lv_l0_wr_taken;
wire [63:0]              lv_l0_wr_target;
wire                     lv_btb_upd_valid;
reg                      lv_btb_upd_ready;
wire [63:0]              lv_btb_upd_pc;
wire [2*LV_SI_W-1:0]     lv_btb_upd_slot;
wire [127:0]             lv_btb_upd_target;
wire [LV_BTB_META_W-1:0] lv_btb_upd_meta;
wire                     lv_ind_upd_valid;
wire [63:0]              lv_ind_upd_pc;
wire [LV_PATH_W-1:0]     lv_ind_upd_path;
wire [63:0]              lv_ind_upd_target;
reg                      lv_btb_steal_p0;
reg  [1:0]               lv_bpd_taken_p1;
reg  [1:0]               lv_bpd_taken_p2;
reg  [1:0]               lv_pred_noshift_p2;
reg  [LV_BPD_META_W-1:0] lv_bpd_meta_p2;
reg  [HIST_W-1:0]        lv_bpd_hist_p2;
reg                      lv_bpd_steal_p0;
wire [1:0]               lv_hist_shift_p2;
wire [1:0]               lv_hist_bits_p2;
wire                     lv_hist_path_valid_p2;
wire [63:0]              lv_hist_path_tgt_p2;
wire                     lv_hist_fix_valid;
wire [HIST_W-1:0]        lv_hist_fix_state;
wire [1:0]               lv_hist_fix_shift;
wire [2:0]               lv_hist_fix_bits;
wire                     lv_hist_fix_path_valid;
wire [63:0]              lv_hist_fix_path_tgt;
wire                     lv_hist_cmt_restore;
wire [5:0]               lv_hist_cmt_br;
wire [5:0]               lv_hist_cmt_taken;
wire [6*64-1:0]          lv_hist_cmt_tgt;
wire                     lv_bpd_upd_valid;
reg                      lv_bpd_upd_ready;
wire [63:0]              lv_bpd_upd_pc;
wire [LV_BPD_META_W-1:0] lv_bpd_upd_meta;
wire [1:0]               lv_bpd_upd_cond;
wire [1:0]               lv_bpd_upd_taken;
wire                     lv_bpd_upd_lost;
wire                     lv_fetch_valid_f0;
reg                      lv_fetch_ready_f0;
wire [63:0]              lv_fetch_pc_f0;
wire [5:0]               lv_fetch_idx_f0;
wire                     lv_pf_valid;
reg                      lv_pf_ready;
wire [63:0]              lv_pf_vaddr;
wire                     lv_flush_all;
wire [LV_FTQ_N-1:0]      lv_flush_mask;
wire                     lv_flush_be;
wire                     lv_flush_ckpt_valid;
wire [3:0]               lv_flush_ckpt;
wire                     lv_evt_rdr_p2;
wire                     lv_evt_rdr_p1;
reg                      lv_al_take_f1;
reg  [5:0]               lv_al_idx_f1;
wire [4:0]               lv_fbi_end_f1;
wire                     lv_fbi_taken_f1;
wire                     lv_fbi_tslot_f1;
wire [63:0]              lv_fbi_target_f1;
wire [2*LV_SI_W-1:0]     lv_fbi_slot_f1;
wire                     lv_drop_f2;
wire                     lv_fix_valid_p2;
wire [4:0]               lv_fix_end_p2;
wire                     lv_fix_taken_p2;
wire [63:0]              lv_fix_target_p2;
reg                      lv_pd_valid_f2;
reg  [5:0]               lv_pd_idx_f2;
reg  [3:0]               lv_pd_off_f2;
reg                      lv_pd_rvc_f2;
reg  [2:0]               lv_pd_cfi_f2;
reg  [63:0]              lv_pd_target_f2;
reg  [5:0]               lv_r2_valid;
reg  [6*6-1:0]           lv_r2_ftq_idx;
reg  [5:0]               lv_r2_blk_end;
reg  [5:0]               lv_r2_tq_new;
reg  [6*6-1:0]           lv_r2_tq_idx;
reg  [5:0]               lv_r2_ckpt_valid;
reg  [6*4-1:0]           lv_r2_ckpt;
reg  [6*64-1:0]          lv_r2_pc;
reg  [5:0]               lv_r2_rvc;
reg  [6*3-1:0]           lv_r2_cfi;
reg  [6*2-1:0]           lv_r2_br_slot;
reg  [5:0]               lv_r2_pred_taken;
reg  [6*2-1:0]           lv_r2_role;
wire [6:0]               lv_tq_head;
reg  [1:0]               lv_res_valid;
reg  [2*4-1:0]           lv_res_ckpt;
reg  [2*6-1:0]           lv_res_tq_idx;
reg  [1:0]               lv_res_taken;
reg  [2*64-1:0]          lv_res_target;
reg  [1:0]               lv_res_mispredict;
reg  [1:0]               lv_res_diverged;
reg  [5:0]               lv_ret_valid;
reg  [5:0]               lv_ret_tq_valid;
reg  [6*6-1:0]           lv_ret_tq_idx;
reg  [5:0]               lv_ret_blk_end;
reg  [6*64-1:0]          lv_ret_pc;
reg  [5:0]               lv_ret_rvc;
reg  [6*3-1:0]           lv_ret_cfi;
reg  [6*2-1:0]           lv_ret_br_slot;
reg  [5:0]               lv_ret_taken;
reg  [6*64-1:0]          lv_ret_target;
reg  [5:0]               lv_ret_false_path;
reg  [6*2-1:0]           lv_ret_role;
reg                      lv_bred_valid;
reg  [2:0]               lv_bred_kind;
reg  [63:0]              lv_bred_target;

lv_ftq u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lv_bp_valid_p0         (lv_bp_valid_p0),
    .lv_bp_pc_p0            (lv_bp_pc_p0),
    .lv_bp_path_p0          (lv_bp_path_p0),
    .lv_l0_hit_p0           (lv_l0_hit_p0),
    .lv_l0_slot_p0          (lv_l0_slot_p0),
    .lv_l0_taken_p0         (lv_l0_taken_p0),
    .lv_l0_target_p0        (lv_l0_target_p0),
    .lv_btb_hit_p1          (lv_btb_hit_p1),
    .lv_btb_slot_p1         (lv_btb_slot_p1),
    .lv_btb_target_p1       (lv_btb_target_p1),
    .lv_btb_meta_p1         (lv_btb_meta_p1),
    .lv_ras_top_p2          (lv_ras_top_p2),
    .lv_ind_hit_p2          (lv_ind_hit_p2),
    .lv_ind_target_p2       (lv_ind_target_p2),
    .lv_ras_push_p2         (lv_ras_push_p2),
    .lv_ras_pop_p2          (lv_ras_pop_p2),
    .lv_ras_addr_p2         (lv_ras_addr_p2),
    .lv_ras_ckpt_p2         (lv_ras_ckpt_p2),
    .lv_ras_fix_valid       (lv_ras_fix_valid),
    .lv_ras_fix_ckpt        (lv_ras_fix_ckpt),
    .lv_ras_fix_push        (lv_ras_fix_push),
    .lv_ras_fix_pop         (lv_ras_fix_pop),
    .lv_ras_fix_addr        (lv_ras_fix_addr),
    .lv_ras_cmt_restore     (lv_ras_cmt_restore),
    .lv_ras_cmt_valid       (lv_ras_cmt_valid),
    .lv_ras_cmt_push        (lv_ras_cmt_push),
    .lv_ras_cmt_pop         (lv_ras_cmt_pop),
    .lv_ras_cmt_addr        (lv_ras_cmt_addr),
    .lv_l0_wr_valid         (lv_l0_wr_valid),
    .lv_l0_wr_pc            (lv_l0_wr_pc),
    .lv_l0_wr_slot          (lv_l0_wr_slot),
    .lv_l0_wr_taken         (lv_l0_wr_taken),
    .lv_l0_wr_target        (lv_l0_wr_target),
    .lv_btb_upd_valid       (lv_btb_upd_valid),
    .lv_btb_upd_ready       (lv_btb_upd_ready),
    .lv_btb_upd_pc          (lv_btb_upd_pc),
    .lv_btb_upd_slot        (lv_btb_upd_slot),
    .lv_btb_upd_target      (lv_btb_upd_target),
    .lv_btb_upd_meta        (lv_btb_upd_meta),
    .lv_ind_upd_valid       (lv_ind_upd_valid),
    .lv_ind_upd_pc          (lv_ind_upd_pc),
    .lv_ind_upd_path        (lv_ind_upd_path),
    .lv_ind_upd_target      (lv_ind_upd_target),
    .lv_btb_steal_p0        (lv_btb_steal_p0),
    .lv_bpd_taken_p1        (lv_bpd_taken_p1),
    .lv_bpd_taken_p2        (lv_bpd_taken_p2),
    .lv_pred_noshift_p2     (lv_pred_noshift_p2),
    .lv_bpd_meta_p2         (lv_bpd_meta_p2),
    .lv_bpd_hist_p2         (lv_bpd_hist_p2),
    .lv_bpd_steal_p0        (lv_bpd_steal_p0),
    .lv_hist_shift_p2       (lv_hist_shift_p2),
    .lv_hist_bits_p2        (lv_hist_bits_p2),
    .lv_hist_path_valid_p2  (lv_hist_path_valid_p2),
    .lv_hist_path_tgt_p2    (lv_hist_path_tgt_p2),
    .lv_hist_fix_valid      (lv_hist_fix_valid),
    .lv_hist_fix_state      (lv_hist_fix_state),
    .lv_hist_fix_shift      (lv_hist_fix_shift),
    .lv_hist_fix_bits       (lv_hist_fix_bits),
    .lv_hist_fix_path_valid (lv_hist_fix_path_valid),
    .lv_hist_fix_path_tgt   (lv_hist_fix_path_tgt),
    .lv_hist_cmt_restore    (lv_hist_cmt_restore),
    .lv_hist_cmt_br         (lv_hist_cmt_br),
    .lv_hist_cmt_taken      (lv_hist_cmt_taken),
    .lv_hist_cmt_tgt        (lv_hist_cmt_tgt),
    .lv_bpd_upd_valid       (lv_bpd_upd_valid),
    .lv_bpd_upd_ready       (lv_bpd_upd_ready),
    .lv_bpd_upd_pc          (lv_bpd_upd_pc),
    .lv_bpd_upd_meta        (lv_bpd_upd_meta),
    .lv_bpd_upd_cond        (lv_bpd_upd_cond),
    .lv_bpd_upd_taken       (lv_bpd_upd_taken),
    .lv_bpd_upd_lost        (lv_bpd_upd_lost),
    .lv_fetch_valid_f0      (lv_fetch_valid_f0),
    .lv_fetch_ready_f0      (lv_fetch_ready_f0),
    .lv_fetch_pc_f0         (lv_fetch_pc_f0),
    .lv_fetch_idx_f0        (lv_fetch_idx_f0),
    .lv_pf_valid            (lv_pf_valid),
    .lv_pf_ready            (lv_pf_ready),
    .lv_pf_vaddr            (lv_pf_vaddr),
    .lv_flush_all           (lv_flush_all),
    .lv_flush_mask          (lv_flush_mask),
    .lv_flush_be            (lv_flush_be),
    .lv_flush_ckpt_valid    (lv_flush_ckpt_valid),
    .lv_flush_ckpt          (lv_flush_ckpt),
    .lv_evt_rdr_p2          (lv_evt_rdr_p2),
    .lv_evt_rdr_p1          (lv_evt_rdr_p1),
    .lv_al_take_f1          (lv_al_take_f1),
    .lv_al_idx_f1           (lv_al_idx_f1),
    .lv_fbi_end_f1          (lv_fbi_end_f1),
    .lv_fbi_taken_f1        (lv_fbi_taken_f1),
    .lv_fbi_tslot_f1        (lv_fbi_tslot_f1),
    .lv_fbi_target_f1       (lv_fbi_target_f1),
    .lv_fbi_slot_f1         (lv_fbi_slot_f1),
    .lv_drop_f2             (lv_drop_f2),
    .lv_fix_valid_p2        (lv_fix_valid_p2),
    .lv_fix_end_p2          (lv_fix_end_p2),
    .lv_fix_taken_p2        (lv_fix_taken_p2),
    .lv_fix_target_p2       (lv_fix_target_p2),
    .lv_pd_valid_f2         (lv_pd_valid_f2),
    .lv_pd_idx_f2           (lv_pd_idx_f2),
    .lv_pd_off_f2           (lv_pd_off_f2),
    .lv_pd_rvc_f2           (lv_pd_rvc_f2),
    .lv_pd_cfi_f2           (lv_pd_cfi_f2),
    .lv_pd_target_f2        (lv_pd_target_f2),
    .lv_r2_valid            (lv_r2_valid),
    .lv_r2_ftq_idx          (lv_r2_ftq_idx),
    .lv_r2_blk_end          (lv_r2_blk_end),
    .lv_r2_tq_new           (lv_r2_tq_new),
    .lv_r2_tq_idx           (lv_r2_tq_idx),
    .lv_r2_ckpt_valid       (lv_r2_ckpt_valid),
    .lv_r2_ckpt             (lv_r2_ckpt),
    .lv_r2_pc               (lv_r2_pc),
    .lv_r2_rvc              (lv_r2_rvc),
    .lv_r2_cfi              (lv_r2_cfi),
    .lv_r2_br_slot          (lv_r2_br_slot),
    .lv_r2_pred_taken       (lv_r2_pred_taken),
    .lv_r2_role             (lv_r2_role),
    .lv_tq_head             (lv_tq_head),
    .lv_res_valid           (lv_res_valid),
    .lv_res_ckpt            (lv_res_ckpt),
    .lv_res_tq_idx          (lv_res_tq_idx),
    .lv_res_taken           (lv_res_taken),
    .lv_res_target          (lv_res_target),
    .lv_res_mispredict      (lv_res_mispredict),
    .lv_res_diverged        (lv_res_diverged),
    .lv_ret_valid           (lv_ret_valid),
    .lv_ret_tq_valid        (lv_ret_tq_valid),
    .lv_ret_tq_idx          (lv_ret_tq_idx),
    .lv_ret_blk_end         (lv_ret_blk_end),
    .lv_ret_pc              (lv_ret_pc),
    .lv_ret_rvc             (lv_ret_rvc),
    .lv_ret_cfi             (lv_ret_cfi),
    .lv_ret_br_slot         (lv_ret_br_slot),
    .lv_ret_taken           (lv_ret_taken),
    .lv_ret_target          (lv_ret_target),
    .lv_ret_false_path      (lv_ret_false_path),
    .lv_ret_role            (lv_ret_role),
    .lv_bred_valid          (lv_bred_valid),
    .lv_bred_kind           (lv_bred_kind),
    .lv_bred_target         (lv_bred_target),
    .lv_pred_force_p2       (2'b00),
    .lv_pred_guard_dir_p2 (2'b00),
    .lv_pred_guard_tgt_p2(64'd0),
    .lv_pred_jcand_p2       (2'b00),
    .lv_pred_jtarget_p2     (64'd0),
    .lv_pred_gmoved_p2      (1'b0),
    .lv_pred_jmoved_p2      (1'b0),
    .lv_pred_meta_p2        (16'd0)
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

// A second generator for the reset schedule, so that the order in which the
// simulator runs processes at one edge never changes the stimulus
longint unsigned ctl_state;

function automatic int ctl_span(input int low, input int high);
    ctl_state = ctl_state ^ (ctl_state >> 12);
    ctl_state = ctl_state ^ (ctl_state << 25);
    ctl_state = ctl_state ^ (ctl_state >> 27);
    return low + int'(32'((ctl_state * 64'h2545F4914F6CDD1D) >> 32) % (high - low + 1));
endfunction

function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
endfunction

function automatic bit chance(input int permille);
    return below(1000) < permille;
endfunction

function automatic longint unsigned mix64(input longint unsigned value);
    longint unsigned x;
    x = value ^ 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
endfunction

int cycle;
int errors;
bit trace;

// A run stops after 200 errors, because later ones only follow from the first
string first_error;

task automatic fail(input string what);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, what);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    if (errors == 200) begin
        $display("FAIL %s: %0d errors, run stopped, first at %s", test_name, errors, first_error);
        $finish;
    end
endtask

// =============================================================================
// Table contents
// =============================================================================

// Branch targets come from a pool of block starts, some near a page end
logic [63:0]     pool_pc[POOL];
longint unsigned salt;

function automatic logic [63:0] pool_pick(input longint unsigned x);
    return pool_pc[x % POOL];
endfunction

function automatic logic [2:0] cfi_pick(input logic [3:0] x);
    case (x)
        4'd9:    return LV_CFI_JAL;
        4'd10:   return LV_CFI_CALL;
        4'd11:   return LV_CFI_JALR;
        4'd12:   return LV_CFI_ICALL;
        4'd13:   return LV_CFI_RET;
        4'd14:   return LV_CFI_SWAP;
        4'd15:   return LV_CFI_NONE;
        default: return LV_CFI_BR;
    endcase
endfunction

function automatic int cfi_len(input logic rvc);
    return rvc ? 1 : 2;
endfunction

// Return-stack operations of a type; a swap pops, then pushes
function automatic bit is_call(input logic [2:0] cfi);
    return cfi == LV_CFI_CALL || cfi == LV_CFI_ICALL || cfi == LV_CFI_SWAP;
endfunction

function automatic bit is_pop(input logic [2:0] cfi);
    return cfi == LV_CFI_RET || cfi == LV_CFI_SWAP;
endfunction

function automatic bit needs_ckpt(input logic [2:0] cfi);
    return cfi == LV_CFI_BR || cfi == LV_CFI_JALR || cfi == LV_CFI_ICALL || cfi == LV_CFI_RET ||
           cfi == LV_CFI_SWAP;
endfunction

// Main BTB content of a block start
typedef struct {
    bit          hit;
    logic [17:0] slots;
    logic [63:0] target0;
    logic [63:0] target1;
} btb_t;

function automatic btb_t btb_content(input logic [63:0] pc);
    btb_t            b;
    longint unsigned x;
    logic [3:0]      off0;
    logic [3:0]      off1;
    x    = mix64(pc ^ salt);
    off0 = x[8:5];
    off1 = (x[40:38] == 3'd0) ? x[20:17] : off0 + 4'd1 + 4'(x[20:17] % 4);
    b.hit        = x[2:0] != 3'd0;
    b.slots[8:0] = {x[4:3] != 2'd0, off0, cfi_pick(x[12:9]), x[13]};
    b.slots[17:9] = {x[16:14] == 3'd0, off1, cfi_pick(x[36:33]), x[37]};
    b.target0    = pool_pick(x >> 21);
    b.target1    = pool_pick(x >> 44);
    return b;
endfunction

// =============================================================================
// Prediction rules
// =============================================================================

typedef struct {
    logic [8:0]  slot0;
    logic [8:0]  slot1;
    logic [63:0] target0;
    logic [63:0] target1;
    bit          taken;
    bit          tslot;
    int          end_hw;
    logic [63:0] target;
    logic [63:0] next_pc;
    bit          split;
} pred_t;

function automatic int fall_end(input logic [63:0] pc);
    int left;
    left = (4096 - int'(pc[11:0])) / 2;
    return (left < 16) ? left : 16;
endfunction

function automatic logic [8:0] slot_of(input pred_t p, input int k);
    return (k == 0) ? p.slot0 : p.slot1;
endfunction

function automatic logic [63:0] target_of(input pred_t p, input int k);
    return (k == 0) ? p.target0 : p.target1;
endfunction

function automatic pred_t predict(input logic [63:0] pc, input logic [17:0] slots,
                                  input logic [1:0] flags, input logic [63:0] target0,
                                  input logic [63:0] target1);
    pred_t      p;
    int         fte;
    logic [8:0] s0;
    logic [8:0] s1;
    bit         v0;
    bit         v1;
    int         ending;

    fte = fall_end(pc);
    s0  = slots[8:0];
    s1  = slots[17:9];
    v0  = s0[LV_SI_VALID] && s0[3:1] != LV_CFI_NONE && int'(s0[7:4]) < fte;
    v1  = s1[LV_SI_VALID] && s1[3:1] != LV_CFI_NONE && int'(s1[7:4]) < fte &&
          !(v0 && s1[7:4] <= s0[7:4]);
    s0[LV_SI_VALID] = v0;
    s1[LV_SI_VALID] = v1;
    p.slot0   = s0;
    p.slot1   = s1;
    p.target0 = target0;
    p.target1 = target1;

    ending = -1;
    if (v0 && (s0[3:1] != LV_CFI_BR || flags[0])) ending = 0;
    else if (v1 && (s1[3:1] != LV_CFI_BR || flags[1])) ending = 1;

    if (ending >= 0) begin
        logic [8:0] s;
        s        = slot_of(p, ending);
        p.taken  = 1;
        p.tslot  = ending[0];
        p.end_hw = int'(s[7:4]) + cfi_len(s[0]);
        p.target = target_of(p, ending);
    end else begin
        p.taken  = 0;
        p.tslot  = 0;
        p.end_hw = fte;
        p.target = pc + 64'(2 * fte);
    end
    p.next_pc = p.target;
    p.split   = 0;
    return p;
endfunction

// A fetched block that p2 no longer ends at its p1 taken slot ends there not
// taken, and fetch continues after that slot
function automatic pred_t split_at(input pred_t p1, input logic [63:0] pc);
    pred_t p;
    p         = p1;
    p.taken   = 0;
    p.target  = pc + 64'(2 * p1.end_hw);
    p.next_pc = p.target;
    p.split   = 1;
    return p;
endfunction

function automatic pred_t fall_through(input logic [63:0] pc);
    return predict(pc, '0, 2'b00, '0, '0);
endfunction

// p1 overrides p0, and p2 overrides p1, on these differences
function automatic bit differs_p1(input pred_t p1, input pred_t p0);
    return p1.taken != p0.taken || (p1.taken && (p1.end_hw != p0.end_hw || p1.target != p0.target));
endfunction

function automatic bit differs_p2(input pred_t p2, input pred_t p1);
    return p2.taken != p1.taken || (p2.taken && (p2.tslot != p1.tslot || p2.target != p1.target));
endfunction

// Bits shifted into the history by a block with this final prediction
// (a predicated guard slot shifts nothing)
task automatic shift_of(input pred_t p, input logic [1:0] noshift, output int count,
                        output logic [2:0] bits);
    count = 0;
    bits  = 3'd0;
    for (int k = 0; k < 2; k++) begin
        logic [8:0] s;
        s = slot_of(p, k);
        if (s[LV_SI_VALID] && s[3:1] == LV_CFI_BR && (!(p.taken || p.split) || k <= int'(p.tslot)) &&
            !noshift[k]) begin
            bits[count] = p.taken && k == int'(p.tslot);
            count++;
        end
    end
endtask

// =============================================================================
// History and return-stack models (the tables' side)
// =============================================================================

// Model states are kept here and handed to the FTQ as tokens, each an id
// under a check word, with zeros above
localparam logic [63:0] HIST_SALT = 64'h1234_5678_9abc_def0;
localparam logic [63:0] RAS_SALT  = 64'h0fed_cba9_8765_4321;

function automatic logic [63:0] state_token(input int id, input logic [63:0] salt);
    longint unsigned check;
    check = mix64(64'(id) ^ salt);
    return {check[31:0], id};
endfunction

function automatic bit token_sound(input logic [63:0] token, input logic [63:0] salt);
    logic [63:0] expected;
    expected = state_token(int'(token[31:0]), salt);
    return token[63:32] === expected[63:32];
endfunction

// History states
typedef struct {
    longint unsigned bits;
    int              length;
    logic [15:0]     path;
} hist_t;

hist_t hist_state[int];
int    hist_next;
int    hist_spec;
hist_t hist_cmt;

function automatic logic [HIST_W-1:0] hist_token(input int id);
    return {{(HIST_W - 64){1'b0}}, state_token(id, HIST_SALT)};
endfunction

function automatic int token_id(input logic [HIST_W-1:0] token);
    int id;
    id = int'(token[31:0]);
    if (!token_sound(token[63:0], HIST_SALT) || token[HIST_W-1:64] !== '0 || !hist_state.exists(id))
        return -1;
    return id;
endfunction

function automatic hist_t hist_shift(input hist_t h, input int count, input logic [2:0] bits);
    hist_t r;
    r = h;
    for (int i = 0; i < count; i++) begin
        r.bits = {r.bits[62:0], bits[i]};
        r.length++;
    end
    return r;
endfunction

function automatic hist_t hist_path(input hist_t h, input logic [63:0] target);
    hist_t r;
    r = h;
    r.path = {r.path[14:0], r.path[15]} ^ target[16:1];
    return r;
endfunction

function automatic int hist_add(input hist_t h);
    hist_next++;
    hist_state[hist_next] = h;
    if (hist_state.exists(hist_next - 20000)) hist_state.delete(hist_next - 20000);
    return hist_next;
endfunction

function automatic bit hist_same(input hist_t a, input hist_t b);
    int n;
    longint unsigned mask;
    n    = (a.length < 64) ? a.length : 64;
    mask = (n == 64) ? '1 : ((64'd1 << n) - 1);
    return a.length == b.length && (a.bits & mask) == (b.bits & mask) && a.path == b.path;
endfunction

function automatic string hist_text(input hist_t h);
    return $sformatf("len %0d bits %h path %h", h.length, h.bits, h.path);
endfunction

// Return stack states, same scheme
typedef logic [63:0] stack_t[$];

stack_t ras_state[int];
int     ras_next;
int     ras_spec;
// A repair push takes its address in the next cycle
bit     ras_late;
int     ras_late_id;
bit     ras_late_pop;
stack_t ras_cmt;

function automatic logic [RAS_W-1:0] ras_token(input int id);
    return {{(RAS_W - 64){1'b0}}, state_token(id, RAS_SALT)};
endfunction

function automatic int ras_id(input logic [RAS_W-1:0] token);
    int id;
    id = int'(token[31:0]);
    if (!token_sound(token[63:0], RAS_SALT) || token[RAS_W-1:64] !== '0 || !ras_state.exists(id))
        return -1;
    return id;
endfunction

function automatic int ras_add(input stack_t s);
    ras_next++;
    ras_state[ras_next] = s;
    if (ras_state.exists(ras_next - 20000)) ras_state.delete(ras_next - 20000);
    return ras_next;
endfunction

function automatic stack_t ras_op(input stack_t s, input bit push, input bit pop,
                                  input logic [63:0] addr);
    stack_t r;
    r = s;
    if (pop && r.size() > 0) void'(r.pop_back());
    if (push) begin
        r.push_back(addr);
        if (r.size() > LV_RAS_N) void'(r.pop_front());
    end
    return r;
endfunction

// An empty stack shows a stale entry, as the real one does
function automatic logic [63:0] ras_top(input stack_t s);
    return (s.size() > 0) ? s[s.size() - 1] : pool_pc[5];
endfunction

// =============================================================================
// FTQ reference model state
// =============================================================================

typedef struct {
    logic [63:0] pc;
    pred_t       pred;
    bit [1:0]    shifted;
    bit [1:0]    noshift;
    int          hist_id;
    int          ras_id;
    bit          info;
    int          max_end;
    bit          extra;
    int          extra_off;
    bit          extra_rvc;
    logic [2:0]  extra_cfi;
} entry_t;

entry_t ent[LV_FTQ_N];
longint head_seq;
longint tail_seq;
longint fetch_seq;

// Second fetch of a block whose taken slot straddles its last halfword, and
// the last block fetched, whose p1 rewrite can ask for one after its fetch.
// The last halfword is the last one before the page end in a block that the
// page cuts short, and the rest starts at the page end.
bit          rest_valid;
longint      rest_seq;
logic [63:0] rest_pc;
bit          last_valid;
longint      last_seq;
logic [63:0] last_next;
int          last_straddle;

function automatic int straddle_end(input logic [63:0] pc);
    return fall_end(pc) + 1;
endfunction

function automatic logic [63:0] rest_start(input logic [63:0] pc);
    return pc + 64'(2 * fall_end(pc));
endfunction
int          cv_rest;
int          cv_rest_p1;
int          cv_rest_page;
int          cv_rest_join;

// A p1 rewrite that makes the last fetched block straddle takes the block
// offered in the same cycle at the rest address as its rest, under its own
// index, and then asks for no rest
bit          p1_straddle;
bit          p1_join;

bit          p1_live;
bit          p1_fresh;
bit          p2_fresh;
int          since_issue;
bit          first_at_page_end;
longint      p1_seq;
logic [63:0] p1_pc;
pred_t       p1_from_p0;
bit          p2_live;
longint      p2_seq;
logic [63:0] p2_pc;
pred_t       p2_from_p1;

bit          running;
logic [63:0] pc_expect;
int          last_p0;
int          full_flush_age;

typedef struct {
    bit          valid;
    int          hist_id;
    int          ras_id;
    logic [63:0] pc;
    bit          rvc;
    logic [2:0]  cfi;
    int          older;
    bit          guard;
    bit          skipped;
} snap_t;

snap_t snap[LV_CKPT_N];

// Repair expected in the next cycle
bit          fix_pending;
string       fix_source;
int          fix_hist_id;
int          fix_shift;
logic [2:0]  fix_bits;
bit          fix_path;
logic [63:0] fix_target;
int          fix_ras_id;
bit          fix_push;
bit          fix_pop;
logic [63:0] fix_addr;
// The pushed address follows the repair by one cycle
bit          addr_pending;
logic [63:0] addr_want;
string       addr_source;

function automatic int idx_of(input longint seq);
    return int'(seq % LV_FTQ_N);
endfunction

function automatic longint seq_of(input int idx);
    longint s;
    s = head_seq + longint'((idx - idx_of(head_seq) + LV_FTQ_N) % LV_FTQ_N);
    return (s < tail_seq) ? s : -1;
endfunction

// Every index except those from the head up to and including the redirecting entry
function automatic logic [LV_FTQ_N-1:0] partial_mask(input longint seq);
    logic [LV_FTQ_N-1:0] mask;
    mask = '1;
    for (longint s = head_seq; s <= seq; s++) mask[idx_of(s)] = 1'b0;
    return mask;
endfunction

// =============================================================================
// Downstream models: aligner, decode, rename, back end
// =============================================================================

typedef struct {
    longint      seq;
    int          idx;
    logic [63:0] pc;
    int          cycle;
} block_t;

block_t fetched_q[$];
block_t taken_q[$];

typedef struct {
    longint      seq;
    int          idx;
    logic [63:0] pc;
    int          off;
    bit          rvc;
    logic [2:0]  cfi;
    int          slot;
    bit          pred_taken;
    bit          last;
    bit          first;
    bit          guard;
} uop_t;

uop_t uop_q[$];

typedef struct {
    uop_t        u;
    bit          ckpt_valid;
    int          ckpt;
    bit          tq_valid;
    int          tq_idx;
    int          saved_tail;
    bit          resolved;
    int          res_cycle;
    bit          taken;
    logic [63:0] target;
    bit          blk_end;
    int          disp_cycle;
    bit          false_br;
} rob_t;

rob_t rob[$];
bit   ckpt_busy[LV_CKPT_N];
int   tq_tail;
bit   block_tq_valid;
int   block_tq_idx;

// The branches of one run of blocks renamed without an entry either all
// stay on the true path or all retire on a false path
bit   block_false;
bit   prev_tq_valid;

// Training queue as the testbench sees it
bit          tq_alloc[LV_TQ_N];
bit          tq_ready[LV_TQ_N];
logic [63:0] tq_pc[LV_TQ_N];
logic [1:0]  tq_cond[LV_TQ_N];
logic [1:0]  tq_taken[LV_TQ_N];
bit          tq_dropped[LV_TQ_N];
logic [2:0]  tq_lost[LV_TQ_N];
int          tq_head_last;
int          tq_stuck;

// Copy queue, training-queue indices in rename order
int          copy_q[$];

// Causes of the lost flag
localparam LOST_RET  = 0;
localparam LOST_DROP = 1;
localparam LOST_BRED = 2;

// Causes waiting for the next block with an entry to retire, and causes
// carried past entries that send no direction update
logic [2:0]  ret_lost;
logic [2:0]  lost_carry;

// A false-path branch retired without an entry since the last block end
bit          false_skip;

typedef struct {
    logic [63:0] pc;
    logic [1:0]  cond;
    logic [1:0]  taken;
    bit          dropped;
    logic [2:0]  lost;
} trained_t;

trained_t trained_q[$];

// Stall phases between runs of normal traffic
localparam PHASE_RUN    = 0;
localparam PHASE_RETIRE = 1;
localparam PHASE_RENAME = 2;
localparam PHASE_BURST  = 3;
localparam PHASE_TRAIN  = 4;

int phase;
int phase_left;

// Micro-ops held by the back end
localparam ROB_N = 320;

// Predecode redirect planned for the next cycle
bit        pd_planned;
longint    pd_seq;

// Override winners of the previous cycle and the event pulses seen
bit     evt_exp_p2;
bit     evt_exp_p1;
longint evt_seen_p2;
longint evt_seen_p1;

// Cover counters
int cv_p1_override;
int cv_p2_override;
int cv_pd;
int cv_res_flush;
int cv_res_both;
int cv_res_slot1;
int cv_bred;
int cv_bred_res;
int cv_pd_under_res;
int cv_fix_pd;
int cv_fix_res;
int cv_fix_res_older;
int cv_full;
int cv_info_p1;
int cv_info_p2;
int cv_edge_first;
int cv_edge_kept;
int cv_second_refetch;
int cv_refetch;
int cv_split;
int cv_tq_none;
int cv_tq_runs;
int cv_ret_false_br;
int cv_copy_drop;
int cv_lost_ret;
int cv_lost_drop;
int cv_bred_waiting;
int cv_lost_set[3];
int cv_lost_clear;
int cv_false_kept;
int cv_past;
int cv_keep;
int cv_tq_move;
int cv_bpd_upd;
int cv_steal;
int cv_page_end;
int cv_fix_bred;
int cv_slotless;
int cv_reset;
int cv_noshift_p2;
int cv_noshift_path;
int cv_fix_guard;
int cv_fix_skip;
int cv_pd_skip;
int cv_cmt_guard;

// =============================================================================
// Table answers
// =============================================================================

// L0 lookup of the PC register, combinational as the real table
always @* begin
    btb_t            b;
    longint unsigned x;
    pred_t           p;
    b = btb_content(lv_bp_pc_p0);
    x = mix64(lv_bp_pc_p0 ^ salt ^ 64'h5555);
    lv_l0_hit_p0   = b.hit && x[1:0] != 2'd0;
    lv_l0_slot_p0  = b.slots;
    lv_l0_taken_p0 = x[3:2];
    p = predict(lv_bp_pc_p0, b.slots, x[3:2], b.target0, b.target1);
    lv_l0_target_p0 = (x[7:4] == 4'd0) ? pool_pick(x >> 8) : p.target;
end

function automatic pred_t p0_prediction(input logic [63:0] pc);
    btb_t            b;
    longint unsigned x;
    pred_t           p;
    logic [63:0]     target;
    b = btb_content(pc);
    x = mix64(pc ^ salt ^ 64'h5555);
    if (!(b.hit && x[1:0] != 2'd0)) return fall_through(pc);
    p = predict(pc, b.slots, x[3:2], b.target0, b.target1);
    target = (x[7:4] == 4'd0) ? pool_pick(x >> 8) : p.target;
    return predict(pc, b.slots, x[3:2], target, target);
endfunction

// =============================================================================
// Cycle engine: checks of this cycle, then model update
// =============================================================================

localparam WIN_NONE = 0;
localparam WIN_BRED = 1;
localparam WIN_RES0 = 2;
localparam WIN_RES1 = 3;
localparam WIN_PD   = 4;
localparam WIN_P2   = 5;
localparam WIN_P1   = 6;

task automatic reset_model();
    head_seq  = 0;
    tail_seq  = 0;
    fetch_seq = 0;
    p1_live   = 0;
    p2_live   = 0;
    running   = 0;
    fix_pending = 0;
    addr_pending = 0;
    ras_late  = 0;
    full_flush_age = 99;
    since_issue = 0;
    p1_fresh  = 0;
    p2_fresh  = 0;
    first_at_page_end = 0;
    for (int i = 0; i < LV_CKPT_N; i++) begin
        snap[i].valid = 0;
        ckpt_busy[i]  = 0;
    end
    for (int i = 0; i < LV_TQ_N; i++) begin
        tq_alloc[i]   = 0;
        tq_ready[i]   = 0;
        tq_dropped[i] = 0;
        tq_lost[i]    = 0;
    end
    tq_tail      = 0;
    tq_head_last = 0;
    copy_q.delete();
    ret_lost     = 0;
    lost_carry   = 0;
    false_skip   = 0;
    phase        = PHASE_RUN;
    phase_left   = 1000;
    rest_valid   = 0;
    last_valid   = 0;

    block_false   = 0;
    prev_tq_valid = 1;
    fetched_q.delete();
    taken_q.delete();
    uop_q.delete();
    rob.delete();
    pd_planned = 0;
endtask

// Back-end state after a full flush by resolution at position pos of the ROB
task automatic squash_after(input int pos);
    int new_tail;
    new_tail = rob[pos].saved_tail;
    while (rob.size() > pos + 1) begin
        rob_t r;
        r = rob.pop_back();
        if (r.ckpt_valid) ckpt_busy[r.ckpt] = 0;
    end
    rob[pos].blk_end = 1;
    while (tq_tail != new_tail) begin
        tq_tail = (tq_tail + 127) % 128;
        tq_alloc[tq_tail % LV_TQ_N] = 0;
        tq_ready[tq_tail % LV_TQ_N] = 0;
    end
    fetched_q.delete();
    taken_q.delete();
    uop_q.delete();
    pd_planned = 0;
endtask

task automatic check_fbi(input pred_t p, input int idx);
    string what;
    what = "";
    if (int'(lv_fbi_end_f1) != p.end_hw) what = {what, " end"};
    if (lv_fbi_taken_f1 !== p.taken) what = {what, " taken"};
    if (p.taken && (lv_fbi_tslot_f1 !== p.tslot || lv_fbi_target_f1 !== p.target))
        what = {what, " slot/target"};
    if (lv_fbi_slot_f1[8] !== p.slot0[8] || (p.slot0[8] && lv_fbi_slot_f1[8:0] !== p.slot0))
        what = {what, " slot0"};
    if (lv_fbi_slot_f1[17] !== p.slot1[8] || (p.slot1[8] && lv_fbi_slot_f1[17:9] !== p.slot1))
        what = {what, " slot1"};
    if (what != "")
        fail($sformatf("block information of idx %0d:%s (seen end %0d taken %b slot %b tgt %h slots %h, expected end %0d taken %b slot %b tgt %h slots %h)",
                       idx, what, lv_fbi_end_f1, lv_fbi_taken_f1, lv_fbi_tslot_f1, lv_fbi_target_f1,
                       lv_fbi_slot_f1, p.end_hw, p.taken, p.tslot, p.target, {p.slot1, p.slot0}));
endtask

// Entry rewrite by a predecode redirect
task automatic predecode_rewrite(input int idx);
    entry_t      e;
    int          off;
    int          len;
    logic [8:0]  desc;
    bit          keep0;
    bit          keep1;
    int          chosen_slot;

    e    = ent[idx];
    off  = int'(lv_pd_off_f2);
    len  = cfi_len(lv_pd_rvc_f2);
    desc = {1'b1, lv_pd_off_f2, lv_pd_cfi_f2, lv_pd_rvc_f2};
    keep0 = e.pred.slot0[8] && int'(e.pred.slot0[7:4]) < off;
    keep1 = e.pred.slot1[8] && int'(e.pred.slot1[7:4]) < off;
    chosen_slot   = -1;
    if (lv_pd_cfi_f2 != LV_CFI_NONE) begin
        if (e.pred.slot0[8] && int'(e.pred.slot0[7:4]) == off) chosen_slot = 0;
        else if (e.pred.slot1[8] && int'(e.pred.slot1[7:4]) == off) chosen_slot = 1;
        else if (!keep0 && !keep1) chosen_slot = 0;
        else if (keep0 && !keep1) chosen_slot = 1;
    end

    e.shifted = 2'b00;
    if (keep0 && e.pred.slot0[3:1] == LV_CFI_BR && !e.noshift[0]) e.shifted[0] = 1;
    if (keep1 && e.pred.slot1[3:1] == LV_CFI_BR && !e.noshift[1]) e.shifted[1] = 1;
    e.noshift = e.noshift & {keep1, keep0};
    if (!keep0) e.pred.slot0[8] = 0;
    if (!keep1) e.pred.slot1[8] = 0;
    e.pred.end_hw = off + len;
    e.pred.target = lv_pd_target_f2;
    e.pred.next_pc = lv_pd_target_f2;
    e.pred.taken  = 0;
    e.pred.tslot  = 0;
    e.extra       = 0;
    if (chosen_slot == 0) begin
        e.pred.slot0   = desc;
        e.pred.target0 = lv_pd_target_f2;
    end else if (chosen_slot == 1) begin
        e.pred.slot1   = desc;
        e.pred.target1 = lv_pd_target_f2;
    end
    if (chosen_slot >= 0) begin
        e.pred.taken = 1;
        e.pred.tslot = chosen_slot[0];
        if (lv_pd_cfi_f2 == LV_CFI_BR) e.shifted[chosen_slot] = 1;
    end else if (lv_pd_cfi_f2 != LV_CFI_NONE) begin
        e.extra     = 1;
        e.extra_off = off;
        e.extra_rvc = lv_pd_rvc_f2;
        e.extra_cfi = lv_pd_cfi_f2;
        cv_slotless++;
    end
    ent[idx] = e;
endtask

// Micro-ops of a block as decode will see them
task automatic decode_block(input block_t b);
    entry_t e;
    uop_t   ops[$];
    uop_t   u;
    int     last_end;

    e = ent[b.idx];
    for (int k = 0; k < 2; k++) begin
        logic [8:0] s;
        s = slot_of(e.pred, k);
        if (s[8] && int'(s[7:4]) < e.pred.end_hw) begin
            u.off        = int'(s[7:4]);
            u.rvc        = s[0];
            u.cfi        = s[3:1];
            u.slot       = k;
            u.pred_taken = e.pred.taken && int'(e.pred.tslot) == k;
            ops.push_back(u);
        end
    end
    if (e.extra) begin
        u.off        = e.extra_off;
        u.rvc        = e.extra_rvc;
        u.cfi        = e.extra_cfi;
        u.slot       = 3;
        u.pred_taken = 0;
        ops.push_back(u);
    end
    last_end = (ops.size() > 0) ? ops[$].off + cfi_len(ops[$].rvc) : 0;
    if (ops.size() == 0 || last_end < e.pred.end_hw) begin
        u.off        = e.pred.end_hw - 1;
        u.rvc        = 1;
        u.cfi        = LV_CFI_NONE;
        u.slot       = 3;
        u.pred_taken = 0;
        ops.push_back(u);
    end
    foreach (ops[i]) begin
        ops[i].seq   = b.seq;
        ops[i].idx   = b.idx;
        ops[i].pc    = b.pc + 64'(2 * ops[i].off);
        ops[i].first = i == 0;
        ops[i].last  = i == ops.size() - 1;
        ops[i].guard = 0;
        uop_q.push_back(ops[i]);
    end
endtask

always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
        hist_t empty;
        reset_model();
        if (lv_bp_valid_p0 || lv_fetch_valid_f0 || lv_pf_valid || lv_hist_fix_valid ||
            lv_ras_fix_valid || lv_l0_wr_valid || lv_btb_upd_valid || lv_bpd_upd_valid ||
            lv_ind_upd_valid || lv_flush_all || lv_ras_push_p2 || lv_ras_pop_p2 ||
            lv_hist_shift_p2 != 2'd0 || lv_hist_path_valid_p2)
            fail($sformatf("FTQ output active while rst_n is low: p0 %b fetch %b probe %b fix %b%b l0 %b upd %b%b%b flush %b ras %b%b hist %0d %b",
                           lv_bp_valid_p0, lv_fetch_valid_f0, lv_pf_valid, lv_hist_fix_valid,
                           lv_ras_fix_valid, lv_l0_wr_valid, lv_btb_upd_valid, lv_bpd_upd_valid,
                           lv_ind_upd_valid, lv_flush_all, lv_ras_push_p2, lv_ras_pop_p2,
                           lv_hist_shift_p2, lv_hist_path_valid_p2));

        // The tables reset with the block
        empty.bits   = 0;
        empty.length = 0;
        empty.path   = 0;
        hist_cmt  = empty;
        hist_spec = hist_add(empty);
        ras_cmt.delete();
        ras_spec  = ras_add(ras_cmt);
        trained_q.delete();
        quiet_inputs();
        started = !release_next;
        if (lv_evt_rdr_p2 !== 1'b0 || lv_evt_rdr_p1 !== 1'b0)
            fail($sformatf("override events p2 %b p1 %b while rst_n is low", lv_evt_rdr_p2, lv_evt_rdr_p1));
        evt_exp_p2 = 0;
        evt_exp_p1 = 0;
    end else begin
        int                  win;
        logic [63:0]         win_target;
        longint              win_seq;
        bit                  res_flush[2];
        bit                  exp_all;
        logic [LV_FTQ_N-1:0] exp_mask;
        pred_t               p0_pred;
        pred_t               p1_pred;
        pred_t               p2_pred;
        bit                  override1;
        bit                  override2;
        bit                  sent2;
        bit                  inplace2;
        bit                  refetch2;
        bit                  p0_valid;
        bit                  rest_go;
        bit                  blk_go;
        int                  blk_end;
        longint              blk_seq;
        logic [63:0]         blk_pc;
        int                  hist_count;
        logic [2:0]          hist_bits;
        bit                  exp_push;
        bit                  exp_path;
        bit                  exp_pop;
        logic [63:0]         exp_addr;
        int                  p2_hist_id;
        int                  p2_ras_id;

        // -------------------------------------------------------------------
        // Stages of this cycle
        // -------------------------------------------------------------------
        p0_valid = lv_bp_valid_p0;
        if (p0_valid) begin
            last_p0 = cycle;
            if (!running) fail("p0 block before the first back-end redirect");
            if (lv_btb_steal_p0 || lv_bpd_steal_p0) fail("p0 block in a steal cycle");
            if (tail_seq - head_seq >= LV_FTQ_N) fail("p0 block with the FTQ full");
            if (lv_bp_pc_p0 !== pc_expect)
                fail($sformatf("p0 PC %h, expected %h", lv_bp_pc_p0, pc_expect));
            p0_pred = p0_prediction(lv_bp_pc_p0);
            if (int'(lv_bp_pc_p0[11:0]) > 4064) cv_page_end++;
        end
        if (lv_btb_steal_p0 || lv_bpd_steal_p0) cv_steal++;
        if (tail_seq - head_seq >= LV_FTQ_N) cv_full++;
        // A full flush restarts p0 and the fetch bypass in the next cycle at any occupancy
        if (running && full_flush_age == 0 && !(lv_btb_steal_p0 || lv_bpd_steal_p0) &&
            (!p0_valid || !lv_fetch_valid_f0 || lv_fetch_pc_f0 !== lv_bp_pc_p0))
            fail($sformatf("no p0 block and fetch in the cycle after a full flush (p0 %b fetch %b)",
                           p0_valid, lv_fetch_valid_f0));
        if (running && cycle - last_p0 > 400) begin
            fail("no p0 block for 400 cycles");
            last_p0 = cycle;
        end

        override1 = 0;
        if (p1_live) begin
            if (lv_btb_hit_p1)
                p1_pred = predict(p1_pc, lv_btb_slot_p1, lv_bpd_taken_p1, lv_btb_target_p1[63:0],
                                  lv_btb_target_p1[127:64]);
            else
                p1_pred = p1_from_p0;
            override1 = lv_btb_hit_p1 && differs_p1(p1_pred, p1_from_p0);
        end

        override2 = 0;
        sent2     = 0;
        inplace2  = 0;
        if (p2_live) begin
            logic [63:0] t[2];
            // Every block takes its p2 prediction, a fetched one where it is
            sent2 = p2_seq < fetch_seq;
            for (int k = 0; k < 2; k++) begin
                logic [8:0] s;
                s = slot_of(p2_from_p1, k);
                t[k] = target_of(p2_from_p1, k);
                if (is_pop(s[3:1])) t[k] = lv_ras_top_p2;
                else if ((s[3:1] == LV_CFI_JALR || s[3:1] == LV_CFI_ICALL) && lv_ind_hit_p2)
                    t[k] = lv_ind_target_p2;
            end
            p2_pred = predict(p2_pc, {p2_from_p1.slot1, p2_from_p1.slot0}, lv_bpd_taken_p2,
                              t[0], t[1]);
            override2 = differs_p2(p2_pred, p2_from_p1);
            if (sent2) cv_info_p2++;
            // A change that ends the block at a 32-bit slot in its last
            // halfword refetches it, or is not made in the first block after
            // a full flush
            begin
                bit past;
                past = (p2_pred.taken && p2_pred.end_hw > fall_end(p2_pc)) ||
                       (p2_from_p1.taken && p2_from_p1.end_hw > fall_end(p2_pc));
                inplace2 = sent2 && !past;
                if (p2_fresh && sent2 && past) begin
                    if (override2) cv_keep++;
                    p2_pred   = p2_from_p1;
                    override2 = 0;
                end
            end
            if (inplace2 && p2_from_p1.taken &&
                (!p2_pred.taken || (p2_pred.tslot && !p2_from_p1.tslot))) begin
                p2_pred = split_at(p2_from_p1, p2_pc);
                cv_split++;
            end
            if (full_flush_age == 3 && first_at_page_end && sent2 && override2) cv_edge_kept++;
            p2_hist_id = token_id(lv_bpd_hist_p2);
            p2_ras_id  = ras_id(lv_ras_ckpt_p2);
        end

        // Input rule of the FTQ
        if (lv_pd_valid_f2 && p2_live && seq_of(int'(lv_pd_idx_f2)) == p2_seq)
            fail($sformatf("testbench: predecode report names idx %0d in its p2 cycle", lv_pd_idx_f2));

        // -------------------------------------------------------------------
        // Redirect arbitration
        // -------------------------------------------------------------------
        res_flush[0] = lv_res_valid[0] && (lv_res_mispredict[0] || lv_res_diverged[0]);
        res_flush[1] = lv_res_valid[1] && (lv_res_mispredict[1] || lv_res_diverged[1]);
        win = WIN_NONE;
        win_seq = -1;
        if (lv_bred_valid) begin
            win = WIN_BRED;
            win_target = lv_bred_target;
        end else if (res_flush[0]) begin
            win = WIN_RES0;
            win_target = lv_res_target[63:0];
        end else if (res_flush[1]) begin
            win = WIN_RES1;
            win_target = lv_res_target[127:64];
        end else if (lv_pd_valid_f2) begin
            win = WIN_PD;
            win_target = lv_pd_target_f2;
            win_seq = seq_of(int'(lv_pd_idx_f2));
            if (win_seq < 0) fail($sformatf("testbench: predecode of dead idx %0d", lv_pd_idx_f2));
        end else if (p2_live && override2) begin
            win = WIN_P2;
            win_target = p2_pred.next_pc;
            win_seq = p2_seq;
        end else if (p1_live && override1) begin
            win = WIN_P1;
            win_target = p1_pred.next_pc;
            win_seq = p1_seq;
        end
        if (lv_bred_valid && (res_flush[0] || res_flush[1])) cv_bred_res++;
        if (res_flush[0] && res_flush[1]) cv_res_both++;
        if (win == WIN_RES1) cv_res_slot1++;
        if (lv_pd_valid_f2 && (win == WIN_RES0 || win == WIN_RES1)) cv_pd_under_res++;
        if (win == WIN_P1) cv_p1_override++;
        if (win == WIN_P2) cv_p2_override++;

        // Override events follow the winner by one cycle
        if (lv_evt_rdr_p2 !== evt_exp_p2 || lv_evt_rdr_p1 !== evt_exp_p1)
            fail($sformatf("override events p2 %b p1 %b, expected %b %b from the previous winner",
                           lv_evt_rdr_p2, lv_evt_rdr_p1, evt_exp_p2, evt_exp_p1));
        evt_seen_p2 += lv_evt_rdr_p2 === 1'b1;
        evt_seen_p1 += lv_evt_rdr_p1 === 1'b1;
        evt_exp_p2 = win == WIN_P2;
        evt_exp_p1 = win == WIN_P1;
        if (win == WIN_PD) cv_pd++;
        if (win == WIN_RES0 || win == WIN_RES1) cv_res_flush++;
        if (win == WIN_BRED) cv_bred++;

        if (trace)
            $display("T %0d p0 %b %h | p1 %b %0d ov%b | p2 %b %0d ov%b | win %0d | f %b%b %h/%0d | al %b %0d | pd %b %0d | head %0d tail %0d fetch %0d | r2 %b end %b | fl %b %h",
                     cycle, p0_valid, lv_bp_pc_p0, p1_live, p1_live ? idx_of(p1_seq) : -1, override1,
                     p2_live, p2_live ? idx_of(p2_seq) : -1, override2, win, lv_fetch_valid_f0,
                     lv_fetch_ready_f0, lv_fetch_pc_f0, lv_fetch_idx_f0, lv_al_take_f1, lv_al_idx_f1,
                     lv_pd_valid_f2, lv_pd_idx_f2, idx_of(head_seq), idx_of(tail_seq),
                     idx_of(fetch_seq), lv_r2_valid, lv_r2_blk_end, lv_flush_all, lv_flush_mask);

        if (trace && p2_live)
            $display("T %0d p2 idx %0d pc %h slots %h/%h flags %b ras_top %h ind %b %h -> taken %b slot %b end %0d target %h",
                     cycle, idx_of(p2_seq), p2_pc, p2_from_p1.slot1, p2_from_p1.slot0,
                     lv_bpd_taken_p2, lv_ras_top_p2, lv_ind_hit_p2, lv_ind_target_p2,
                     p2_pred.taken, p2_pred.tslot, p2_pred.end_hw, p2_pred.target);

        // -------------------------------------------------------------------
        // Flush outputs
        // -------------------------------------------------------------------
        exp_all  = win == WIN_BRED || win == WIN_RES0 || win == WIN_RES1;
        exp_mask = exp_all ? '1 : (win_seq >= 0) ? partial_mask(win_seq) : '0;
        // A p2 change of a fetched block goes to the aligner, or refetches the
        // block when the aligner can not apply it
        refetch2 = win == WIN_P2 && sent2 && !inplace2;
        if (refetch2) begin
            exp_mask[idx_of(p2_seq)] = 1'b1;
            cv_past++;
        end
        if (win == WIN_P2 && inplace2) begin
            cv_refetch++;
            if (full_flush_age == 2) cv_second_refetch++;
        end
        if (lv_drop_f2 !== (refetch2 && ent[idx_of(p2_seq)].info))
            fail($sformatf("f2 drop %b, expected %b", lv_drop_f2, refetch2 && ent[idx_of(p2_seq)].info));
        if (lv_fix_valid_p2 !== (win == WIN_P2 && inplace2) ||
            (win == WIN_P2 && inplace2 && (int'(lv_fix_end_p2) != p2_pred.end_hw ||
             lv_fix_taken_p2 !== p2_pred.taken || lv_fix_target_p2 !== p2_pred.target)))
            fail($sformatf("p2 change for the aligner %b end %0d taken %b target %h, expected %b %0d %b %h",
                           lv_fix_valid_p2, lv_fix_end_p2, lv_fix_taken_p2, lv_fix_target_p2,
                           win == WIN_P2 && inplace2, p2_pred.end_hw, p2_pred.taken, p2_pred.target));
        if (lv_flush_all !== exp_all || lv_flush_be !== (win == WIN_BRED) ||
            lv_flush_ckpt_valid !== (win == WIN_RES0 || win == WIN_RES1) ||
            (win == WIN_RES0 && lv_flush_ckpt !== lv_res_ckpt[3:0]) ||
            (win == WIN_RES1 && lv_flush_ckpt !== lv_res_ckpt[7:4]))
            fail($sformatf("flush outputs all %b be %b ckpt %b/%0d for winner %0d",
                           lv_flush_all, lv_flush_be, lv_flush_ckpt_valid, lv_flush_ckpt, win));
        if (lv_flush_mask !== exp_mask)
            fail($sformatf("flush mask %h, expected %h (winner %0d, head %0d, entry %0d)",
                           lv_flush_mask, exp_mask, win, idx_of(head_seq),
                           (win_seq >= 0) ? idx_of(win_seq) : -1));

        // -------------------------------------------------------------------
        // History and return-stack update of the p2 block
        // -------------------------------------------------------------------
        hist_count = 0;
        hist_bits  = 0;
        exp_push   = 0;
        exp_pop    = 0;
        exp_addr   = 0;
        if (p2_live && !exp_all && win != WIN_PD) begin
            shift_of(p2_pred, lv_pred_noshift_p2, hist_count, hist_bits);
            begin
                int          all_count;
                logic [2:0]  all_bits;
                shift_of(p2_pred, 2'b00, all_count, all_bits);
                if (all_count != hist_count) cv_noshift_p2++;
            end
            if (p2_pred.taken) begin
                logic [8:0] s;
                s = slot_of(p2_pred, int'(p2_pred.tslot));
                exp_push = is_call(s[3:1]);
                exp_pop  = is_pop(s[3:1]);
                exp_addr = p2_pc + 64'(2 * (int'(s[7:4]) + cfi_len(s[0])));
            end
        end
        exp_path = p2_live && !exp_all && win != WIN_PD && p2_pred.taken &&
                   !lv_pred_noshift_p2[p2_pred.tslot];
        if (p2_live && !exp_all && win != WIN_PD && p2_pred.taken && lv_pred_noshift_p2[p2_pred.tslot])
            cv_noshift_path++;
        if (int'(lv_hist_shift_p2) != hist_count ||
            (hist_count == 1 && lv_hist_bits_p2[0] !== hist_bits[0]) ||
            (hist_count == 2 && lv_hist_bits_p2 !== hist_bits[1:0]) ||
            lv_hist_path_valid_p2 !== exp_path ||
            (exp_path && lv_hist_path_tgt_p2 !== p2_pred.target))
            fail($sformatf("p2 history update shift %0d bits %b path %b %h, expected %0d %b path %b %h",
                           lv_hist_shift_p2, lv_hist_bits_p2, lv_hist_path_valid_p2,
                           lv_hist_path_tgt_p2, hist_count, hist_bits[1:0], exp_path,
                           p2_pred.target));
        if (lv_ras_push_p2 !== exp_push || lv_ras_pop_p2 !== exp_pop ||
            (exp_push && lv_ras_addr_p2 !== exp_addr))
            fail($sformatf("p2 return stack push %b pop %b addr %h, expected %b %b %h",
                           lv_ras_push_p2, lv_ras_pop_p2, lv_ras_addr_p2, exp_push, exp_pop, exp_addr));

        // -------------------------------------------------------------------
        // Repair of the redirect of the previous cycle
        // -------------------------------------------------------------------
        if (addr_pending && lv_ras_fix_addr !== addr_want)
            fail($sformatf("%s return-stack repair push address %h, expected %h", addr_source,
                           lv_ras_fix_addr, addr_want));
        addr_pending = 0;
        // A back-end redirect in the repair cycle does not hold the repair back
        if (fix_pending && lv_bred_valid) cv_fix_bred++;
        if (lv_hist_fix_valid !== fix_pending || lv_ras_fix_valid !== fix_pending) begin
            fail($sformatf("repair valid hist %b ras %b, expected %b", lv_hist_fix_valid,
                           lv_ras_fix_valid, fix_pending));
        end else if (fix_pending) begin
            int    id;
            int    rid;
            hist_t seen;
            hist_t want;
            id  = token_id(lv_hist_fix_state);
            rid = ras_id(lv_ras_fix_ckpt);
            if (id < 0 || fix_hist_id < 0) begin
                fail($sformatf("%s repair restores an unknown history state %h (expected state %0d)",
                               fix_source, lv_hist_fix_state[63:0], fix_hist_id));
            end else begin
                seen = hist_shift(hist_state[id], int'(lv_hist_fix_shift), lv_hist_fix_bits);
                if (lv_hist_fix_path_valid) seen = hist_path(seen, lv_hist_fix_path_tgt);
                want = hist_shift(hist_state[fix_hist_id], fix_shift, fix_bits);
                if (fix_path) want = hist_path(want, fix_target);
                if (!hist_same(seen, want))
                    fail($sformatf("%s repair gives history %s, retained branches give %s (state %0d shift %0d bits %b path %b)",
                                   fix_source, hist_text(seen), hist_text(want), id,
                                   lv_hist_fix_shift, lv_hist_fix_bits, lv_hist_fix_path_valid));
            end
            if (rid < 0 || rid != fix_ras_id || lv_ras_fix_push !== fix_push ||
                lv_ras_fix_pop !== fix_pop)
                fail($sformatf("%s return-stack repair state %0d push %b pop %b, expected %0d %b %b",
                               fix_source, rid, lv_ras_fix_push, lv_ras_fix_pop, fix_ras_id,
                               fix_push, fix_pop));
            addr_pending = fix_push;
            addr_want    = fix_addr;
            addr_source  = fix_source;
            if (fix_source == "resolution" && fix_shift > 1) cv_fix_res_older++;
        end
        fix_pending = 0;

        // -------------------------------------------------------------------
        // Committed copies, combinational from the retirement port
        // -------------------------------------------------------------------
        for (int i = 0; i < LV_RET_N; i++) begin
            bit          live;
            logic [2:0]  cfi;
            bit          taken;
            bit          want_br;
            bit          want_taken;
            bit          want_ras;
            bit          want_push;
            bit          want_pop;
            logic [63:0] pc;
            live  = lv_ret_valid[i] && !lv_ret_false_path[i];
            cfi   = lv_ret_cfi[3*i +: 3];
            taken = lv_ret_taken[i];
            pc    = lv_ret_pc[64*i +: 64];
            want_br    = live && cfi == LV_CFI_BR && (lv_ret_br_slot[2*i +: 2] != LV_SLOT_NONE || taken);
            want_taken = live && cfi != LV_CFI_NONE && taken;
            // A retiring guard leaves the committed history and path alone
            if (lv_ret_role[2*i +: 2] == LV_ROLE_GUARD) begin
                if (want_br || want_taken) cv_cmt_guard++;
                want_br    = 0;
                want_taken = 0;
            end
            want_ras   = live && (is_call(cfi) || is_pop(cfi));
            want_push  = live && is_call(cfi);
            want_pop   = live && is_pop(cfi);
            if (lv_hist_cmt_br[i] !== want_br || lv_hist_cmt_taken[i] !== want_taken ||
                (want_taken && lv_hist_cmt_tgt[64*i +: 64] !== lv_ret_target[64*i +: 64]) ||
                lv_ras_cmt_valid[i] !== want_ras || (want_ras && lv_ras_cmt_push[i] !== want_push) ||
                (want_ras && lv_ras_cmt_pop[i] !== want_pop) ||
                (want_push && lv_ras_cmt_addr[64*i +: 64] !== pc + (lv_ret_rvc[i] ? 64'd2 : 64'd4)))
                fail($sformatf("committed copy of retirement slot %0d: br %b taken %b ras %b push %b pop %b, expected %b %b %b %b %b",
                               i, lv_hist_cmt_br[i], lv_hist_cmt_taken[i], lv_ras_cmt_valid[i],
                               lv_ras_cmt_push[i], lv_ras_cmt_pop[i], want_br, want_taken, want_ras,
                               want_push, want_pop));
        end
        if (lv_hist_cmt_restore !== lv_bred_valid || lv_ras_cmt_restore !== lv_bred_valid)
            fail("committed restore does not follow lv_bred_valid");

        // -------------------------------------------------------------------
        // Fetch, prefetch and block information
        // -------------------------------------------------------------------
        p1_straddle = p1_live && last_valid && last_seq == p1_seq && p1_pred.end_hw == last_straddle;
        p1_join     = 0;
        if (!exp_all) begin
            if (rest_valid) begin
                if (!lv_fetch_valid_f0 || lv_fetch_pc_f0 !== rest_pc || int'(lv_fetch_idx_f0) != idx_of(rest_seq))
                    fail($sformatf("fetch valid %b pc %h idx %0d, expected the rest of idx %0d at pc %h",
                                   lv_fetch_valid_f0, lv_fetch_pc_f0, lv_fetch_idx_f0, idx_of(rest_seq),
                                   rest_pc));
            end else if (fetch_seq < tail_seq) begin
                entry_t e;
                int     want_idx;
                e        = ent[idx_of(fetch_seq)];
                p1_join  = p1_straddle && e.pc == last_next;
                want_idx = p1_join ? idx_of(p1_seq) : idx_of(fetch_seq);
                if (!lv_fetch_valid_f0 || lv_fetch_pc_f0 !== e.pc || int'(lv_fetch_idx_f0) != want_idx)
                    fail($sformatf("fetch valid %b pc %h idx %0d, expected waiting entry pc %h idx %0d",
                                   lv_fetch_valid_f0, lv_fetch_pc_f0, lv_fetch_idx_f0, e.pc,
                                   want_idx));
            end else begin
                int want_idx;
                p1_join  = p1_straddle && p0_valid && lv_bp_pc_p0 == last_next;
                want_idx = p1_join ? idx_of(p1_seq) : idx_of(tail_seq);
                if (p1_join && win == WIN_NONE)
                    fail("testbench: p1 made the last fetched block straddle without a redirect");
                if (win == WIN_NONE &&
                    (lv_fetch_valid_f0 !== p0_valid ||
                     (p0_valid && (lv_fetch_pc_f0 !== lv_bp_pc_p0 || int'(lv_fetch_idx_f0) != want_idx))))
                    fail($sformatf("fetch bypass valid %b pc %h idx %0d, expected %b pc %h idx %0d",
                                   lv_fetch_valid_f0, lv_fetch_pc_f0, lv_fetch_idx_f0, p0_valid,
                                   lv_bp_pc_p0, want_idx));
                if (p1_join && lv_fetch_valid_f0 && int'(lv_fetch_idx_f0) != want_idx)
                    fail($sformatf("fetch bypass idx %0d, expected the rest of idx %0d", lv_fetch_idx_f0,
                                   want_idx));
            end
        end
        if (lv_pf_valid && (exp_all || full_flush_age < 2))
            fail("probe offered in a full-flush cycle or the two cycles after it");
        if (lv_pf_valid && lv_pf_ready && !exp_all) begin
            bit found;
            found = 0;
            // Released entries count until reused, because a probe can wait in its register
            for (longint s = (tail_seq > LV_FTQ_N) ? tail_seq - LV_FTQ_N : 0; s < tail_seq; s++) begin
                entry_t e;
                logic [63:0] line;
                e = ent[idx_of(s)];
                line = {e.pc[63:6], 6'd0};
                if (lv_pf_vaddr == line) found = 1;
                // Any prediction the entry has held may have set the probe
                if (int'(e.pc[5:0]) + 2 * e.max_end > 64 && lv_pf_vaddr == line + 64'd64) found = 1;
            end
            if (!found || lv_pf_vaddr[5:0] != 6'd0)
                fail($sformatf("probe of %h is no line of a queued block", lv_pf_vaddr));
        end
        if (lv_al_take_f1 && !exp_all && !exp_mask[lv_al_idx_f1]) begin
            longint s;
            s = seq_of(int'(lv_al_idx_f1));
            if (s < 0) fail($sformatf("testbench: aligner took dead idx %0d", lv_al_idx_f1));
            else if (p1_live && s == p1_seq) begin
                check_fbi(p1_pred, int'(lv_al_idx_f1));
                cv_info_p1++;
            end else begin
                check_fbi(ent[idx_of(s)].pred, int'(lv_al_idx_f1));
            end
        end

        // -------------------------------------------------------------------
        // Rename reports: snapshots and releases
        // -------------------------------------------------------------------
        if (!exp_all) begin
            for (int i = 0; i < LV_DISP_N; i++) begin
                int idx;
                if (!lv_r2_valid[i]) continue;
                idx = int'(lv_r2_ftq_idx[6*i +: 6]);
                if (lv_r2_ckpt_valid[i]) begin
                    snap_t  n;
                    entry_t e;
                    int     off;
                    e   = ent[idx];
                    off = int'(5'(lv_r2_pc[64*i+1 +: 5] - e.pc[5:1]));
                    n.valid   = 1;
                    n.hist_id = e.hist_id;
                    n.ras_id  = e.ras_id;
                    n.pc      = lv_r2_pc[64*i +: 64];
                    n.rvc     = lv_r2_rvc[i];
                    n.cfi     = lv_r2_cfi[3*i +: 3];
                    n.older   = 0;
                    n.guard   = lv_r2_role[2*i +: 2] == LV_ROLE_GUARD;
                    n.skipped = 0;
                    if (e.shifted[0] && int'(e.pred.slot0[7:4]) < off) n.older++;
                    if (e.shifted[1] && int'(e.pred.slot1[7:4]) < off) n.older++;
                    if (e.noshift[0] && e.pred.slot0[8] && e.pred.slot0[3:1] == LV_CFI_BR &&
                        int'(e.pred.slot0[7:4]) < off) n.skipped = 1;
                    if (e.noshift[1] && e.pred.slot1[8] && e.pred.slot1[3:1] == LV_CFI_BR &&
                        int'(e.pred.slot1[7:4]) < off) n.skipped = 1;
                    snap[lv_r2_ckpt[4*i +: 4]] = n;
                end
                if (lv_r2_blk_end[i]) begin
                    if (head_seq >= tail_seq || idx != idx_of(head_seq))
                        fail($sformatf("testbench: release of idx %0d, head is %0d", idx, idx_of(head_seq)));
                    else
                        head_seq++;
                end
            end
        end

        // -------------------------------------------------------------------
        // Fetch and aligner
        // -------------------------------------------------------------------
        rest_go = 0;
        blk_go  = 0;
        if (!exp_all && lv_fetch_valid_f0 && lv_fetch_ready_f0) begin
            block_t b;
            b.cycle = cycle;
            if (rest_valid) begin
                // The aligner model takes no rest, which the FTQ never sees
                rest_go = 1;
                cv_rest++;
            end else if (fetch_seq < tail_seq) begin
                b.seq = fetch_seq;
                b.pc  = ent[idx_of(fetch_seq)].pc;
                // The end the aligner will read, with p2 and p1 forwarded
                if (p2_live && p2_seq == fetch_seq) blk_end = p2_pred.end_hw;
                else if (p1_live && p1_seq == fetch_seq) blk_end = p1_pred.end_hw;
                else blk_end = ent[idx_of(fetch_seq)].pred.end_hw;
                blk_go  = 1;
                blk_seq = b.seq;
                blk_pc  = b.pc;
                fetch_seq++;
                b.idx = idx_of(b.seq);
                if (!exp_mask[b.idx]) fetched_q.push_back(b);
            end else if (p0_valid && win == WIN_NONE) begin
                b.seq = tail_seq;
                b.pc  = lv_bp_pc_p0;
                b.idx = idx_of(b.seq);
                blk_end = p0_pred.end_hw;
                blk_go  = 1;
                blk_seq = b.seq;
                blk_pc  = b.pc;
                fetch_seq = tail_seq + 1;
                fetched_q.push_back(b);
            end else if (p0_valid) begin
                // The p0 block of a redirect cycle is fetched and dropped
                blk_end = p0_pred.end_hw;
                blk_go  = 1;
                blk_seq = tail_seq;
                blk_pc  = lv_bp_pc_p0;
            end
        end
        if (lv_al_take_f1 && !exp_all && !exp_mask[lv_al_idx_f1]) begin
            block_t b;
            ent[lv_al_idx_f1].info = 1;
            if (fetched_q.size() == 0 || fetched_q[0].idx != int'(lv_al_idx_f1)) begin
                fail("testbench: aligner took a block out of order");
            end else begin
                b = fetched_q.pop_front();
                b.cycle = cycle;
                taken_q.push_back(b);
            end
        end

        // -------------------------------------------------------------------
        // Entry rewrites and pointers
        // -------------------------------------------------------------------
        if (p2_live) begin
            ent[idx_of(p2_seq)].hist_id = p2_hist_id;
            ent[idx_of(p2_seq)].ras_id  = p2_ras_id;
            if (p2_hist_id < 0) fail("testbench: p2 history token not decodable");
        end
        if (p2_live) ent[idx_of(p2_seq)].noshift = lv_pred_noshift_p2;
        if (p2_live && !exp_all && win != WIN_PD) begin
            entry_t e;
            e = ent[idx_of(p2_seq)];
            e.pred = p2_pred;
            if (p2_pred.end_hw > e.max_end) e.max_end = p2_pred.end_hw;
            e.shifted = 2'b00;
            for (int k = 0; k < 2; k++) begin
                logic [8:0] s;
                s = slot_of(p2_pred, k);
                if (s[8] && s[3:1] == LV_CFI_BR &&
                    (!(p2_pred.taken || p2_pred.split) || k <= int'(p2_pred.tslot)) &&
                    !lv_pred_noshift_p2[k])
                    e.shifted[k] = 1;
            end
            ent[idx_of(p2_seq)] = e;
        end
        if (p1_live && (win == WIN_NONE || win == WIN_P1)) begin
            ent[idx_of(p1_seq)].pred = p1_pred;
            if (p1_pred.end_hw > ent[idx_of(p1_seq)].max_end) ent[idx_of(p1_seq)].max_end = p1_pred.end_hw;
        end

        if (win == WIN_PD && win_seq >= 0) begin
            entry_t e;
            int     count;
            e = ent[idx_of(win_seq)];
            count = 0;
            for (int k = 0; k < 2; k++) begin
                logic [8:0] s;
                s = slot_of(e.pred, k);
                if (s[8] && s[3:1] == LV_CFI_BR && int'(s[7:4]) < int'(lv_pd_off_f2)) begin
                    if (!e.noshift[k]) count++;
                    else cv_pd_skip++;
                end
            end
            fix_pending = 1;
            fix_source  = "predecode";
            fix_hist_id = e.hist_id;
            fix_bits    = 3'd0;
            if (lv_pd_cfi_f2 == LV_CFI_BR) begin
                fix_bits[count] = 1'b1;
                count++;
            end
            fix_shift   = count;
            fix_path    = lv_pd_cfi_f2 != LV_CFI_NONE;
            fix_target  = lv_pd_target_f2;
            fix_ras_id  = e.ras_id;
            fix_push    = is_call(lv_pd_cfi_f2);
            fix_pop     = is_pop(lv_pd_cfi_f2);
            fix_addr    = e.pc + 64'(2 * int'(lv_pd_off_f2)) + (lv_pd_rvc_f2 ? 64'd2 : 64'd4);
            cv_fix_pd++;
            predecode_rewrite(idx_of(win_seq));
        end
        if (win == WIN_RES0 || win == WIN_RES1) begin
            int    k;
            snap_t n;
            k = (win == WIN_RES0) ? 0 : 1;
            n = snap[lv_res_ckpt[4*k +: 4]];
            if (!n.valid) fail("testbench: resolution of an unwritten snapshot");
            fix_pending = 1;
            fix_source  = "resolution";
            fix_hist_id = n.hist_id;
            fix_bits    = 3'd0;
            fix_shift   = n.older;
            if (n.cfi == LV_CFI_BR && !n.guard) begin
                fix_bits[n.older] = lv_res_taken[k];
                fix_shift++;
            end
            fix_path    = lv_res_taken[k] && !n.guard;
            if (n.guard) cv_fix_guard++;
            if (n.skipped) cv_fix_skip++;
            fix_target  = lv_res_target[64*k +: 64];
            fix_ras_id  = n.ras_id;
            fix_push    = is_call(n.cfi);
            fix_pop     = is_pop(n.cfi);
            fix_addr    = n.pc + (n.rvc ? 64'd2 : 64'd4);
            cv_fix_res++;
        end

        if (exp_all) begin
            head_seq  = tail_seq;
            fetch_seq = tail_seq;
        end else if (win_seq >= 0) begin
            tail_seq = win_seq + 1;
            if (fetch_seq > tail_seq) fetch_seq = tail_seq;
            if (refetch2) fetch_seq = win_seq;
        end

        // Rest of a straddling block. A partial flush keeps it for a block
        // older than the redirect, and for the redirecting block itself when
        // the block was fetched in the cycle that rewrote it.
        begin
            bit part;
            bit blk_kept;
            bit rest_kept;
            bit p1_rest;
            part      = !exp_all && (win == WIN_PD || win == WIN_P2 || win == WIN_P1);
            blk_kept  = !part || blk_seq < win_seq || (blk_seq == win_seq && !refetch2);
            rest_kept = !part || rest_seq < win_seq;
            p1_rest   = p1_live && (!part || p1_seq <= win_seq) && p1_pred.end_hw == last_straddle &&
                        last_valid && last_seq == p1_seq && !(rest_valid && rest_seq == p1_seq) &&
                        !(p1_join && blk_go);
            if (p1_join && blk_go) cv_rest_join++;
            if (exp_all) begin
                rest_valid = 0;
                last_valid = 0;
            end else begin
                if (p1_rest) begin
                    rest_valid = 1;
                    rest_seq   = p1_seq;
                    rest_pc    = last_next;
                    cv_rest_p1++;
                end else if (rest_go || (rest_valid && !rest_kept)) begin
                    rest_valid = 0;
                end else if (blk_go && blk_kept && blk_end == straddle_end(blk_pc)) begin
                    rest_valid = 1;
                    rest_seq   = blk_seq;
                    rest_pc    = rest_start(blk_pc);
                    if (fall_end(blk_pc) < 16) cv_rest_page++;
                end
                // Only a kept fetch is recorded, and a flush that drops the
                // recorded block forgets it, because its index comes back
                if (blk_go) begin
                    last_valid    = blk_kept;
                    last_seq      = blk_seq;
                    last_next     = rest_start(blk_pc);
                    last_straddle = straddle_end(blk_pc);
                end else if (part && !(last_seq < win_seq || (last_seq == win_seq && !refetch2))) begin
                    last_valid = 0;
                end
            end
        end

        // New entry and the next stages
        begin
            bit          next_p1;
            bit          next_p2;
            next_p2 = p1_live && (win == WIN_NONE || win == WIN_P1);
            next_p1 = p0_valid && win == WIN_NONE;
            if (next_p2) begin
                p2_seq     = p1_seq;
                p2_pc      = p1_pc;
                p2_from_p1 = p1_pred;
                p2_fresh   = p1_fresh;
            end
            if (next_p1) begin
                entry_t e;
                e.pc      = lv_bp_pc_p0;
                e.pred    = p0_pred;
                e.shifted = 2'b00;
                e.noshift = 2'b00;
                e.hist_id = -1;
                e.ras_id  = -1;
                e.info    = 0;
                e.max_end = p0_pred.end_hw;
                e.extra   = 0;
                ent[idx_of(tail_seq)] = e;
                p1_seq     = tail_seq;
                p1_pc      = lv_bp_pc_p0;
                p1_from_p0 = p0_pred;
                // The first block after a full flush, and the second when the
                // first holds only the page's last halfword
                p1_fresh   = since_issue == 0 || (since_issue == 1 && first_at_page_end);
                tail_seq++;
            end
            p2_live = next_p2;
            p1_live = next_p1;
        end

        if (win != WIN_NONE) pc_expect = win_target;
        else if (p0_valid) pc_expect = p0_pred.next_pc;
        if (win == WIN_BRED) running = 1;
        full_flush_age = exp_all ? 0 : full_flush_age + 1;
        if (p0_valid && since_issue == 0) begin
            first_at_page_end = lv_bp_pc_p0[11:1] == 11'h7ff;
            if (first_at_page_end && !exp_all) cv_edge_first++;
        end
        if (exp_all) since_issue = 0;
        else if (p0_valid && since_issue < 2) since_issue++;

        // Flushes drop fetched, taken and decoded blocks
        if (exp_all) begin
            fetched_q.delete();
            taken_q.delete();
            uop_q.delete();
            pd_planned = 0;
        end else if (exp_mask != '0) begin
            block_t kept[$];
            kept.delete();
            foreach (fetched_q[i]) if (!exp_mask[fetched_q[i].idx]) kept.push_back(fetched_q[i]);
            fetched_q = kept;
            kept.delete();
            foreach (taken_q[i]) if (!exp_mask[taken_q[i].idx]) kept.push_back(taken_q[i]);
            taken_q = kept;
            if (pd_planned && exp_mask[idx_of(pd_seq)]) pd_planned = 0;
        end

        back_end_cycle(win, exp_all);
        tables_cycle();
        decode_cycle();
        plan_inputs();
    end
end

// =============================================================================
// Back end, tables and decode, once a cycle after the checks
// =============================================================================

rob_t   r2_plan[$];
int     ret_count;
bit     ret_false[LV_RET_N];
int     res_uid[2];
int     uid_next;
bit     tq_expect_zero;
bit     started;
bit     release_next;

int rob_uid[$];

task automatic back_end_cycle(input int win, input bit exp_all);
    int h;

    // Training-queue head against the retired blocks
    h = int'(lv_tq_head);
    if (tq_expect_zero) begin
        if (h != 0) fail($sformatf("training-queue head %0d after a back-end redirect", h));
        tq_expect_zero = 0;
        tq_head_last   = h;
    end
    if (h != tq_head_last) begin
        int ahead;
        ahead = (h - tq_head_last + 128) % 128;
        if (ahead > (tq_tail - tq_head_last + 128) % 128)
            fail($sformatf("training-queue head %0d passed the tail %0d", h, tq_tail));
        for (int p = tq_head_last; p != h; p = (p + 1) % 128) begin
            int i;
            i = p % LV_TQ_N;
            if (!tq_alloc[i] || !tq_ready[i]) begin
                fail($sformatf("training-queue head passed entry %0d before its block retired", i));
            end else begin
                trained_t t;
                t.pc      = tq_pc[i];
                t.cond    = tq_cond[i];
                t.taken   = tq_taken[i];
                t.dropped = tq_dropped[i];
                t.lost    = tq_lost[i];
                trained_q.push_back(t);
                if (t.dropped && t.cond != 2'b00) cv_lost_drop++;
            end
            tq_alloc[i] = 0;
            tq_ready[i] = 0;
        end
        tq_head_last = h;
        tq_stuck     = 0;
        cv_tq_move++;
    end else if (tq_alloc[h % LV_TQ_N] && tq_ready[h % LV_TQ_N] && lv_bpd_upd_ready) begin
        tq_stuck++;
        if (tq_stuck == 600) fail($sformatf("training-queue head stuck at ready entry %0d", h));
    end

    // Direction training against the retired outcomes. Entries without a
    // direction update, dropped copies among them, hand their lost causes on.
    if (lv_bpd_upd_valid && lv_bpd_upd_ready) begin
        bit found;
        found = 0;
        while (trained_q.size() > 0 && !found) begin
            trained_t t;
            t = trained_q.pop_front();
            if (t.cond == 2'b00 || t.dropped) begin
                lost_carry |= t.lost;
                if (t.dropped && t.cond != 2'b00) lost_carry[LOST_DROP] = 1'b1;
            end else begin
                logic [2:0] want;
                found = 1;
                want  = lost_carry | t.lost;
                if (t.pc !== lv_bpd_upd_pc || lv_bpd_upd_cond !== t.cond ||
                    (lv_bpd_upd_taken & t.cond) !== (t.taken & t.cond))
                    fail($sformatf("direction update of %h cond %b taken %b, retired block %h %b %b",
                                   lv_bpd_upd_pc, lv_bpd_upd_cond, lv_bpd_upd_taken, t.pc, t.cond, t.taken));
                if (lv_bpd_upd_lost !== (want != 3'b000))
                    fail($sformatf("direction update of %h lost %b, expected %b (causes %b)",
                                   lv_bpd_upd_pc, lv_bpd_upd_lost, want != 3'b000, want));
                for (int k = 0; k < 3; k++) if (want[k]) cv_lost_set[k]++;
                if (want == 3'b000) cv_lost_clear++;
                lost_carry = 0;
            end
        end
        if (!found) fail($sformatf("direction update of %h matches no trained block", lv_bpd_upd_pc));
        cv_bpd_upd++;
    end

    // Retirements take effect before any flush of the same cycle. A true-path
    // conditional branch with a slot but no entry is lost, and the next block
    // with an entry records that when it ends.
    for (int i = 0; i < ret_count; i++) begin
        rob_t r;
        bit   cond;
        r = rob.pop_front();
        void'(rob_uid.pop_front());
        cond = r.u.cfi == LV_CFI_BR && r.u.slot != 3 && !ret_false[i];
        if (r.u.cfi == LV_CFI_BR && ret_false[i]) cv_ret_false_br++;
        if (r.tq_valid) begin
            int t;
            t = r.tq_idx;
            if (cond) begin
                tq_cond[t][r.u.slot]  = 1'b1;
                tq_taken[t][r.u.slot] = r.taken;
            end
            if (r.blk_end) begin
                if (false_skip && ret_lost == 3'b000) cv_false_kept++;
                tq_ready[t] = 1;
                tq_lost[t]  = ret_lost;
                ret_lost    = 0;
                false_skip  = 0;
            end
        end else if (cond) begin
            ret_lost[LOST_RET] = 1'b1;
            cv_lost_ret++;
        end else if (r.u.cfi == LV_CFI_BR && r.u.slot != 3) begin
            false_skip = 1;
        end
    end
    ret_count = 0;

    // Resolutions, ignored under a back-end redirect
    if (win != WIN_BRED) begin
        for (int k = 0; k < 2; k++) begin
            int pos;
            if (!lv_res_valid[k]) continue;
            pos = -1;
            foreach (rob_uid[i]) if (rob_uid[i] == res_uid[k]) pos = i;
            if (pos < 0) continue;
            rob[pos].resolved  = 1;
            rob[pos].res_cycle = cycle;
            rob[pos].taken     = lv_res_taken[k];
            rob[pos].target    = lv_res_target[64*k +: 64];
            ckpt_busy[rob[pos].ckpt] = 0;
            if ((k == 0 && win == WIN_RES0) || (k == 1 && win == WIN_RES1)) begin
                squash_after(pos);
                while (rob_uid.size() > rob.size()) void'(rob_uid.pop_back());
            end
        end
    end

    // Copy queue. One pair a cycle is copied, from those pushed before this
    // cycle, and a full flush drops every pair still queued.
    if (exp_all) begin
        foreach (copy_q[i]) begin
            if (tq_alloc[copy_q[i]]) begin
                tq_dropped[copy_q[i]] = 1;
                cv_copy_drop++;
            end
        end
        copy_q.delete();
    end else if (copy_q.size() > 0) begin
        void'(copy_q.pop_front());
    end

    // A back-end redirect flags the first direction update loaded after it
    if (win == WIN_BRED) begin
        bit waiting;
        trained_q.push_back('{pc: '0, cond: 2'b00, taken: 2'b00, dropped: 1'b0, lost: 3'(1 << LOST_BRED)});
        waiting = 0;
        for (int i = 0; i < LV_TQ_N; i++) waiting |= tq_alloc[i];
        if (waiting) cv_bred_waiting++;
        rob.delete();
        rob_uid.delete();
        for (int i = 0; i < LV_CKPT_N; i++) ckpt_busy[i] = 0;
        for (int i = 0; i < LV_TQ_N; i++) begin
            tq_alloc[i] = 0;
            tq_ready[i] = 0;
        end
        tq_tail = 0;
        fetched_q.delete();
        taken_q.delete();
        uop_q.delete();
        pd_planned = 0;
        tq_expect_zero = 1;
    end

    // Dispatch of this cycle
    if (!exp_all) begin
        foreach (r2_plan[i]) begin
            rob.push_back(r2_plan[i]);
            rob_uid.push_back(uid_next++);
            if (r2_plan[i].u.first && r2_plan[i].tq_valid) copy_q.push_back(r2_plan[i].tq_idx);
        end
    end
    r2_plan.delete();
endtask

task automatic tables_cycle();
    hist_t h;
    stack_t s;

    // Committed copies first, then the speculative state
    for (int i = 0; i < LV_RET_N; i++) begin
        if (lv_hist_cmt_br[i]) hist_cmt = hist_shift(hist_cmt, 1, {2'b00, lv_hist_cmt_taken[i]});
        if (lv_hist_cmt_taken[i]) hist_cmt = hist_path(hist_cmt, lv_hist_cmt_tgt[64*i +: 64]);
        if (lv_ras_cmt_valid[i])
            ras_cmt = ras_op(ras_cmt, lv_ras_cmt_push[i], lv_ras_cmt_pop[i],
                             lv_ras_cmt_addr[64*i +: 64]);
    end

    if (lv_hist_cmt_restore) begin
        hist_spec = hist_add(hist_cmt);
    end else if (lv_hist_fix_valid) begin
        int id;
        id = token_id(lv_hist_fix_state);
        if (id >= 0) begin
            h = hist_shift(hist_state[id], int'(lv_hist_fix_shift), lv_hist_fix_bits);
            if (lv_hist_fix_path_valid) h = hist_path(h, lv_hist_fix_path_tgt);
            hist_spec = hist_add(h);
        end
    end else if (lv_hist_shift_p2 != 2'd0 || lv_hist_path_valid_p2) begin
        h = hist_shift(hist_state[hist_spec], int'(lv_hist_shift_p2), {1'b0, lv_hist_bits_p2});
        if (lv_hist_path_valid_p2) h = hist_path(h, lv_hist_path_tgt_p2);
        hist_spec = hist_add(h);
    end

    if (ras_late && !lv_ras_cmt_restore && !lv_ras_fix_valid)
        ras_spec = ras_add(ras_op(ras_state[ras_late_id], 1'b1, ras_late_pop, lv_ras_fix_addr));
    ras_late = 0;

    if (lv_ras_cmt_restore) begin
        ras_spec = ras_add(ras_cmt);
    end else if (lv_ras_fix_valid) begin
        int id;
        id = ras_id(lv_ras_fix_ckpt);
        if (id >= 0) ras_spec = ras_add(ras_op(ras_state[id], lv_ras_fix_push, lv_ras_fix_pop,
                                               lv_ras_fix_addr));
        ras_late     = (id >= 0) && lv_ras_fix_push;
        ras_late_id  = id;
        ras_late_pop = lv_ras_fix_pop;
    end else if (lv_ras_push_p2 || lv_ras_pop_p2) begin
        ras_spec = ras_add(ras_op(ras_state[ras_spec], lv_ras_push_p2, lv_ras_pop_p2, lv_ras_addr_p2));
    end

    lv_bpd_hist_p2 <= hist_token(hist_spec);
    lv_bp_path_p0  <= hist_state[hist_spec].path;
    lv_ras_ckpt_p2 <= ras_token(ras_spec);
    lv_ras_top_p2  <= ras_top(ras_state[ras_spec]);
endtask

task automatic decode_cycle();
    pd_planned = 0;
    // Three cycles from f2 to rename, as ib, de and r1 take them
    while (taken_q.size() > 0 && taken_q[0].cycle < cycle - 2) decode_block(taken_q.pop_front());
endtask

// =============================================================================
// Stimulus for the next cycle
// =============================================================================

// Runs of normal traffic alternate with stall phases. A stop of retirement
// fills the training queue, and slow training keeps it full. A stop of rename
// fills the FTQ and is followed by a burst at full width that queues up copies.
task automatic next_phase();
    case (phase)
        PHASE_RUN: begin
            case (below(3))
                0: begin
                    phase      = PHASE_RETIRE;
                    phase_left = span(150, 300);
                end
                1: begin
                    phase      = PHASE_TRAIN;
                    phase_left = span(300, 600);
                end
                default: begin
                    phase      = PHASE_RENAME;
                    phase_left = span(60, 150);
                end
            endcase
        end
        PHASE_RENAME: begin
            phase      = PHASE_BURST;
            phase_left = 100;
        end
        default: begin
            phase      = PHASE_RUN;
            phase_left = span(1000, 3000);
        end
    endcase
endtask

task automatic plan_inputs();
    bit bred;
    bit flush_res;

    // Stall phases
    if (phase_left > 0) phase_left--;
    if (phase_left == 0 || (phase == PHASE_BURST && uop_q.size() == 0)) next_phase();

    // Back-end redirect, always the first thing after reset
    bred = !started || (running && chance(bred_pm));
    started = 1;
    lv_bred_valid  <= bred;
    lv_bred_kind   <= 3'(below(6));
    lv_bred_target <= pool_pick(rand32());

    // Resolutions, older in slot 0
    flush_res = 0;
    begin
        int pick[$];
        int chosen[$];
        foreach (rob[i])
            if (rob[i].ckpt_valid && !rob[i].resolved && rob[i].disp_cycle <= cycle - 2) pick.push_back(i);
        for (int n = 0; n < 2 && pick.size() > 0; n++) begin
            int j;
            if (!chance(resolve_pm)) break;
            j = int'(below(pick.size()));
            chosen.push_back(pick[j]);
            pick.delete(j);
        end
        chosen.sort();
        lv_res_valid      <= '0;
        lv_res_mispredict <= '0;
        lv_res_diverged   <= '0;
        foreach (chosen[k]) begin
            rob_t        r;
            bit          mis;
            bit          div;
            bit          taken;
            logic [63:0] target;
            r   = rob[chosen[k]];
            mis = chance(mispredict_pm);
            div = !mis && r.u.cfi == LV_CFI_BR && chance(diverge_pm);
            taken = (r.u.cfi == LV_CFI_BR) ? (mis ? 1'(rand32()) : r.u.pred_taken) : 1'b1;
            target = taken ? pool_pick(rand32()) : r.u.pc + (r.u.rvc ? 64'd2 : 64'd4);
            if (mis || div) flush_res = 1;
            res_uid[k] = rob_uid[chosen[k]];
            lv_res_valid[k]       <= 1'b1;
            lv_res_ckpt[4*k +: 4] <= 4'(r.ckpt);
            lv_res_tq_idx[6*k +: 6] <= 6'(r.tq_idx);
            lv_res_taken[k]       <= taken;
            lv_res_target[64*k +: 64] <= target;
            lv_res_mispredict[k]  <= mis;
            lv_res_diverged[k]    <= div;
        end
    end

    // Retirement from the oldest
    begin
        int n;
        n = 0;
        lv_ret_valid <= '0;
        lv_ret_false_path <= '0;
        if (phase != PHASE_RETIRE && chance(retire_pm)) begin
            int want;
            want = span(1, LV_RET_N);
            while (n < want && n < rob.size()) begin
                rob_t r;
                r = rob[n];
                if (r.ckpt_valid ? !(r.resolved && r.res_cycle <= cycle) : r.disp_cycle > cycle - 2) break;
                if (r.u.cfi == LV_CFI_BR)
                    ret_false[n] = !r.u.guard && (r.false_br || chance(false_path_pm));
                else
                    ret_false[n] = r.u.cfi == LV_CFI_NONE && chance(false_path_pm);
                lv_ret_valid[n]            <= 1'b1;
                lv_ret_tq_valid[n]         <= r.tq_valid;
                lv_ret_tq_idx[6*n +: 6]    <= 6'(r.tq_idx);
                lv_ret_blk_end[n]          <= r.blk_end;
                lv_ret_pc[64*n +: 64]      <= r.u.pc;
                lv_ret_rvc[n]              <= r.u.rvc;
                lv_ret_cfi[3*n +: 3]       <= r.u.cfi;
                lv_ret_br_slot[2*n +: 2]   <= 2'(r.u.slot);
                lv_ret_taken[n]            <= (r.u.cfi == LV_CFI_NONE) ? 1'b0 : r.taken;
                lv_ret_target[64*n +: 64]  <= r.target;
                lv_ret_false_path[n]       <= ret_false[n];
                lv_ret_role[2*n +: 2]      <= r.u.guard ? LV_ROLE_GUARD : LV_ROLE_NONE;
                n++;
            end
        end
        ret_count = n;
    end

    // Rename, never in a cycle that flushes everything
    lv_r2_valid      <= '0;
    lv_r2_blk_end    <= '0;
    lv_r2_tq_new     <= '0;
    lv_r2_ckpt_valid <= '0;
    if (!bred && !flush_res && phase != PHASE_RENAME && (phase == PHASE_BURST || chance(rename_pm))) begin
        int  want;
        int  n;
        bit  has_ckpt;
        want = (phase == PHASE_BURST) ? LV_DISP_N : span(1, LV_DISP_N);
        n = 0;
        has_ckpt = 0;
        while (n < want && uop_q.size() > 0 && rob.size() + n < ROB_N) begin
            uop_t u;
            rob_t r;
            int   free;
            u = uop_q[0];
            r.ckpt_valid = needs_ckpt(u.cfi);
            free = -1;
            for (int c = 0; c < LV_CKPT_N; c++) if (!ckpt_busy[c] && free < 0) free = c;
            if (r.ckpt_valid && (has_ckpt || free < 0)) break;
            void'(uop_q.pop_front());
            u.guard = guard_pm > 0 && u.cfi == LV_CFI_BR && chance(guard_pm);
            if (u.first) begin
                block_tq_valid = ((tq_tail - tq_head_last + 128) % 128) < LV_TQ_N;
                block_tq_idx   = tq_tail % LV_TQ_N;
                if (block_tq_valid) begin
                    tq_alloc[block_tq_idx]   = 1;
                    tq_ready[block_tq_idx]   = 0;
                    tq_pc[block_tq_idx]      = u.pc - 64'(2 * u.off);
                    tq_cond[block_tq_idx]    = 2'b00;
                    tq_taken[block_tq_idx]   = 2'b00;
                    tq_dropped[block_tq_idx] = 0;
                    tq_lost[block_tq_idx]    = 3'b000;
                    tq_tail = (tq_tail + 1) % 128;
                end else begin
                    cv_tq_none++;
                    if (prev_tq_valid) begin
                        block_false = chance(300);
                        cv_tq_runs++;
                    end
                end
                prev_tq_valid = block_tq_valid;
            end
            r.u          = u;
            r.ckpt       = r.ckpt_valid ? free : 0;
            r.tq_valid   = block_tq_valid;
            r.tq_idx     = block_tq_idx;
            r.saved_tail = tq_tail;
            r.resolved   = 0;
            r.res_cycle  = 0;
            r.taken      = 0;
            r.target     = u.pc + (u.rvc ? 64'd2 : 64'd4);
            r.blk_end    = u.last;
            r.disp_cycle = cycle + 1;
            r.false_br   = !block_tq_valid && block_false;
            if (r.ckpt_valid) begin
                ckpt_busy[free] = 1;
                has_ckpt = 1;
            end
            lv_r2_valid[n]            <= 1'b1;
            lv_r2_ftq_idx[6*n +: 6]   <= 6'(u.idx);
            lv_r2_blk_end[n]          <= u.last;
            lv_r2_tq_new[n]           <= u.first && block_tq_valid;
            lv_r2_tq_idx[6*n +: 6]    <= 6'(block_tq_idx);
            lv_r2_ckpt_valid[n]       <= r.ckpt_valid;
            lv_r2_ckpt[4*n +: 4]      <= 4'(r.ckpt);
            lv_r2_pc[64*n +: 64]      <= u.pc;
            lv_r2_rvc[n]              <= u.rvc;
            lv_r2_cfi[3*n +: 3]       <= u.cfi;
            lv_r2_br_slot[2*n +: 2]   <= 2'(u.slot);
            lv_r2_pred_taken[n]       <= u.pred_taken;
            lv_r2_role[2*n +: 2]      <= u.guard ? LV_ROLE_GUARD : LV_ROLE_NONE;
            r2_plan.push_back(r);
            n++;
        end
    end

    // Aligner takes the oldest fetched block at the earliest in the cycle after its fetch
    lv_al_take_f1 <= 1'b0;
    lv_al_idx_f1  <= 6'(below(LV_FTQ_N));
    if (fetched_q.size() > 0 && fetched_q[0].cycle <= cycle && chance(take_pm)) begin
        lv_al_take_f1 <= 1'b1;
        lv_al_idx_f1  <= 6'(fetched_q[0].idx);
    end

    // Predecode redirect for the block taken in this cycle. A block that will
    // be in p2 when the report arrives gets none, because the aligner's
    // report register rules that out.
    lv_pd_valid_f2 <= 1'b0;
    if (taken_q.size() > 0 && taken_q[$].cycle == cycle && !(p2_live && taken_q[$].seq == p2_seq) &&
        chance(pd_pm)) begin
        block_t      b;
        entry_t      e;
        int          off;
        bit          rvc;
        logic [2:0]  cfi;
        b   = taken_q[$];
        e   = ent[b.idx];
        off = int'(below((e.pred.end_hw > 16) ? 16 : e.pred.end_hw));
        rvc = 1'(rand32());
        cfi = cfi_pick(4'(rand32()));
        if (chance(250)) cfi = LV_CFI_NONE;
        pd_planned = 1;
        pd_seq     = b.seq;
        lv_pd_valid_f2  <= 1'b1;
        lv_pd_idx_f2    <= 6'(b.idx);
        lv_pd_off_f2    <= 4'(off);
        lv_pd_rvc_f2    <= rvc;
        lv_pd_cfi_f2    <= cfi;
        lv_pd_target_f2 <= (cfi == LV_CFI_NONE) ? b.pc + 64'(2 * (off + cfi_len(rvc))) :
                                                  pool_pick(rand32());
    end

    // Table answers for the blocks now in p0 and p1
    begin
        btb_t            b;
        logic [1:0]      flags;
        b = btb_content(lv_bp_pc_p0);
        flags = chance(700) ? lv_l0_taken_p0 : 2'(rand32());
        lv_btb_hit_p1    <= b.hit;
        lv_btb_slot_p1   <= b.slots;
        lv_btb_target_p1 <= {b.target1, b.target0};
        lv_btb_meta_p1   <= 8'(rand32());
        lv_bpd_taken_p1  <= flags;
        lv_bpd_taken_p2  <= lv_bpd_taken_p1 ^ {chance(150), chance(150)};
        lv_pred_noshift_p2 <= (noshift_pm > 0) ? {chance(noshift_pm), chance(noshift_pm)} : 2'b00;
        lv_bpd_meta_p2   <= {8{rand32()}};
        lv_ind_hit_p2    <= chance(500);
        lv_ind_target_p2 <= pool_pick(rand32());
    end

    // Steals stay out of the two cycles after a full flush
    lv_btb_steal_p0   <= full_flush_age >= 2 && chance(steal_pm);
    lv_bpd_steal_p0   <= full_flush_age >= 2 && chance(steal_pm);
    lv_fetch_ready_f0 <= chance(fetch_ready_pm);
    lv_pf_ready       <= chance(pf_ready_pm);
    lv_btb_upd_ready  <= chance((phase == PHASE_TRAIN) ? 100 : upd_ready_pm);
    lv_bpd_upd_ready  <= chance((phase == PHASE_TRAIN) ? 100 : upd_ready_pm);
endtask

// Ports of the back end and the aligner stay quiet while the block is in reset
task automatic quiet_inputs();
    lv_bred_valid     <= release_next;
    lv_bred_kind      <= LV_BRK_FLUSH;
    lv_bred_target    <= pool_pick(rand32());
    lv_res_valid      <= '0;
    lv_ret_valid      <= '0;
    lv_r2_valid       <= '0;
    lv_r2_blk_end     <= '0;
    lv_r2_tq_new      <= '0;
    lv_r2_ckpt_valid  <= '0;
    lv_al_take_f1     <= 1'b0;
    lv_pd_valid_f2    <= 1'b0;
    lv_btb_steal_p0   <= 1'b0;
    lv_bpd_steal_p0   <= 1'b0;
    ret_count = 0;
    r2_plan.delete();
endtask

function automatic int span(input int low, input int high);
    return low + int'(below(high - low + 1));
endfunction

// =============================================================================
// Main
// =============================================================================

task automatic drive_idle();
    lv_bp_path_p0     = '0;
    lv_btb_hit_p1     = 0;
    lv_btb_slot_p1    = '0;
    lv_btb_target_p1  = '0;
    lv_btb_meta_p1    = '0;
    lv_ras_top_p2     = '0;
    lv_ind_hit_p2     = 0;
    lv_ind_target_p2  = '0;
    lv_ras_ckpt_p2    = ras_token(ras_spec);
    lv_btb_upd_ready  = 1;
    lv_btb_steal_p0   = 0;
    lv_bpd_taken_p1   = '0;
    lv_bpd_taken_p2   = '0;
    lv_pred_noshift_p2 = '0;
    lv_bpd_meta_p2    = '0;
    lv_bpd_hist_p2    = hist_token(hist_spec);
    lv_bpd_steal_p0   = 0;
    lv_bpd_upd_ready  = 1;
    lv_fetch_ready_f0 = 1;
    lv_pf_ready       = 1;
    lv_al_take_f1     = 0;
    lv_al_idx_f1      = '0;
    lv_pd_valid_f2    = 0;
    lv_pd_idx_f2      = '0;
    lv_pd_off_f2      = '0;
    lv_pd_rvc_f2      = 0;
    lv_pd_cfi_f2      = '0;
    lv_pd_target_f2   = '0;
    lv_r2_valid       = '0;
    lv_r2_ftq_idx     = '0;
    lv_r2_blk_end     = '0;
    lv_r2_tq_new      = '0;
    lv_r2_tq_idx      = '0;
    lv_r2_ckpt_valid  = '0;
    lv_r2_ckpt        = '0;
    lv_r2_pc          = '0;
    lv_r2_rvc         = '0;
    lv_r2_cfi         = '0;
    lv_r2_br_slot     = '0;
    lv_r2_pred_taken  = '0;
    lv_r2_role        = '0;
    lv_res_valid      = '0;
    lv_res_ckpt       = '0;
    lv_res_tq_idx     = '0;
    lv_res_taken      = '0;
    lv_res_target     = '0;
    lv_res_mispredict = '0;
    lv_res_diverged   = '0;
    lv_ret_valid      = '0;
    lv_ret_tq_valid   = '0;
    lv_ret_tq_idx     = '0;
    lv_ret_blk_end    = '0;
    lv_ret_pc         = '0;
    lv_ret_rvc        = '0;
    lv_ret_cfi        = '0;
    lv_ret_br_slot    = '0;
    lv_ret_taken      = '0;
    lv_ret_target     = '0;
    lv_ret_false_path = '0;
    lv_ret_role       = '0;
    lv_bred_valid     = 0;
    lv_bred_kind      = '0;
    lv_bred_target    = '0;
endtask

// Release the reset after the given number of edges; the first cycle after it
// carries the back-end redirect that starts fetch.
task automatic pulse_end(input int edges);
    repeat (edges - 1) @(posedge clk);
    @(negedge clk);
    release_next = 1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    release_next = 0;
endtask

task automatic need(input string what, input int count);
    if (count == 0) fail($sformatf("cover point not reached: %s", what));
endtask

initial begin
    hist_t empty;

    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_ftq";
    if (!$value$plusargs("mode=%s", mode)) mode = "s1";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    rng_state = mix64(64'(seed) + 64'd7);
    ctl_state = mix64(64'(seed) + 64'd8);
    salt = {rand32(), rand32()};

    steal_pm       = 30;
    fetch_ready_pm = 800;
    pf_ready_pm    = 700;
    take_pm        = 700;
    pd_pm          = 40;
    rename_pm      = 800;
    mispredict_pm  = 60;
    diverge_pm     = 10;
    resolve_pm     = 500;
    retire_pm      = 800;
    bred_pm        = 2;
    upd_ready_pm   = 800;
    false_path_pm  = 30;
    noshift_pm     = 0;
    guard_pm       = 0;
    if (mode == "full") begin
        rename_pm     = 150;
        take_pm       = 900;
        mispredict_pm = 15;
        bred_pm       = 1;
    end
    if (mode == "guard") begin
        pd_pm         = 150;
        mispredict_pm = 200;
        diverge_pm    = 50;
        resolve_pm    = 800;
        noshift_pm    = 300;
        guard_pm      = 300;
    end
    if (mode == "redir") begin
        pd_pm         = 150;
        mispredict_pm = 200;
        diverge_pm    = 50;
        bred_pm       = 10;
        resolve_pm    = 800;
    end

    // Block starts: most anywhere, some in the last 32 bytes of a page
    for (int i = 0; i < POOL; i++) begin
        pool_pc[i] = {rand32(), rand32()} & ~64'd1;
        if (i % 8 == 0) pool_pc[i][11:0] = 12'(4064 + 2 * below(16));
        if (i % 16 == 4) pool_pc[i][11:0] = 12'hffe;
    end

    empty.bits   = 0;
    empty.length = 0;
    empty.path   = 0;
    hist_next = 0;
    hist_spec = hist_add(empty);
    hist_cmt  = empty;
    ras_next  = 0;
    ras_spec  = ras_add(ras_cmt);
    cycle     = 0;
    uid_next  = 0;
    started   = 0;
    tq_expect_zero = 0;
    trained_q.delete();
    reset_model();
    drive_idle();

    release_next = 0;
    #1;
    rst_n = 1'b0;
    pulse_end(3);

    if (mode == "rst") begin
        while (cycle < run_cycles) begin
            repeat (ctl_span(200, 3000)) @(posedge clk);
            #3;
            cv_reset++;
            rst_n = 1'b0;

            // The back end and the aligner share the reset, so their valids drop at once
            lv_bred_valid    = 1'b0;
            lv_res_valid     = '0;
            lv_ret_valid     = '0;
            lv_r2_valid      = '0;
            lv_al_take_f1    = 1'b0;
            lv_pd_valid_f2   = 1'b0;
            pulse_end(ctl_span(1, 4));
        end
    end else begin
        repeat (run_cycles) @(posedge clk);
    end

    $display("override events p1 %0d p2 %0d", evt_seen_p1, evt_seen_p2);
    $display("cover p1_override %0d p2_override %0d predecode %0d res_flush %0d res_both %0d res_slot1 %0d",
             cv_p1_override, cv_p2_override, cv_pd, cv_res_flush, cv_res_both, cv_res_slot1);
    $display("cover bred %0d bred_with_res %0d pd_under_res %0d fix_pd %0d fix_res %0d fix_res_older %0d",
             cv_bred, cv_bred_res, cv_pd_under_res, cv_fix_pd, cv_fix_res, cv_fix_res_older);
    $display("cover full %0d info_p1 %0d info_p2 %0d tq_move %0d bpd_upd %0d steal %0d page_end %0d",
             cv_full, cv_info_p1, cv_info_p2, cv_tq_move, cv_bpd_upd, cv_steal, cv_page_end);
    $display("cover edge_first %0d edge_changed %0d first_changed %0d rest %0d rest_p1 %0d rest_page %0d rest_join %0d",
             cv_edge_first, cv_edge_kept, cv_second_refetch, cv_rest, cv_rest_p1, cv_rest_page, cv_rest_join);
    $display("cover fix_bred %0d slotless %0d resets %0d cycles %0d in_place %0d split %0d past_end %0d kept %0d",
             cv_fix_bred, cv_slotless, cv_reset, cycle, cv_refetch, cv_split, cv_past, cv_keep);
    $display("cover no_tq_entry %0d no_tq_runs %0d false_path_br %0d false_path_unflagged %0d copies_dropped %0d bred_waiting %0d",
             cv_tq_none, cv_tq_runs, cv_ret_false_br, cv_false_kept, cv_copy_drop, cv_bred_waiting);
    $display("cover lost_ret %0d lost_drop %0d lost_bred %0d updates_lost_ret %0d updates_lost_drop %0d updates_lost_bred %0d updates_not_lost %0d",
             cv_lost_ret, cv_lost_drop, cv_bred, cv_lost_set[LOST_RET], cv_lost_set[LOST_DROP],
             cv_lost_set[LOST_BRED], cv_lost_clear);
    $display("cover noshift_p2 %0d noshift_path %0d fix_guard %0d fix_skip %0d pd_skip %0d cmt_guard %0d",
             cv_noshift_p2, cv_noshift_path, cv_fix_guard, cv_fix_skip, cv_pd_skip, cv_cmt_guard);

    need("p1 override", cv_p1_override);
    need("p2 override", cv_p2_override);
    need("p1 override event", int'(evt_seen_p1));
    need("p2 override event", int'(evt_seen_p2));
    need("p2 change of a fetched block", cv_refetch);
    need("fetched block ended not taken at its p1 slot", cv_split);
    need("first block after a full flush changed by p2", cv_second_refetch);
    // Rare enough to be required only of the full-length redirect run
    if (mode == "redir" && run_cycles >= 60000)
        need("second block changed after a redirect to a page's last halfword", cv_edge_kept);
    need("predecode redirect", cv_pd);
    need("flushing resolution", cv_res_flush);
    need("back-end redirect", cv_bred);
    need("repair from an entry checkpoint", cv_fix_pd);
    need("repair from a snapshot", cv_fix_res);
    if (mode != "full") need("repair replaying an older slot", cv_fix_res_older);
    need("block information with a p1 rewrite", cv_info_p1);
    need("rest of a block with a taken straddling slot", cv_rest);
    if (mode == "guard") need("rest of a block cut short by the page", cv_rest_page);
    need("rest taken from the block offered with a p1 rewrite", cv_rest_join);
    need("training-queue head move", cv_tq_move);
    need("direction update", cv_bpd_upd);
    need("retiring branch on a false path", cv_ret_false_br);
    need("lost branch retired without an entry", cv_lost_ret);
    // Too rare for the 20,000-cycle runs at small sizes
    if (run_cycles >= 30000) need("false-path branch retired without an entry, nothing lost", cv_false_kept);
    need("entry read with a dropped copy and a conditional slot", cv_lost_drop);
    need("direction update flagged by a retirement without an entry", cv_lost_set[LOST_RET]);
    need("direction update flagged by a dropped copy", cv_lost_set[LOST_DROP]);
    need("direction update flagged by a back-end redirect", cv_lost_set[LOST_BRED]);
    need("direction update not flagged", cv_lost_clear);
    if (mode == "full") need("FTQ full", cv_full);
    if (mode == "rst") need("reset in mid-traffic", cv_reset);
    if (mode == "guard") begin
        need("guard slot kept out of the p2 shift", cv_noshift_p2);
        need("guard slot kept out of the p2 path update", cv_noshift_path);
        need("resolution repair of a guard", cv_fix_guard);
        need("resolution repair past a guard slot", cv_fix_skip);
        need("predecode repair past a guard slot", cv_pd_skip);
        need("retiring guard kept out of the committed history", cv_cmt_guard);
    end
    if (mode == "redir") begin
        need("two flushing resolutions", cv_res_both);
        need("flushing resolution in slot 1", cv_res_slot1);
        need("back-end redirect with a resolution", cv_bred_res);
        need("predecode under a resolution", cv_pd_under_res);
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first at %s", test_name, errors, first_error);
    $finish;
end

endmodule
