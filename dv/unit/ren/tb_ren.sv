// =============================================================================
// tb_ren.sv : decode and rename unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"

// =============================================================================
// Settings
// =============================================================================

localparam INT_FREE_N  = LV_PREG_INT_N - 32;
localparam FP_FREE_N   = LV_PREG_FP_N - 32;
localparam ROB_MAX     = 512;
localparam STALL_LIMIT = 12;

// Instruction kinds of the generator
localparam K_ADD     = 0;
localparam K_SUB     = 1;
localparam K_XOR     = 2;
localparam K_ADDW    = 3;
localparam K_ADDI    = 4;
localparam K_ANDI    = 5;
localparam K_LUI     = 6;
localparam K_AUIPC   = 7;
localparam K_MUL     = 8;
localparam K_DIV     = 9;
localparam K_LD      = 10;
localparam K_LW      = 11;
localparam K_SD      = 12;
localparam K_BEQ     = 13;
localparam K_BLTU    = 14;
localparam K_JAL     = 15;
localparam K_JALR    = 16;
localparam K_CSRRW   = 17;
localparam K_AMOADD  = 18;
localparam K_FENCE   = 19;
localparam K_FADD    = 20;
localparam K_FMUL    = 21;
localparam K_FSGNJ   = 22;
localparam K_FMADD   = 23;
localparam K_FDIV    = 24;
localparam K_FSQRT   = 25;
localparam K_FLD     = 26;
localparam K_FSD     = 27;
localparam K_FMV_X_D = 28;
localparam K_FMV_D_X = 29;
localparam K_FEQ     = 30;
localparam K_FCVT_LD = 31;
localparam K_FCVT_DL = 32;
localparam K_FP_END  = 33;
localparam K_SLLI    = 33;
localparam K_SRAI    = 34;
localparam K_SLTIU   = 35;
localparam K_ADDIW   = 36;
localparam K_SLLW    = 37;
localparam K_BNE     = 38;
localparam K_BGE     = 39;
localparam K_MULHU   = 40;
localparam K_REMW    = 41;
localparam K_LBU     = 42;
localparam K_SW      = 43;
localparam K_LR_D    = 44;
localparam K_CSRRSI  = 45;
localparam K_FSUB_S  = 46;
localparam K_FCVT_SD = 47;
localparam K_FMIN    = 48;
localparam K_FCLASS  = 49;
localparam K_FMSUB_S = 50;
localparam K_FLW     = 51;
localparam K_FSW     = 52;
localparam K_ECALL   = 53;
localparam K_EBREAK  = 54;
localparam K_MRET    = 55;
localparam K_SRET    = 56;
localparam K_WFI     = 57;
localparam K_SFENCE  = 58;
localparam K_FENCE_I = 59;
localparam K_ILL     = 60;
localparam K_END     = 61;

string       test_name;
bit          trace;
longint      trace_from;
longint      trace_to;
bit          r2_at_transfer;
int          r2_timing_errors;
string       mode;
int unsigned seed;
int          run_cycles;

// Stimulus knobs, per mille
int ready_pm;
int idle_pm;
int ret_pm;
int res_pm;
int mispredict_pm;
int bred_pm;
int fp_pm;
int branch_pm;
int fault_pm;
int blk_end_pm;
int head_pm;
int reset_gap;
int double_flush_pm;

// =============================================================================
// Clock, reset and ports
// =============================================================================

reg clk = 1'b0;
reg rst_n = 1'b0;

always #5 clk = ~clk;

reg                              lv_flush_all;
reg                              lv_flush_be;
reg                              lv_flush_ckpt_valid;
reg  [LV_CKPT_IDX_W-1:0]         lv_flush_ckpt;

reg  [LV_DISP_N-1:0]             lv_ib_valid;
wire                             lv_ib_ready;
reg  [LV_DISP_N*LV_VA_W-1:0]     lv_ib_pc;
reg  [LV_DISP_N*32-1:0]          lv_ib_insn;
reg  [LV_DISP_N-1:0]             lv_ib_rvc;
reg  [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_ib_ftq_idx;
reg  [LV_DISP_N-1:0]             lv_ib_blk_end;
reg  [LV_DISP_N-1:0]             lv_ib_pred_taken;
reg  [LV_DISP_N*LV_VA_W-1:0]     lv_ib_pred_target;
reg  [LV_DISP_N*LV_SLOT_W-1:0]   lv_ib_br_slot;
reg  [LV_DISP_N*LV_FLT_W-1:0]    lv_ib_flt;
reg  [LV_DISP_N*LV_VA_W-1:0]     lv_ib_tval;

reg  [LV_RES_N-1:0]              lv_res_valid;
reg  [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;

reg  [LV_RET_N-1:0]              lv_ret_valid;
reg  [LV_RET_N-1:0]              lv_ret_dst_valid;
reg  [LV_RET_N-1:0]              lv_ret_dst_class;
reg  [LV_RET_N*LV_LREG_W-1:0]    lv_ret_dst_lreg;
reg  [LV_RET_N*LV_PREG_W-1:0]    lv_ret_dst_preg;
reg  [LV_RET_N*LV_PREG_W-1:0]    lv_ret_dst_old;

reg  [LV_TQ_IDX_W:0]             lv_tq_head;
reg                              lv_dis_ready;

// Decode to rename
wire [5:0]   lv_de_valid;
wire         lv_de_ready;
wire [383:0] lv_de_pc;
wire [191:0] lv_de_insn;
wire [5:0]   lv_de_rvc;
wire [35:0]  lv_de_ftq_idx;
wire [5:0]   lv_de_blk_end;
wire [5:0]   lv_de_pred_taken;
wire [383:0] lv_de_pred_target;
wire [11:0]  lv_de_br_slot;
wire [23:0]  lv_de_fu;
wire [35:0]  lv_de_op;
wire [191:0] lv_de_imm;
wire [5:0]   lv_de_use_imm;
wire [5:0]   lv_de_src1_valid;
wire [5:0]   lv_de_src1_class;
wire [29:0]  lv_de_src1_lreg;
wire [5:0]   lv_de_src2_valid;
wire [5:0]   lv_de_src2_class;
wire [29:0]  lv_de_src2_lreg;
wire [5:0]   lv_de_src3_valid;
wire [5:0]   lv_de_src3_class;
wire [29:0]  lv_de_src3_lreg;
wire [5:0]   lv_de_dst_valid;
wire [5:0]   lv_de_dst_class;
wire [29:0]  lv_de_dst_lreg;
wire [17:0]  lv_de_cfi;
wire [5:0]   lv_de_ckpt_valid;
wire [3:0]   lv_de_ckpt;
wire [11:0]  lv_de_flt;
wire [383:0] lv_de_tval;
wire [11:0]  lv_de_role;
wire [23:0]  lv_de_gtag;
wire [5:0]   lv_de_path;

// Report to the FTQ
wire [5:0]   lv_r2_valid;
wire [35:0]  lv_r2_ftq_idx;
wire [5:0]   lv_r2_blk_end;
wire [5:0]   lv_r2_tq_new;
wire [35:0]  lv_r2_tq_idx;
wire [5:0]   lv_r2_ckpt_valid;
wire [23:0]  lv_r2_ckpt;
wire [383:0] lv_r2_pc;
wire [5:0]   lv_r2_rvc;
wire [17:0]  lv_r2_cfi;
wire [11:0]  lv_r2_br_slot;
wire [5:0]   lv_r2_pred_taken;
wire [11:0]  lv_r2_role;

// Dispatch
wire         lv_dis_valid;
wire [5:0]   lv_dis_slot_valid;
wire [383:0] lv_dis_pc;
wire [191:0] lv_dis_insn;
wire [5:0]   lv_dis_rvc;
wire [23:0]  lv_dis_fu;
wire [35:0]  lv_dis_op;
wire [191:0] lv_dis_imm;
wire [5:0]   lv_dis_use_imm;
wire [5:0]   lv_dis_src1_valid;
wire [5:0]   lv_dis_src1_class;
wire [47:0]  lv_dis_src1_preg;
wire [5:0]   lv_dis_src2_valid;
wire [5:0]   lv_dis_src2_class;
wire [47:0]  lv_dis_src2_preg;
wire [5:0]   lv_dis_src3_valid;
wire [5:0]   lv_dis_src3_class;
wire [47:0]  lv_dis_src3_preg;
wire [5:0]   lv_dis_dst_valid;
wire [5:0]   lv_dis_dst_class;
wire [29:0]  lv_dis_dst_lreg;
wire [47:0]  lv_dis_dst_preg;
wire [47:0]  lv_dis_dst_old;
wire [17:0]  lv_dis_cfi;
wire [11:0]  lv_dis_br_slot;
wire [5:0]   lv_dis_pred_taken;
wire [383:0] lv_dis_pred_target;
wire [5:0]   lv_dis_ckpt_valid;
wire [23:0]  lv_dis_ckpt;
wire [5:0]   lv_dis_tq_valid;
wire [35:0]  lv_dis_tq_idx;
wire [5:0]   lv_dis_blk_end;
wire [11:0]  lv_dis_flt;
wire [383:0] lv_dis_tval;
wire [11:0]  lv_dis_role;
wire [23:0]  lv_dis_gtag;
wire [5:0]   lv_dis_path;
wire         lv_evt_stall_preg;

lv_dec u_dec (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_all       (lv_flush_all),
    .lv_flush_be        (lv_flush_be),
    .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
    .lv_flush_ckpt      (lv_flush_ckpt),
    .lv_ib_valid        (lv_ib_valid),
    .lv_ib_ready        (lv_ib_ready),
    .lv_ib_pc           (lv_ib_pc),
    .lv_ib_insn         (lv_ib_insn),
    .lv_ib_rvc          (lv_ib_rvc),
    .lv_ib_ftq_idx      (lv_ib_ftq_idx),
    .lv_ib_blk_end      (lv_ib_blk_end),
    .lv_ib_pred_taken   (lv_ib_pred_taken),
    .lv_ib_pred_target  (lv_ib_pred_target),
    .lv_ib_br_slot      (lv_ib_br_slot),
    .lv_ib_flt          (lv_ib_flt),
    .lv_ib_tval         (lv_ib_tval),
    .lv_res_valid       (lv_res_valid),
    .lv_res_ckpt        (lv_res_ckpt),
    .lv_ctl_body_max    (6'd32),
    .lv_ib_rgn_valid    (6'd0),
    .lv_ib_rgn_entry    (30'd0),
    .lv_ib_rgn_guard    (6'd0),
    .lv_ib_rgn_jumper   (6'd0),
    .lv_pred_rd_entry_ib(5'd0),
    .lv_pred_rd_type_ib (2'd0),
    .lv_pred_rd_back_ib (1'b0),
    .lv_pred_rd_target_ib(64'd0),
    .lv_pred_rd_reconv_ib(64'd0),
    .lv_dis_valid       (lv_dis_valid),
    .lv_dis_ready       (lv_dis_ready),
    .lv_dis_slot_valid  (lv_dis_slot_valid),
    .lv_dis_role        (lv_dis_role),
    .lv_dis_gtag        (lv_dis_gtag),
    .lv_ret_valid       (lv_ret_valid),
    .lv_ret_role        (12'd0),
    .lv_rgn_valid       (),
    .lv_rgn_ready       (1'b1),
    .lv_rgn_gtag        (),
    .lv_rgn_diverged    (),
    .lv_evt_stall_ckpt  (),
    .lv_evt_stall_gtag  (),
    .lv_evt_rgn_open    (),
    .lv_de_valid        (lv_de_valid),
    .lv_de_ready        (lv_de_ready),
    .lv_de_pc           (lv_de_pc),
    .lv_de_insn         (lv_de_insn),
    .lv_de_rvc          (lv_de_rvc),
    .lv_de_ftq_idx      (lv_de_ftq_idx),
    .lv_de_blk_end      (lv_de_blk_end),
    .lv_de_pred_taken   (lv_de_pred_taken),
    .lv_de_pred_target  (lv_de_pred_target),
    .lv_de_br_slot      (lv_de_br_slot),
    .lv_de_fu           (lv_de_fu),
    .lv_de_op           (lv_de_op),
    .lv_de_imm          (lv_de_imm),
    .lv_de_use_imm      (lv_de_use_imm),
    .lv_de_src1_valid   (lv_de_src1_valid),
    .lv_de_src1_class   (lv_de_src1_class),
    .lv_de_src1_lreg    (lv_de_src1_lreg),
    .lv_de_src2_valid   (lv_de_src2_valid),
    .lv_de_src2_class   (lv_de_src2_class),
    .lv_de_src2_lreg    (lv_de_src2_lreg),
    .lv_de_src3_valid   (lv_de_src3_valid),
    .lv_de_src3_class   (lv_de_src3_class),
    .lv_de_src3_lreg    (lv_de_src3_lreg),
    .lv_de_dst_valid    (lv_de_dst_valid),
    .lv_de_dst_class    (lv_de_dst_class),
    .lv_de_dst_lreg     (lv_de_dst_lreg),
    .lv_de_cfi          (lv_de_cfi),
    .lv_de_ckpt_valid   (lv_de_ckpt_valid),
    .lv_de_ckpt         (lv_de_ckpt),
    .lv_de_flt          (lv_de_flt),
    .lv_de_tval         (lv_de_tval),
    .lv_de_role         (lv_de_role),
    .lv_de_gtag         (lv_de_gtag),
    .lv_de_path         (lv_de_path)
);

lv_ren u_ren (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_all       (lv_flush_all),
    .lv_flush_be        (lv_flush_be),
    .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
    .lv_flush_ckpt      (lv_flush_ckpt),
    .lv_de_valid        (lv_de_valid),
    .lv_de_ready        (lv_de_ready),
    .lv_de_pc           (lv_de_pc),
    .lv_de_insn         (lv_de_insn),
    .lv_de_rvc          (lv_de_rvc),
    .lv_de_ftq_idx      (lv_de_ftq_idx),
    .lv_de_blk_end      (lv_de_blk_end),
    .lv_de_pred_taken   (lv_de_pred_taken),
    .lv_de_pred_target  (lv_de_pred_target),
    .lv_de_br_slot      (lv_de_br_slot),
    .lv_de_fu           (lv_de_fu),
    .lv_de_op           (lv_de_op),
    .lv_de_imm          (lv_de_imm),
    .lv_de_use_imm      (lv_de_use_imm),
    .lv_de_src1_valid   (lv_de_src1_valid),
    .lv_de_src1_class   (lv_de_src1_class),
    .lv_de_src1_lreg    (lv_de_src1_lreg),
    .lv_de_src2_valid   (lv_de_src2_valid),
    .lv_de_src2_class   (lv_de_src2_class),
    .lv_de_src2_lreg    (lv_de_src2_lreg),
    .lv_de_src3_valid   (lv_de_src3_valid),
    .lv_de_src3_class   (lv_de_src3_class),
    .lv_de_src3_lreg    (lv_de_src3_lreg),
    .lv_de_dst_valid    (lv_de_dst_valid),
    .lv_de_dst_class    (lv_de_dst_class),
    .lv_de_dst_lreg     (lv_de_dst_lreg),
    .lv_de_cfi          (lv_de_cfi),
    .lv_de_ckpt_valid   (lv_de_ckpt_valid),
    .lv_de_ckpt         (lv_de_ckpt),
    .lv_de_flt          (lv_de_flt),
    .lv_de_tval         (lv_de_tval),
    .lv_de_role         (lv_de_role),
    .lv_de_gtag         (lv_de_gtag),
    .lv_de_path         (lv_de_path),
    .lv_r2_valid        (lv_r2_valid),
    .lv_r2_ftq_idx      (lv_r2_ftq_idx),
    .lv_r2_blk_end      (lv_r2_blk_end),
    .lv_r2_tq_new       (lv_r2_tq_new),
    .lv_r2_tq_idx       (lv_r2_tq_idx),
    .lv_r2_ckpt_valid   (lv_r2_ckpt_valid),
    .lv_r2_ckpt         (lv_r2_ckpt),
    .lv_r2_pc           (lv_r2_pc),
    .lv_r2_rvc          (lv_r2_rvc),
    .lv_r2_cfi          (lv_r2_cfi),
    .lv_r2_br_slot      (lv_r2_br_slot),
    .lv_r2_pred_taken   (lv_r2_pred_taken),
    .lv_r2_role         (lv_r2_role),
    .lv_tq_head         (lv_tq_head),
    .lv_ret_valid       (lv_ret_valid),
    .lv_ret_dst_valid   (lv_ret_dst_valid),
    .lv_ret_dst_class   (lv_ret_dst_class),
    .lv_ret_dst_lreg    (lv_ret_dst_lreg),
    .lv_ret_dst_preg    (lv_ret_dst_preg),
    .lv_ret_dst_old     (lv_ret_dst_old),
    .lv_evt_stall_preg  (lv_evt_stall_preg),
    .lv_dis_valid       (lv_dis_valid),
    .lv_dis_ready       (lv_dis_ready),
    .lv_dis_slot_valid  (lv_dis_slot_valid),
    .lv_dis_pc          (lv_dis_pc),
    .lv_dis_insn        (lv_dis_insn),
    .lv_dis_rvc         (lv_dis_rvc),
    .lv_dis_fu          (lv_dis_fu),
    .lv_dis_op          (lv_dis_op),
    .lv_dis_imm         (lv_dis_imm),
    .lv_dis_use_imm     (lv_dis_use_imm),
    .lv_dis_src1_valid  (lv_dis_src1_valid),
    .lv_dis_src1_class  (lv_dis_src1_class),
    .lv_dis_src1_preg   (lv_dis_src1_preg),
    .lv_dis_src2_valid  (lv_dis_src2_valid),
    .lv_dis_src2_class  (lv_dis_src2_class),
    .lv_dis_src2_preg   (lv_dis_src2_preg),
    .lv_dis_src3_valid  (lv_dis_src3_valid),
    .lv_dis_src3_class  (lv_dis_src3_class),
    .lv_dis_src3_preg   (lv_dis_src3_preg),
    .lv_dis_dst_valid   (lv_dis_dst_valid),
    .lv_dis_dst_class   (lv_dis_dst_class),
    .lv_dis_dst_lreg    (lv_dis_dst_lreg),
    .lv_dis_dst_preg    (lv_dis_dst_preg),
    .lv_dis_dst_old     (lv_dis_dst_old),
    .lv_dis_cfi         (lv_dis_cfi),
    .lv_dis_br_slot     (lv_dis_br_slot),
    .lv_dis_pred_taken  (lv_dis_pred_taken),
    .lv_dis_pred_target (lv_dis_pred_target),
    .lv_dis_ckpt_valid  (lv_dis_ckpt_valid),
    .lv_dis_ckpt        (lv_dis_ckpt),
    .lv_dis_tq_valid    (lv_dis_tq_valid),
    .lv_dis_tq_idx      (lv_dis_tq_idx),
    .lv_dis_blk_end     (lv_dis_blk_end),
    .lv_dis_flt         (lv_dis_flt),
    .lv_dis_tval        (lv_dis_tval),
    .lv_dis_role        (lv_dis_role),
    .lv_dis_gtag        (lv_dis_gtag),
    .lv_dis_path        (lv_dis_path)
);

// =============================================================================
// Stimulus items and model state
// =============================================================================

typedef struct {
    longint unsigned pc;
    int unsigned     insn;
    bit              rvc;
    int              ftq;
    bit              blk_end;
    bit              pred_taken;
    longint unsigned pred_target;
    int              br_slot;
    int              flt;
    longint unsigned tval;
    int              group;
    bit              left_de;
    int              de_ckpt;
    // Expected decode, from the instruction set
    int              kind;
    int              fu;
    int              op;
    int              cfi;
    bit              ckpt;
    bit              dst;
    bit              dst_cls;
    int              dst_lreg;
    bit              src_use[3];
    bit              src_cls[3];
    int              src_lreg[3];
    int              imm;
    bit              use_imm;
    bit              ill;
} item_t;

typedef struct {
    item_t it;
    bit              dst;
    bit              dst_cls;
    int              dst_lreg;
    int              preg;
    int              old;
    bit              ckpt;
    int              ckpt_idx;
    bit              resolved;
    longint          res_cycle;
    int              tq_tail_after;
    longint          head_after[2];
    bit              tq_valid;
    int              tq_idx;
    bit              flushed_younger;
} rob_t;

typedef struct {
    longint unsigned pc;
    int              ftq;
    bit              blk_end;
    bit              tq_new;
    int              tq_idx;
    bit              ckpt_valid;
    int              ckpt;
    bit              rvc;
    int              cfi;
    int              br_slot;
    bit              pred_taken;
    int              head;
} report_t;

// A group between decode and dispatch, with the registers it takes
typedef struct {
    longint group;
    longint r1_cycle;
    int     need[2];
} stage_t;

report_t reports[$];
stage_t  ren_wait[$];
stage_t  ren_out[$];
longint  stall_exp_n;
longint  stall_seen_n;
item_t stream[$];
item_t pend[$];
rob_t  rob[$];

// Speculative and retirement maps, free sets, checkpoint pool
int  rat      [2][32];
int  ret_rat  [2][32];
int  writer   [2][32];
bit  int_free [LV_PREG_INT_N];
bit  fp_free  [LV_PREG_FP_N];
int  free_n   [2];
bit  held     [LV_CKPT_N];
int  held_n;

// Free lists in their documented order: pointers count up without wrapping
int     list_n    [2];
int     list      [2][LV_PREG_INT_N];
longint list_head [2];
longint list_tail [2];
longint list_cmt  [2];

// Training queue
int  tq_tail;
int  tq_head;
int  tq_release;
bit  blk_start;
bit  blk_tq_valid;
int  blk_tq_idx;

// Stream state
longint unsigned next_pc;
int              stream_ftq;
int              group_id;
int              offered_n;

// Cycle bookkeeping
longint cycle;
longint last_reset_cycle;
longint next_reset;
longint last_flush_cycle;
bit     dis_prev_wait;
int     stall_count;
int     errors;
longint dispatched;

// Saved dispatch group for the hold check
logic [5:0]   hold_slot_valid;
logic [383:0] hold_pc;
logic [47:0]  hold_dst_preg;
logic [47:0]  hold_src1_preg;
logic [23:0]  hold_ckpt;

// Cover counters
int cov_int_short;
int cov_fp_short;
int cov_ckpt_short;
int cov_tq_full;
int cov_tq_new;
int cov_tq_edge;
int cov_same_group_dep;
int cov_prev_group_dep;
int cov_res_two;
int cov_res_two_flush;
int cov_res_flush;
int cov_bred;
int cov_bred_ret;
int cov_bred_res;
int cov_ret_six;
int cov_backpressure;
int cov_reset;
int cov_reset_first;
int cov_jalr_dst_flush;
int cov_fp_dep;
int cov_six_wide;
int cov_same_group_waw;
int cov_ret_same_lreg;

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

function automatic bit is_link(input int r);
    return r == 1 || r == 5;
endfunction

function automatic int count_free(input bit cls);
    int n = 0;
    if (cls) begin
        for (int i = 0; i < LV_PREG_FP_N; i++) n += fp_free[i];
    end else begin
        for (int i = 0; i < LV_PREG_INT_N; i++) n += int_free[i];
    end
    return n;
endfunction

// =============================================================================
// Instruction encoding
// =============================================================================

function automatic int unsigned enc_r(input int f7, input int rs2, input int rs1, input int f3,
                                      input int rd, input int opc);
    return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
endfunction

function automatic int unsigned enc_i(input int imm, input int rs1, input int f3, input int rd,
                                      input int opc);
    return ((imm & 12'hfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
endfunction

function automatic int unsigned enc_s(input int imm, input int rs2, input int rs1, input int f3,
                                      input int opc);
    return (((imm >> 5) & 7'h7f) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
        ((imm & 5'h1f) << 7) | opc;
endfunction

function automatic int unsigned enc_b(input int imm, input int rs2, input int rs1, input int f3);
    return (((imm >> 12) & 1) << 31) | (((imm >> 5) & 6'h3f) << 25) | (rs2 << 20) |
        (rs1 << 15) | (f3 << 12) | (((imm >> 1) & 4'hf) << 8) | (((imm >> 11) & 1) << 7) |
        7'h63;
endfunction

function automatic int unsigned enc_j(input int imm, input int rd);
    return (((imm >> 20) & 1) << 31) | (((imm >> 1) & 10'h3ff) << 21) |
        (((imm >> 11) & 1) << 20) | (((imm >> 12) & 8'hff) << 12) | (rd << 7) | 7'h6f;
endfunction

function automatic int unsigned enc_r4(input int rs3, input int fmt, input int rs2, input int rs1,
                                       input int rm, input int rd, input int opc);
    return (rs3 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | opc;
endfunction

// Register choice leans on a few registers so that dependencies are frequent
function automatic int pick_reg();
    if (chance(600)) return urand(8);
    return urand(32);
endfunction

function automatic int pick_kind(input bit fp_heavy);
    int r;
    if (chance(branch_pm)) begin
        r = urand(10);
        if (r < 4) return K_BEQ;
        if (r < 6) return K_BLTU;
        if (r < 8) return K_JALR;
        return K_JAL;
    end
    if (chance(fp_heavy ? 800 : fp_pm)) return K_FADD + urand(K_FP_END - K_FADD);
    r = urand(100);
    if (r < 25) return K_SLLI + urand(K_END - K_SLLI);
    if (r < 2) return K_CSRRW;
    if (r < 4) return K_AMOADD;
    if (r < 6) return K_FENCE;
    return urand(K_SD + 1);
endfunction

// Fill in encoding and expected decode for one kind
task automatic make_item(input int kind, inout item_t it);
    int rd;
    int rs1;
    int rs2;
    int rs3;
    int imm;
    rd  = pick_reg();
    rs1 = pick_reg();
    rs2 = pick_reg();
    rs3 = pick_reg();
    imm = urand(4096) - 2048;
    it.kind = kind;
    it.cfi = LV_CFI_NONE;
    it.ckpt = 1'b0;
    it.dst = 1'b0;
    it.dst_cls = LV_RC_INT;
    it.dst_lreg = rd;
    it.imm = 0;
    it.use_imm = 1'b0;
    it.ill = 1'b0;
    for (int s = 0; s < 3; s++) begin
        it.src_use[s]  = 1'b0;
        it.src_cls[s]  = LV_RC_INT;
        it.src_lreg[s] = 0;
    end
    it.src_lreg[0] = rs1;
    it.src_lreg[1] = rs2;
    it.src_lreg[2] = rs3;

    case (kind)
        K_ADD, K_SUB, K_XOR, K_ADDW, K_MUL, K_DIV: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.dst = 1'b1;
            case (kind)
                K_ADD:  begin it.insn = enc_r(0, rs2, rs1, 0, rd, 7'h33); it.fu = LV_FU_ALU; it.op = LV_OP_ADD; end
                K_SUB:  begin it.insn = enc_r(32, rs2, rs1, 0, rd, 7'h33); it.fu = LV_FU_ALU; it.op = LV_OP_SUB; end
                K_XOR:  begin it.insn = enc_r(0, rs2, rs1, 4, rd, 7'h33); it.fu = LV_FU_ALU; it.op = LV_OP_XOR; end
                K_ADDW: begin it.insn = enc_r(0, rs2, rs1, 0, rd, 7'h3b); it.fu = LV_FU_ALU; it.op = LV_OP_ADDW; end
                K_MUL:  begin it.insn = enc_r(1, rs2, rs1, 0, rd, 7'h33); it.fu = LV_FU_MUL; it.op = LV_OP_MUL; end
                default: begin it.insn = enc_r(1, rs2, rs1, 4, rd, 7'h33); it.fu = LV_FU_DIV; it.op = LV_OP_DIV; end
            endcase
        end
        K_ADDI, K_ANDI: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_ALU;
            it.op = (kind == K_ADDI) ? LV_OP_ADD : LV_OP_AND;
            it.insn = enc_i(imm, rs1, (kind == K_ADDI) ? 0 : 7, rd, 7'h13);
            it.imm = imm;
            it.use_imm = 1'b1;
        end
        K_LUI, K_AUIPC: begin
            it.dst = 1'b1;
            it.fu = LV_FU_ALU;
            it.op = (kind == K_LUI) ? LV_OP_LUI : LV_OP_AUIPC;
            it.imm = int'($urandom) & 32'hfffff000;
            it.insn = it.imm | (rd << 7) | ((kind == K_LUI) ? 7'h37 : 7'h17);
            it.use_imm = 1'b1;
        end
        K_LD, K_LW: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_LD;
            it.op = (kind == K_LD) ? LV_OP_LD : LV_OP_LW;
            it.insn = enc_i(imm, rs1, (kind == K_LD) ? 3 : 2, rd, 7'h03);
            it.imm = imm;
            it.use_imm = 1'b1;
        end
        K_SD: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.fu = LV_FU_ST;
            it.op = LV_OP_SD;
            it.insn = enc_s(imm, rs2, rs1, 3, 7'h23);
            it.imm = imm;
        end
        K_BEQ, K_BLTU: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.fu = LV_FU_BRU;
            it.op = (kind == K_BEQ) ? LV_OP_BEQ : LV_OP_BLTU;
            it.cfi = LV_CFI_BR;
            it.ckpt = 1'b1;
            it.imm = (urand(4096) - 2048) * 2;
            it.insn = enc_b(it.imm, rs2, rs1, (kind == K_BEQ) ? 0 : 6);
        end
        K_JAL: begin
            if (chance(400)) rd = chance(500) ? 1 : 5;
            it.dst_lreg = rd;
            it.dst = 1'b1;
            it.fu = LV_FU_BRU;
            it.op = LV_OP_JAL;
            it.cfi = is_link(rd) ? LV_CFI_CALL : LV_CFI_JAL;
            it.imm = (urand(1 << 20) - (1 << 19)) * 2;
            it.insn = enc_j(it.imm, rd);
            it.use_imm = 1'b1;
        end
        K_JALR: begin
            case (urand(4))
                0: rd = 0;
                1: rd = chance(500) ? 1 : 5;
                default: ;
            endcase
            if (chance(300)) rs1 = chance(500) ? 1 : 5;
            it.dst_lreg = rd;
            it.src_lreg[0] = rs1;
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_BRU;
            it.op = LV_OP_JALR;
            it.ckpt = 1'b1;
            if (is_link(rd) && is_link(rs1) && rd != rs1) it.cfi = LV_CFI_SWAP;
            else if (is_link(rd)) it.cfi = LV_CFI_ICALL;
            else if (is_link(rs1)) it.cfi = LV_CFI_RET;
            else it.cfi = LV_CFI_JALR;
            it.insn = enc_i(imm, rs1, 0, rd, 7'h67);
            it.imm = imm;
            it.use_imm = 1'b1;
        end
        K_CSRRW: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_CSR;
            it.op = LV_OP_CSRRW;
            it.insn = enc_i(12'h340, rs1, 1, rd, 7'h73);
            it.imm = (rs1 << 12) | 12'h340;
        end
        K_AMOADD: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_AMO;
            it.op = LV_OP_AMO_D | LV_OP_AMOADD;
            it.insn = enc_r(0, rs2, rs1, 3, rd, 7'h2f);
        end
        K_FENCE: begin
            it.fu = LV_FU_SYS;
            it.op = LV_OP_FENCE;
            it.insn = 32'h0ff0000f;
        end
        K_FADD, K_FMUL, K_FSGNJ, K_FDIV: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.src_cls[1] = LV_RC_FP;
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            case (kind)
                K_FADD:  begin it.insn = enc_r(7'h01, rs2, rs1, 7, rd, 7'h53); it.fu = LV_FU_FPU; it.op = LV_OP_FADD; end
                K_FMUL:  begin it.insn = enc_r(7'h09, rs2, rs1, 0, rd, 7'h53); it.fu = LV_FU_FPU; it.op = LV_OP_FMUL; end
                K_FSGNJ: begin it.insn = enc_r(7'h11, rs2, rs1, 0, rd, 7'h53); it.fu = LV_FU_FPU; it.op = LV_OP_FSGNJ; end
                default: begin it.insn = enc_r(7'h0d, rs2, rs1, 7, rd, 7'h53); it.fu = LV_FU_FDIV; it.op = LV_OP_FDIV; end
            endcase
        end
        K_FMADD: begin
            for (int s = 0; s < 3; s++) begin
                it.src_use[s] = 1'b1;
                it.src_cls[s] = LV_RC_FP;
            end
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_FMA;
            it.op = LV_OP_FMADD;
            it.insn = enc_r4(rs3, 1, rs2, rs1, 7, rd, 7'h43);
        end
        K_FSQRT: begin
            it.src_use[0] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_FDIV;
            it.op = LV_OP_FSQRT;
            it.insn = enc_r(7'h2d, 0, rs1, 7, rd, 7'h53);
        end
        K_FLD: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_LD;
            it.op = LV_OP_FLD;
            it.insn = enc_i(imm, rs1, 3, rd, 7'h07);
            it.imm = imm;
            it.use_imm = 1'b1;
        end
        K_FSD: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.src_cls[1] = LV_RC_FP;
            it.fu = LV_FU_ST;
            it.op = LV_OP_FSD;
            it.insn = enc_s(imm, rs2, rs1, 3, 7'h27);
            it.imm = imm;
        end
        K_FMV_X_D, K_FCVT_LD: begin
            it.src_use[0] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.dst = 1'b1;
            it.fu = LV_FU_FPU;
            if (kind == K_FMV_X_D) begin
                it.op = LV_OP_FMV_X_F;
                it.insn = enc_r(7'h71, 0, rs1, 0, rd, 7'h53);
            end else begin
                it.op = LV_OP_FCVT_I_F;
                it.insn = enc_r(7'h61, 2, rs1, 1, rd, 7'h53);
            end
        end
        K_FMV_D_X, K_FCVT_DL: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_FPU;
            if (kind == K_FMV_D_X) begin
                it.op = LV_OP_FMV_F_X;
                it.insn = enc_r(7'h79, 0, rs1, 0, rd, 7'h53);
            end else begin
                it.op = LV_OP_FCVT_F_I;
                it.insn = enc_r(7'h69, 2, rs1, 7, rd, 7'h53);
            end
        end
        K_FEQ: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.src_cls[1] = LV_RC_FP;
            it.dst = 1'b1;
            it.fu = LV_FU_FPU;
            it.op = LV_OP_FEQ;
            it.insn = enc_r(7'h51, rs2, rs1, 2, rd, 7'h53);
        end

        // Immediate shifts carry the shift amount alone
        K_SLLI, K_SRAI: begin
            int shamt;
            shamt = urand(64);
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_ALU;
            it.op = (kind == K_SLLI) ? LV_OP_SLL : LV_OP_SRA;
            it.imm = shamt;
            it.use_imm = 1'b1;
            it.insn = enc_i(((kind == K_SRAI) ? 12'h400 : 0) | shamt, rs1, (kind == K_SLLI) ? 1 : 5, rd, 7'h13);
        end
        K_SLTIU, K_ADDIW: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_ALU;
            it.op = (kind == K_SLTIU) ? LV_OP_SLTU : LV_OP_ADDW;
            it.imm = imm;
            it.use_imm = 1'b1;
            it.insn = enc_i(imm, rs1, (kind == K_SLTIU) ? 3 : 0, rd, (kind == K_SLTIU) ? 7'h13 : 7'h1b);
        end
        K_SLLW, K_MULHU, K_REMW: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.dst = 1'b1;
            case (kind)
                K_SLLW:  begin it.insn = enc_r(0, rs2, rs1, 1, rd, 7'h3b); it.fu = LV_FU_ALU; it.op = LV_OP_SLLW; end
                K_MULHU: begin it.insn = enc_r(1, rs2, rs1, 3, rd, 7'h33); it.fu = LV_FU_MUL; it.op = LV_OP_MULHU; end
                default: begin it.insn = enc_r(1, rs2, rs1, 6, rd, 7'h3b); it.fu = LV_FU_DIV; it.op = LV_OP_REMW; end
            endcase
        end
        K_BNE, K_BGE: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.fu = LV_FU_BRU;
            it.op = (kind == K_BNE) ? LV_OP_BNE : LV_OP_BGE;
            it.cfi = LV_CFI_BR;
            it.ckpt = 1'b1;
            it.imm = (urand(4096) - 2048) * 2;
            it.insn = enc_b(it.imm, rs2, rs1, (kind == K_BNE) ? 1 : 5);
        end
        K_LBU, K_FLW: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.dst_cls = (kind == K_FLW) ? LV_RC_FP : LV_RC_INT;
            it.fu = LV_FU_LD;
            it.op = (kind == K_LBU) ? LV_OP_LBU : LV_OP_FLW;
            it.imm = imm;
            it.use_imm = 1'b1;
            it.insn = (kind == K_LBU) ? enc_i(imm, rs1, 4, rd, 7'h03) : enc_i(imm, rs1, 2, rd, 7'h07);
        end
        K_SW, K_FSW: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.src_cls[1] = (kind == K_FSW) ? LV_RC_FP : LV_RC_INT;
            it.fu = LV_FU_ST;
            it.op = (kind == K_SW) ? LV_OP_SW : LV_OP_FSW;
            it.imm = imm;
            it.insn = enc_s(imm, rs2, rs1, 2, (kind == K_SW) ? 7'h23 : 7'h27);
        end
        K_LR_D: begin
            it.src_use[0] = 1'b1;
            it.dst = 1'b1;
            it.fu = LV_FU_AMO;
            it.op = LV_OP_AMO_D | LV_OP_LR;
            it.insn = enc_r(7'h08, 0, rs1, 3, rd, 7'h2f);
        end
        K_CSRRSI: begin
            it.dst = 1'b1;
            it.fu = LV_FU_CSR;
            it.op = LV_OP_CSRRSI;
            it.imm = (rs1 << 12) | 12'h300;
            it.use_imm = 1'b1;
            it.insn = enc_i(12'h300, rs1, 6, rd, 7'h73);
        end
        K_FSUB_S, K_FMIN: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.src_cls[1] = LV_RC_FP;
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_FPU;
            it.op = (kind == K_FSUB_S) ? LV_OP_FSUB : LV_OP_FMIN;
            it.insn = (kind == K_FSUB_S) ? enc_r(7'h04, rs2, rs1, 7, rd, 7'h53) : enc_r(7'h15, rs2, rs1, 0, rd, 7'h53);
        end
        K_FCVT_SD, K_FCLASS: begin
            it.src_use[0] = 1'b1;
            it.src_cls[0] = LV_RC_FP;
            it.dst = 1'b1;
            it.dst_cls = (kind == K_FCVT_SD) ? LV_RC_FP : LV_RC_INT;
            it.fu = LV_FU_FPU;
            it.op = (kind == K_FCVT_SD) ? LV_OP_FCVT_F_F : LV_OP_FCLASS;
            it.insn = (kind == K_FCVT_SD) ? enc_r(7'h20, 1, rs1, 7, rd, 7'h53) : enc_r(7'h71, 0, rs1, 1, rd, 7'h53);
        end
        K_FMSUB_S: begin
            for (int s = 0; s < 3; s++) begin
                it.src_use[s] = 1'b1;
                it.src_cls[s] = LV_RC_FP;
            end
            it.dst = 1'b1;
            it.dst_cls = LV_RC_FP;
            it.fu = LV_FU_FMA;
            it.op = LV_OP_FMSUB;
            it.insn = enc_r4(rs3, 0, rs2, rs1, 7, rd, 7'h47);
        end
        K_ECALL, K_EBREAK, K_MRET, K_SRET, K_WFI, K_FENCE_I: begin
            it.fu = LV_FU_SYS;
            case (kind)
                K_ECALL:  begin it.op = LV_OP_ECALL;   it.insn = 32'h00000073; end
                K_EBREAK: begin it.op = LV_OP_EBREAK;  it.insn = 32'h00100073; end
                K_MRET:   begin it.op = LV_OP_MRET;    it.insn = 32'h30200073; end
                K_SRET:   begin it.op = LV_OP_SRET;    it.insn = 32'h10200073; end
                K_WFI:    begin it.op = LV_OP_WFI;     it.insn = 32'h10500073; end
                default:  begin it.op = LV_OP_FENCE_I; it.insn = 32'h0000100f; end
            endcase
        end
        // Words that decode as illegal although their opcode exists
        K_ILL: begin
            it.ill = 1'b1;
            it.fu = LV_FU_EXC;
            it.op = 0;
            case (urand(4))
                0: it.insn = enc_r(7'h03, rs2, rs1, 7, rd, 7'h53);
                1: it.insn = enc_r(7'h01, rs2, rs1, 5, rd, 7'h53);
                2: it.insn = $urandom & 32'hffff_fffc;
                default: it.insn = enc_i(imm, rs1, 4, rd, 7'h73);
            endcase
        end
        default: begin
            it.src_use[0] = 1'b1;
            it.src_use[1] = 1'b1;
            it.fu = LV_FU_SYS;
            it.op = LV_OP_SFENCE_VMA;
            it.insn = enc_r(7'h09, rs2, rs1, 0, 0, 7'h73);
        end
    endcase

    // Integer x0 is never a destination
    if (it.dst && it.dst_cls == LV_RC_INT && it.dst_lreg == 0) it.dst = 1'b0;
endtask

// Next instruction of the fetch stream
task automatic gen_item(input bit fp_heavy, output item_t it);
    make_item(pick_kind(fp_heavy), it);
    it.pc = next_pc;
    it.rvc = chance(250);
    it.ftq = stream_ftq;
    it.flt = LV_FLT_NONE;
    it.tval = 0;
    if (chance(fault_pm)) begin
        it.flt = chance(500) ? LV_FLT_IAF : LV_FLT_IPF;
        it.tval = it.pc;
        it.insn = $urandom;
        it.ckpt = 1'b0;
        it.dst = 1'b0;
        it.cfi = LV_CFI_NONE;
        it.ill = 1'b0;
    end
    it.pred_taken = 1'b0;
    it.pred_target = 0;
    it.br_slot = LV_SLOT_NONE;
    if (it.flt == LV_FLT_NONE && it.cfi != LV_CFI_NONE) begin
        it.br_slot = urand(2);
        it.pred_taken = (it.cfi != LV_CFI_BR) || chance(500);
        if (it.pred_taken) it.pred_target = {$urandom, $urandom} & 64'h0000_00ff_ffff_fffe;
    end
    it.blk_end = it.pred_taken || chance(blk_end_pm);
    next_pc = it.pred_taken ? it.pred_target : next_pc + (it.rvc ? 2 : 4);
    if (it.blk_end) stream_ftq = (stream_ftq + 1) % LV_FTQ_N;
endtask

// =============================================================================
// Model
// =============================================================================

// Every checkpoint free and the target queue empty
task automatic empty_ckpt_tq();
    for (int k = 0; k < LV_CKPT_N; k++) held[k] = 1'b0;
    held_n = 0;
    tq_tail = 0;
    tq_head = 0;
    tq_release = 0;
endtask

task automatic model_reset();
    for (int c = 0; c < 2; c++) begin
        for (int l = 0; l < 32; l++) begin
            rat[c][l] = l;
            ret_rat[c][l] = l;
            writer[c][l] = -1;
        end
    end
    for (int p = 0; p < LV_PREG_INT_N; p++) int_free[p] = (p >= 32);
    for (int p = 0; p < LV_PREG_FP_N; p++) fp_free[p] = (p >= 32);
    free_n[0] = INT_FREE_N;
    free_n[1] = FP_FREE_N;
    list_n[0] = INT_FREE_N;
    list_n[1] = FP_FREE_N;
    for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < list_n[c]; i++) list[c][i] = 32 + i;
        list_head[c] = 0;
        list_cmt[c] = 0;
        list_tail[c] = list_n[c];
    end
    empty_ckpt_tq();
    blk_start = 1'b1;
    rob.delete();
    pend.delete();
    ren_wait.delete();
    ren_out.delete();
    stream.delete();
    reports.delete();
    offered_n = 0;
endtask

task automatic set_free(input bit cls, input int preg, input bit value);
    if (cls) begin
        if (fp_free[preg] == value) fail($sformatf("model: FP p%0d free state already %0d", preg, value));
        fp_free[preg] = value;
    end else begin
        if (int_free[preg] == value) fail($sformatf("model: int p%0d free state already %0d", preg, value));
        int_free[preg] = value;
    end
    free_n[cls] += value ? 1 : -1;
endtask

// Every physical register is free, mapped, or the old mapping of an in-flight micro-op
task automatic check_conservation(input string where);
    int int_count[LV_PREG_INT_N];
    int fp_count[LV_PREG_FP_N];
    foreach (int_count[i]) int_count[i] = int_free[i];
    foreach (fp_count[i]) fp_count[i] = fp_free[i];
    for (int l = 0; l < 32; l++) begin
        if (l != 0) int_count[rat[0][l]]++;
        fp_count[rat[1][l]]++;
    end
    foreach (rob[i]) begin
        if (rob[i].dst) begin
            if (rob[i].dst_cls) fp_count[rob[i].old]++;
            else int_count[rob[i].old]++;
        end
    end
    if (int_count[0] != 0) fail($sformatf("%s: integer p0 is owned", where));
    for (int i = 1; i < LV_PREG_INT_N; i++) begin
        if (int_count[i] != 1) fail($sformatf("%s: integer p%0d counted %0d times", where, i, int_count[i]));
    end
    for (int i = 0; i < LV_PREG_FP_N; i++) begin
        if (fp_count[i] != 1) fail($sformatf("%s: FP p%0d counted %0d times", where, i, fp_count[i]));
    end
    if (free_n[0] != count_free(0) || free_n[1] != count_free(1)) fail($sformatf("%s: free counts", where));
endtask

// Undo every micro-op younger than ROB entry keep (keep = -1 undoes all)
task automatic squash_after(input int keep);
    while (rob.size() > keep + 1) begin
        rob_t e;
        e = rob[rob.size() - 1];
        if (e.dst) begin
            rat[e.dst_cls][e.dst_lreg] = e.old;
            writer[e.dst_cls][e.dst_lreg] = -1;
            set_free(e.dst_cls, e.preg, 1'b1);
        end
        if (e.ckpt && held[e.ckpt_idx]) begin
            held[e.ckpt_idx] = 1'b0;
            held_n--;
        end
        void'(rob.pop_back());
    end
endtask

task automatic flush_front();
    reports.delete();
    pend.delete();
    ren_wait.delete();
    ren_out.delete();
    stream.delete();
    offered_n = 0;
    blk_start = 1'b1;
    stream_ftq = (stream_ftq + 1) % LV_FTQ_N;
    next_pc = {$urandom, $urandom} & 64'h0000_00ff_ffff_fffe;
    last_flush_cycle = cycle;
    stall_count = 0;
endtask

// Room in the training queue for a given head
function automatic bit tq_room(input int head);
    return ((tq_tail - head) & 8'h7f) < LV_TQ_N;
endfunction

// =============================================================================
// Dispatch checks
// =============================================================================

task automatic check_source(input item_t it, input int slot, input int s, input bit valid,
                            input bit cls, input int preg, input longint group);
    string tag;
    tag = $sformatf("slot %0d pc %h src%0d", slot, it.pc, s + 1);
    if (!it.src_use[s] || (it.src_cls[s] == LV_RC_INT && it.src_lreg[s] == 0)) begin
        if (valid) fail($sformatf("%s: source valid, expected none (x0 or no such field)", tag));
        else if (cls != 0 || preg != 0) fail($sformatf("%s: unused source shows %0d/p%0d", tag, cls, preg));
        return;
    end
    if (!valid) begin
        fail($sformatf("%s: not read", tag));
        return;
    end
    if (cls != it.src_cls[s]) fail($sformatf("%s: class %0d, expected %0d", tag, cls, it.src_cls[s]));
    if (preg != rat[it.src_cls[s]][it.src_lreg[s]]) begin
        fail($sformatf("%s: %s%0d read p%0d, expected p%0d", tag, it.src_cls[s] ? "f" : "x",
                       it.src_lreg[s], preg, rat[it.src_cls[s]][it.src_lreg[s]]));
    end
    if (writer[it.src_cls[s]][it.src_lreg[s]] == group) cov_same_group_dep++;
    else if (writer[it.src_cls[s]][it.src_lreg[s]] == group - 1) cov_prev_group_dep++;
    if (it.src_cls[s] == LV_RC_FP && writer[1][it.src_lreg[s]] >= group - 1) cov_fp_dep++;
endtask

task automatic check_dispatch(input longint group);
    int ckpt_count;
    int n;
    ckpt_count = 0;
    n = 0;
    for (int slot = 0; slot < LV_DISP_N; slot++) begin
        item_t it;
        rob_t  e;
        bit      exp_tq_new;
        int      exp_flt;
        bit      have_report;
        report_t r;
        string   tag;
        if (!lv_dis_slot_valid[slot]) continue;
        n++;
        if (pend.size() == 0) begin
            fail($sformatf("slot %0d dispatched with nothing outstanding", slot));
            return;
        end
        it = pend.pop_front();
        tag = $sformatf("slot %0d pc %h", slot, it.pc);

        // Carried fields
        if (lv_dis_pc[slot*64+:64] != it.pc) begin
            fail($sformatf("%s: dispatched pc %h, expected next micro-op", tag, lv_dis_pc[slot*64+:64]));
            return;
        end
        if (lv_dis_insn[slot*32+:32] != it.insn) fail($sformatf("%s: insn %h", tag, lv_dis_insn[slot*32+:32]));
        if (lv_dis_rvc[slot] != it.rvc) fail($sformatf("%s: rvc", tag));
        if (lv_dis_blk_end[slot] != it.blk_end) fail($sformatf("%s: blk_end", tag));
        if (lv_dis_pred_taken[slot] != it.pred_taken) fail($sformatf("%s: pred_taken", tag));
        if (it.pred_taken && lv_dis_pred_target[slot*64+:64] != it.pred_target) fail($sformatf("%s: pred_target", tag));
        if (lv_dis_br_slot[slot*2+:2] != it.br_slot) fail($sformatf("%s: br_slot", tag));
        exp_flt = (it.flt != LV_FLT_NONE) ? it.flt : (it.ill ? LV_FLT_ILL : LV_FLT_NONE);
        if (lv_dis_flt[slot*2+:2] != exp_flt) fail($sformatf("%s: flt %0d, expected %0d", tag, lv_dis_flt[slot*2+:2], exp_flt));
        if (lv_dis_role[slot*2+:2] != LV_ROLE_NONE) fail($sformatf("%s: predication role set", tag));

        // Decode
        if (exp_flt != LV_FLT_NONE) begin
            if (lv_dis_fu[slot*4+:4] != LV_FU_EXC) fail($sformatf("%s: faulting instruction fu %0d", tag, lv_dis_fu[slot*4+:4]));
            if (lv_dis_tval[slot*64+:64] != (it.ill ? {32'd0, it.insn} : it.tval)) fail($sformatf("%s: tval %h", tag, lv_dis_tval[slot*64+:64]));
            if (it.ill && (lv_dis_op[slot*6+:6] != 0 || lv_dis_imm[slot*32+:32] != 0 || lv_dis_use_imm[slot])) begin
                fail($sformatf("%s: illegal instruction carries op, imm or use_imm", tag));
            end
            if (lv_dis_cfi[slot*3+:3] != LV_CFI_NONE) fail($sformatf("%s: faulting instruction has a control-flow type", tag));
            if (lv_dis_src1_valid[slot] || lv_dis_src2_valid[slot] || lv_dis_src3_valid[slot]) fail($sformatf("%s: faulting instruction reads a source", tag));
        end else begin
            if (lv_dis_fu[slot*4+:4] != it.fu) fail($sformatf("%s: kind %0d fu %0d, expected %0d", tag, it.kind, lv_dis_fu[slot*4+:4], it.fu));
            if (lv_dis_op[slot*6+:6] != it.op) fail($sformatf("%s: kind %0d op %0d, expected %0d", tag, it.kind, lv_dis_op[slot*6+:6], it.op));
            if (lv_dis_cfi[slot*3+:3] != it.cfi) begin
                fail($sformatf("%s: kind %0d cfi %0d, expected %0d", tag, it.kind, lv_dis_cfi[slot*3+:3], it.cfi));
            end
            if (lv_dis_use_imm[slot] != it.use_imm) fail($sformatf("%s: kind %0d use_imm %0d", tag, it.kind, lv_dis_use_imm[slot]));
            if (lv_dis_imm[slot*32+:32] != it.imm) fail($sformatf("%s: kind %0d imm %h, expected %h", tag, it.kind, lv_dis_imm[slot*32+:32], it.imm));
            check_source(it, slot, 0, lv_dis_src1_valid[slot], lv_dis_src1_class[slot], lv_dis_src1_preg[slot*8+:8], group);
            check_source(it, slot, 1, lv_dis_src2_valid[slot], lv_dis_src2_class[slot], lv_dis_src2_preg[slot*8+:8], group);
            check_source(it, slot, 2, lv_dis_src3_valid[slot], lv_dis_src3_class[slot], lv_dis_src3_preg[slot*8+:8], group);
        end

        // Destination
        e.it = it;
        e.dst = lv_dis_dst_valid[slot];
        e.dst_cls = lv_dis_dst_class[slot];
        e.dst_lreg = lv_dis_dst_lreg[slot*5+:5];
        e.preg = lv_dis_dst_preg[slot*8+:8];
        e.old = lv_dis_dst_old[slot*8+:8];
        begin
            if (e.dst != it.dst) fail($sformatf("%s: dst_valid %0d, expected %0d", tag, e.dst, it.dst));
            if (it.dst && (e.dst_cls != it.dst_cls || e.dst_lreg != it.dst_lreg)) begin
                fail($sformatf("%s: destination %0d/%0d, expected %0d/%0d", tag, e.dst_cls, e.dst_lreg, it.dst_cls, it.dst_lreg));
            end
            e.dst = it.dst;
            e.dst_cls = it.dst_cls;
            e.dst_lreg = it.dst_lreg;
        end
        if (!lv_dis_dst_valid[slot] && (lv_dis_dst_class[slot] || lv_dis_dst_lreg[slot*5+:5] != 0 ||
            lv_dis_dst_preg[slot*8+:8] != 0 || lv_dis_dst_old[slot*8+:8] != 0)) begin
            fail($sformatf("%s: fields of a missing destination are not zero", tag));
        end
        if (e.dst && e.dst_cls == LV_RC_INT && e.dst_lreg == 0) begin
            fail($sformatf("%s: integer x0 renamed", tag));
            e.dst = 1'b0;
        end
        if (e.dst) begin
            int limit;
            bit is_free;
            limit = e.dst_cls ? LV_PREG_FP_N : LV_PREG_INT_N;
            is_free = (e.preg < limit) && (e.dst_cls ? fp_free[e.preg] : int_free[e.preg]);
            if (e.old != rat[e.dst_cls][e.dst_lreg]) begin
                fail($sformatf("%s: old mapping p%0d, expected p%0d", tag, e.old, rat[e.dst_cls][e.dst_lreg]));
            end
            e.old = rat[e.dst_cls][e.dst_lreg];
            if (writer[e.dst_cls][e.dst_lreg] == group) cov_same_group_waw++;
            if (list_head[e.dst_cls] >= list_tail[e.dst_cls]) begin
                fail($sformatf("%s: %s destination popped from an empty free list", tag, e.dst_cls ? "FP" : "integer"));
            end else begin
                int head_preg;
                head_preg = list[e.dst_cls][list_head[e.dst_cls] % list_n[e.dst_cls]];
                if (e.preg != head_preg) fail($sformatf("%s: new destination p%0d, free-list head holds p%0d", tag, e.preg, head_preg));
                list_head[e.dst_cls]++;
            end
            if (!is_free || (e.dst_cls == LV_RC_INT && e.preg == 0)) begin
                fail($sformatf("%s: new %s destination p%0d is not free", tag, e.dst_cls ? "FP" : "integer", e.preg));
                e.dst = 1'b0;
            end else begin
                set_free(e.dst_cls, e.preg, 1'b0);
                rat[e.dst_cls][e.dst_lreg] = e.preg;
                writer[e.dst_cls][e.dst_lreg] = group;
            end
        end

        // Checkpoint
        e.ckpt = lv_dis_ckpt_valid[slot];
        e.ckpt_idx = lv_dis_ckpt[slot*4+:4];
        if (e.ckpt != it.ckpt) fail($sformatf("%s: ckpt_valid %0d, expected %0d", tag, e.ckpt, it.ckpt));
        if (e.ckpt) begin
            ckpt_count++;
            if (e.ckpt_idx != it.de_ckpt) fail($sformatf("%s: checkpoint %0d, decode took %0d", tag, e.ckpt_idx, it.de_ckpt));
            if (held[e.ckpt_idx]) begin
                fail($sformatf("%s: checkpoint %0d is still held", tag, e.ckpt_idx));
                e.ckpt = 1'b0;
            end else begin
                held[e.ckpt_idx] = 1'b1;
                held_n++;
            end
        end

        // Report to the FTQ, in order, made no later than the transfer
        have_report = reports.size() > 0;
        if (!have_report) begin
            fail($sformatf("%s: no r2 report", tag));
            r.head = tq_head;
        end else begin
            r = reports.pop_front();
            if (r.pc != it.pc) fail($sformatf("%s: r2 pc %h", tag, r.pc));
            if (r.ftq != it.ftq) fail($sformatf("%s: r2 ftq_idx %0d, expected %0d", tag, r.ftq, it.ftq));
            if (r.blk_end != it.blk_end) fail($sformatf("%s: r2 blk_end", tag));
            if (r.ckpt_valid != lv_dis_ckpt_valid[slot]) fail($sformatf("%s: r2 ckpt_valid", tag));
            if (r.ckpt != (lv_dis_ckpt_valid[slot] ? lv_dis_ckpt[slot*4+:4] : 0)) fail($sformatf("%s: r2 ckpt %0d", tag, r.ckpt));
            if (r.rvc != it.rvc) fail($sformatf("%s: r2 rvc", tag));
            if (r.cfi != lv_dis_cfi[slot*3+:3]) fail($sformatf("%s: r2 cfi", tag));
            if (r.br_slot != it.br_slot) fail($sformatf("%s: r2 br_slot", tag));
            if (r.pred_taken != it.pred_taken) fail($sformatf("%s: r2 pred_taken", tag));
        end

        // Training queue: room is judged against the head of the report cycle
        exp_tq_new = 1'b0;
        if (blk_start) begin
            exp_tq_new = tq_room(r.head);
            if (lv_dis_tq_valid[slot] != exp_tq_new) begin
                fail($sformatf("%s: block start tq_valid %0d, expected %0d (tail %0d, head %0d)",
                               tag, lv_dis_tq_valid[slot], exp_tq_new, tq_tail, r.head));
            end
            if (exp_tq_new) begin
                if (lv_dis_tq_idx[slot*6+:6] != tq_tail[5:0]) fail($sformatf("%s: tq_idx %0d, expected %0d", tag, lv_dis_tq_idx[slot*6+:6], tq_tail[5:0]));
                blk_tq_idx = tq_tail[5:0];
                tq_tail = (tq_tail + 1) & 8'h7f;
                cov_tq_new++;
                if (slot > 0 && ((tq_tail - r.head) & 8'h7f) == LV_TQ_N) cov_tq_edge++;
            end else begin
                cov_tq_full++;
            end
            blk_tq_valid = exp_tq_new;
        end else begin
            if (lv_dis_tq_valid[slot] != blk_tq_valid) fail($sformatf("%s: tq_valid differs inside a block", tag));
            if (blk_tq_valid && lv_dis_tq_idx[slot*6+:6] != blk_tq_idx) fail($sformatf("%s: tq_idx differs inside a block", tag));
        end
        e.tq_valid = blk_tq_valid;
        e.tq_idx = blk_tq_idx;
        if (have_report) begin
            if (r.tq_new != exp_tq_new) fail($sformatf("%s: r2 tq_new %0d, expected %0d", tag, r.tq_new, exp_tq_new));
            if (blk_tq_valid && r.tq_idx != blk_tq_idx) fail($sformatf("%s: r2 tq_idx %0d, expected %0d", tag, r.tq_idx, blk_tq_idx));
        end
        blk_start = it.blk_end;
        e.tq_tail_after = tq_tail;
        e.head_after[0] = list_head[0];
        e.head_after[1] = list_head[1];

        e.resolved = 1'b0;
        e.res_cycle = 0;
        e.flushed_younger = 1'b0;
        rob.push_back(e);
        dispatched++;
    end
    if (ckpt_count > 1) fail("dispatch group holds more than one checkpoint");
    if (n == LV_DISP_N) cov_six_wide++;
endtask

// =============================================================================
// Back end: choice of this cycle's inputs
// =============================================================================

// Phase of the exhaustion runs: 0 normal, 1 no retirement, 2 no resolution, 3 FP, no retirement
int     phase;
int     res_sel[2];
bit     res_flush[2];
int     ret_count;
bit     bred;

function automatic bit fp_heavy();
    return phase == 3;
endfunction

task automatic choose_phase();
    if (mode != "s2") begin
        phase = 0;
        return;
    end
    case ((cycle / 600) % 6)
        1: phase = 1;
        3: phase = 2;
        5: phase = 3;
        default: phase = 0;
    endcase
endtask

task automatic drive_idle();
    lv_flush_all = 1'b0;
    lv_flush_be = 1'b0;
    lv_flush_ckpt_valid = 1'b0;
    lv_flush_ckpt = 0;
    lv_res_valid = 0;
    lv_res_ckpt = 0;
    lv_ret_valid = 0;
    lv_ret_dst_valid = 0;
    lv_ret_dst_class = 0;
    lv_ret_dst_lreg = 0;
    lv_ret_dst_preg = 0;
    lv_ret_dst_old = 0;
    res_sel[0] = -1;
    res_sel[1] = -1;
    res_flush[0] = 1'b0;
    res_flush[1] = 1'b0;
    ret_count = 0;
    bred = 1'b0;
endtask

// Instruction buffer with no group offered
task automatic clear_ib(input logic [LV_DISP_N*LV_SLOT_W-1:0] br_slot);
    lv_ib_valid = 0;
    lv_ib_pc = 0;
    lv_ib_insn = 0;
    lv_ib_rvc = 0;
    lv_ib_ftq_idx = 0;
    lv_ib_blk_end = 0;
    lv_ib_pred_taken = 0;
    lv_ib_pred_target = 0;
    lv_ib_br_slot = br_slot;
    lv_ib_flt = 0;
    lv_ib_tval = 0;
endtask

task automatic drive_ib();
    int n;
    int ckpts;
    clear_ib({LV_DISP_N{LV_SLOT_NONE}});

    // The offered group only grows until it is taken
    if (offered_n == 0) begin
        if (!chance(idle_pm)) offered_n = 1 + urand(LV_DISP_N);
    end else if (offered_n < LV_DISP_N && chance(300)) begin
        offered_n = offered_n + 1;
    end
    while (stream.size() < offered_n) begin
        item_t it;
        gen_item(fp_heavy(), it);
        stream.push_back(it);
    end

    // A second checkpointed instruction starts the next group
    n = 0;
    ckpts = 0;
    for (int slot = 0; slot < offered_n; slot++) begin
        if (stream[slot].ckpt) begin
            if (ckpts == 1) break;
            ckpts++;
        end
        n++;
    end
    offered_n = n;
    for (int slot = 0; slot < n; slot++) begin
        lv_ib_valid[slot] = 1'b1;
        lv_ib_pc[slot*64+:64] = stream[slot].pc;
        lv_ib_insn[slot*32+:32] = stream[slot].insn;
        lv_ib_rvc[slot] = stream[slot].rvc;
        lv_ib_ftq_idx[slot*6+:6] = stream[slot].ftq;
        lv_ib_blk_end[slot] = stream[slot].blk_end;
        lv_ib_pred_taken[slot] = stream[slot].pred_taken;
        lv_ib_pred_target[slot*64+:64] = stream[slot].pred_target;
        lv_ib_br_slot[slot*2+:2] = stream[slot].br_slot;
        lv_ib_flt[slot*2+:2] = stream[slot].flt;
        lv_ib_tval[slot*64+:64] = stream[slot].tval;
    end
endtask

task automatic drive_back_end();
    int limit;
    int cand[$];
    drive_idle();

    // Retirement in program order, a checkpointed micro-op only after its resolution cycle
    limit = (phase == 1 || phase == 3) ? 0 : (chance(ret_pm) ? 1 + urand(LV_RET_N) : 0);
    if (chance(50) && phase == 0) limit = LV_RET_N;
    while (ret_count < limit && ret_count < rob.size()) begin
        rob_t e;
        e = rob[ret_count];
        if (e.ckpt && !(e.resolved && e.res_cycle < cycle)) break;
        lv_ret_valid[ret_count] = 1'b1;
        lv_ret_dst_valid[ret_count] = e.dst;
        lv_ret_dst_class[ret_count] = e.dst_cls;
        lv_ret_dst_lreg[ret_count*5+:5] = e.dst_lreg;
        lv_ret_dst_preg[ret_count*8+:8] = e.preg;
        lv_ret_dst_old[ret_count*8+:8] = e.old;
        ret_count++;
    end
    if (ret_count == LV_RET_N) cov_ret_six++;

    // Up to two resolutions, the older in slot 0
    for (int i = ret_count; i < rob.size(); i++) begin
        if (rob[i].ckpt && !rob[i].resolved) cand.push_back(i);
    end
    if (phase != 2) begin
        for (int s = 0; s < LV_RES_N; s++) begin
            if (cand.size() > 0 && chance(res_pm)) begin
                int pick;
                pick = urand(cand.size());
                res_sel[s] = cand[pick];
                cand.delete(pick);
                res_flush[s] = chance(mispredict_pm);
            end
        end
        if (res_sel[0] >= 0 && res_sel[1] >= 0 && chance(double_flush_pm)) begin
            res_flush[0] = 1'b1;
            res_flush[1] = 1'b1;
        end
        if (res_sel[0] < 0 && res_sel[1] >= 0) begin
            res_sel[0] = res_sel[1];
            res_flush[0] = res_flush[1];
            res_sel[1] = -1;
        end
        if (res_sel[1] >= 0 && res_sel[1] < res_sel[0]) begin
            int t;
            bit f;
            t = res_sel[0];
            res_sel[0] = res_sel[1];
            res_sel[1] = t;
            f = res_flush[0];
            res_flush[0] = res_flush[1];
            res_flush[1] = f;
        end
    end
    for (int s = 0; s < LV_RES_N; s++) begin
        if (res_sel[s] >= 0) begin
            lv_res_valid[s] = 1'b1;
            lv_res_ckpt[s*4+:4] = rob[res_sel[s]].ckpt_idx;
        end
    end

    // Back-end redirect, sent with the causing micro-op oldest after this cycle's retirements
    bred = chance(bred_pm);
    if (bred) begin
        lv_flush_all = 1'b1;
        lv_flush_be = 1'b1;
    end else if (res_sel[0] >= 0 && res_flush[0]) begin
        lv_flush_all = 1'b1;
        lv_flush_ckpt_valid = 1'b1;
        lv_flush_ckpt = rob[res_sel[0]].ckpt_idx;
    end else if (res_sel[1] >= 0 && res_flush[1]) begin
        lv_flush_all = 1'b1;
        lv_flush_ckpt_valid = 1'b1;
        lv_flush_ckpt = rob[res_sel[1]].ckpt_idx;
    end

    // Dispatch ready depends only on the back end's own state
    lv_dis_ready = (rob.size() < ROB_MAX - LV_DISP_N) && chance(ready_pm);

    // Training-queue head: one release a cycle, after a random delay
    if (tq_release > 0 && chance(head_pm)) begin
        tq_head = (tq_head + 1) & 8'h7f;
        tq_release--;
    end
    lv_tq_head = tq_head[LV_TQ_IDX_W:0];
endtask

// =============================================================================
// Free-register stall event
// =============================================================================

// The oldest group past decode sits in r2 from the cycle after its r1 cycle,
// since the group ahead of it has been renamed by then. The design counts free
// registers from its registered pointers, so the model takes the list as it
// stood after the last cycle, less the registers of groups renamed but not yet
// dispatched, which the model pops only at their transfer.
task automatic check_stall_preg(input bit flush);
    bit in_r2;
    bit space;
    bit expect_stall;
    longint free_regs[2];
    in_r2 = ren_wait.size() > 0 && ren_wait[0].r1_cycle < cycle;
    space = ren_out.size() <= 1;
    for (int c = 0; c < 2; c++) begin
        free_regs[c] = list_tail[c] - list_head[c];
        foreach (ren_out[i]) free_regs[c] -= ren_out[i].need[c];
    end
    expect_stall = !flush && in_r2 && space &&
                   (free_regs[0] < ren_wait[0].need[0] || free_regs[1] < ren_wait[0].need[1]);
    if (lv_evt_stall_preg !== expect_stall) begin
        fail($sformatf("lv_evt_stall_preg %b, expected %b (r2 %0d, out %0d, free %0d/%0d)", lv_evt_stall_preg,
                       expect_stall, in_r2, ren_out.size(), free_regs[0], free_regs[1]));
    end
    if (in_r2 && ren_out.size() > 2) fail($sformatf("model: %0d groups past r2", ren_out.size()));
    stall_exp_n += expect_stall;
    stall_seen_n += lv_evt_stall_preg === 1'b1;
endtask

// =============================================================================
// Model update at the end of a cycle
// =============================================================================

task automatic end_of_cycle();
    bit flush;
    bit transfer;
    longint group;
    flush = lv_flush_all;

    if (trace || (cycle >= trace_from && cycle <= trace_to)) begin
        $display("cycle %0d rst %0d ib %b/%0d dis %0d/%0d slots %b pc0 %h r2 %b pc0 %h flush %0d/%0d/%0d",
                 cycle, rst_n, lv_ib_valid, lv_ib_ready, lv_dis_valid, lv_dis_ready, lv_dis_slot_valid,
                 lv_dis_pc[63:0], lv_r2_valid, lv_r2_pc[63:0], lv_flush_all, lv_flush_be, lv_flush_ckpt_valid);
        $display("      tq head %0d tail %0d r2 tq_new %b dis tq_valid %b blk_end %b", lv_tq_head, tq_tail, lv_r2_tq_new,
                 lv_dis_tq_valid, lv_dis_blk_end);
    end

    // Nothing may leave rename in reset
    if (!rst_n) begin
        if (lv_dis_valid) fail("lv_dis_valid high in reset");
        if (lv_r2_valid != 0) fail("lv_r2_valid high in reset");
        if (lv_evt_stall_preg) fail("lv_evt_stall_preg high in reset");
        return;
    end

    check_stall_preg(flush);

    // Dispatch port rules
    if (lv_dis_valid && (lv_dis_slot_valid == 0 || (lv_dis_slot_valid & (lv_dis_slot_valid + 6'd1)) != 0)) begin
        fail($sformatf("slot valid %b not contiguous from slot 0", lv_dis_slot_valid));
    end
    if (dis_prev_wait) begin
        if (!lv_dis_valid || lv_dis_slot_valid != hold_slot_valid || lv_dis_pc != hold_pc ||
            lv_dis_dst_preg != hold_dst_preg || lv_dis_src1_preg != hold_src1_preg ||
            lv_dis_ckpt != hold_ckpt) begin
            fail("dispatch group changed before its transfer");
        end
    end
    transfer = lv_dis_valid && lv_dis_ready && !flush;
    dis_prev_wait = lv_dis_valid && !lv_dis_ready && !flush;
    hold_slot_valid = lv_dis_slot_valid;
    hold_pc = lv_dis_pc;
    hold_dst_preg = lv_dis_dst_preg;
    hold_src1_preg = lv_dis_src1_preg;
    hold_ckpt = lv_dis_ckpt;
    if (dis_prev_wait) cov_backpressure++;

    // Reports to the FTQ come when r2 renames a group, no later than its transfer.
    // +r2_at_transfer demands them in the transfer cycle instead. The first miss is
    // shown and the rest counted, so that the run goes on checking their contents. A
    // report in a flush cycle is dropped by the FTQ, so it is not matched here.
    if (reports.size() > 2 * LV_DISP_N) fail($sformatf("%0d reports ahead of their transfer", reports.size()));
    if (r2_at_transfer && !flush && lv_r2_valid != (transfer ? lv_dis_slot_valid : 6'd0)) begin
        if (r2_timing_errors == 0) begin
            fail($sformatf("lv_r2_valid %b in a cycle that transfers %b", lv_r2_valid,
                           transfer ? lv_dis_slot_valid : 6'd0));
        end
        r2_timing_errors++;
    end
    if (lv_r2_valid != 0 && (lv_r2_valid & (lv_r2_valid + 6'd1)) != 0) fail($sformatf("lv_r2_valid %b not contiguous", lv_r2_valid));
    for (int slot = 0; slot < LV_DISP_N; slot++) begin
        report_t r;
        if (!lv_r2_valid[slot] || flush) continue;
        r.pc = lv_r2_pc[slot*64+:64];
        r.ftq = lv_r2_ftq_idx[slot*6+:6];
        r.blk_end = lv_r2_blk_end[slot];
        r.tq_new = lv_r2_tq_new[slot];
        r.tq_idx = lv_r2_tq_idx[slot*6+:6];
        r.ckpt_valid = lv_r2_ckpt_valid[slot];
        r.ckpt = lv_r2_ckpt[slot*4+:4];
        r.rvc = lv_r2_rvc[slot];
        r.cfi = lv_r2_cfi[slot*3+:3];
        r.br_slot = lv_r2_br_slot[slot*2+:2];
        r.pred_taken = lv_r2_pred_taken[slot];
        if (lv_r2_role[slot*2+:2] != LV_ROLE_NONE) fail($sformatf("r2 slot %0d: predication role set", slot));
        r.head = tq_head;
        reports.push_back(r);
    end

    if (transfer) begin
        check_dispatch(pend.size() > 0 ? pend[0].group : -1);
        stall_count = 0;
        if (ren_out.size() == 0) fail("model: dispatch transfer with no renamed group");
        else void'(ren_out.pop_front());
    end

    // A report moves the oldest group past r2
    if (lv_r2_valid != 0 && !flush) begin
        if (ren_wait.size() == 0) begin
            fail("model: rename report with no group in r1 or r2");
        end else begin
            ren_out.push_back(ren_wait.pop_front());
        end
    end

    // Group leaving decode: the oldest group still in decode, slot for slot
    if (lv_de_valid != 0 && lv_de_ready && !flush) begin
        int first;
        int count;
        first = -1;
        count = 0;
        foreach (pend[i]) begin
            if (!pend[i].left_de) begin
                first = i;
                break;
            end
        end
        if (first < 0) begin
            fail("decode offers a group that was never given to it");
        end else begin
            bit pool[LV_CKPT_N];
            int lowest;
            int ckpt_slot;
            for (int k = 0; k < LV_CKPT_N; k++) pool[k] = held[k];
            foreach (pend[i]) begin
                if (pend[i].left_de && pend[i].de_ckpt >= 0) pool[pend[i].de_ckpt] = 1'b1;
            end
            lowest = -1;
            for (int k = LV_CKPT_N - 1; k >= 0; k--) begin
                if (!pool[k]) lowest = k;
            end
            ckpt_slot = -1;
            for (int i = first; i < pend.size() && pend[i].group == pend[first].group; i++) begin
                pend[i].left_de = 1'b1;
                if (pend[i].ckpt) begin
                    ckpt_slot = count;
                    pend[i].de_ckpt = lv_de_ckpt;
                end
                count++;
            end
            begin
                stage_t st;
                st.group = pend[first].group;
                st.r1_cycle = cycle + 1;
                st.need[0] = 0;
                st.need[1] = 0;
                for (int i = first; i < pend.size() && pend[i].group == st.group; i++) begin
                    if (pend[i].dst) st.need[pend[i].dst_cls]++;
                end
                ren_wait.push_back(st);
            end
            if (lv_de_valid != (6'd1 << count) - 6'd1) begin
                fail($sformatf("decode group valid %b for a group of %0d", lv_de_valid, count));
            end
            if (ckpt_slot >= 0) begin
                if (lv_de_ckpt_valid != (6'd1 << ckpt_slot)) fail($sformatf("decode ckpt_valid %b, expected slot %0d", lv_de_ckpt_valid, ckpt_slot));
                if (lowest < 0) fail("decode took a checkpoint from an empty pool");
                else if (lv_de_ckpt != lowest) fail($sformatf("decode took checkpoint %0d, lowest free is %0d", lv_de_ckpt, lowest));
            end else if (lv_de_ckpt_valid != 0) begin
                fail($sformatf("decode ckpt_valid %b on a group without a branch", lv_de_ckpt_valid));
            end
        end
    end

    // Decode takes the offered group
    if (lv_ib_valid != 0 && lv_ib_ready && !flush) begin
        group_id++;
        for (int slot = 0; slot < offered_n; slot++) begin
            item_t it;
            it = stream.pop_front();
            it.group = group_id;
            it.left_de = 1'b0;
            it.de_ckpt = -1;
            pend.push_back(it);
        end
        offered_n = 0;
        if (cycle == last_reset_cycle + 1) cov_reset_first++;
    end

    // Retirement: free the old mapping and write the retirement map
    for (int r = 0; r < ret_count; r++) begin
        rob_t e;
        e = rob.pop_front();
        for (int q = 0; q < r; q++) begin
            if (e.dst && lv_ret_dst_valid[q] && lv_ret_dst_class[q] == e.dst_cls && lv_ret_dst_lreg[q*5+:5] == e.dst_lreg) begin
                cov_ret_same_lreg++;
                break;
            end
        end
        if (e.dst) begin
            ret_rat[e.dst_cls][e.dst_lreg] = e.preg;
            set_free(e.dst_cls, e.old, 1'b1);
            list[e.dst_cls][list_tail[e.dst_cls] % list_n[e.dst_cls]] = e.old;
            list_tail[e.dst_cls]++;
            list_cmt[e.dst_cls]++;
        end
        if (e.tq_valid && (e.it.blk_end || e.flushed_younger)) tq_release++;
    end
    for (int s = 0; s < LV_RES_N; s++) begin
        if (res_sel[s] >= 0) res_sel[s] -= ret_count;
    end

    // Resolutions, ignored under a back-end redirect
    if (!bred) begin
        if (res_sel[0] >= 0 && res_sel[1] >= 0) cov_res_two++;
        if (res_flush[0] && res_flush[1] && res_sel[1] >= 0) cov_res_two_flush++;
        for (int s = 0; s < LV_RES_N; s++) begin
            int i;
            i = res_sel[s];
            if (i < 0) continue;
            rob[i].resolved = 1'b1;
            rob[i].res_cycle = cycle;
            if (held[rob[i].ckpt_idx]) begin
                held[rob[i].ckpt_idx] = 1'b0;
                held_n--;
            end
            if (res_flush[s]) begin
                if (rob[i].dst && rob[i].it.kind == K_JALR) cov_jalr_dst_flush++;
                rob[i].flushed_younger = 1'b1;
                squash_after(i);
                tq_tail = rob[i].tq_tail_after;
                list_head[0] = rob[i].head_after[0];
                list_head[1] = rob[i].head_after[1];
                flush_front();
                cov_res_flush++;
                check_conservation("after flushing resolution");
                break;
            end
        end
    end else begin
        if (res_sel[0] >= 0) cov_bred_res++;
        if (ret_count > 0) cov_bred_ret++;
        cov_bred++;
        squash_after(-1);
        for (int c = 0; c < 2; c++) begin
            for (int l = 0; l < 32; l++) begin
                rat[c][l] = ret_rat[c][l];
                writer[c][l] = -1;
            end
        end
        empty_ckpt_tq();
        list_head[0] = list_cmt[0];
        list_head[1] = list_cmt[1];
        flush_front();
        check_conservation("after back-end redirect");
    end

    // Progress: the oldest waiting group must leave rename when the model has room for it
    if (!flush && !lv_dis_valid && pend.size() > 0) begin
        int need[2];
        bit need_ckpt;
        bit short_int;
        bit short_fp;
        bit short_ckpt;
        need[0] = 0;
        need[1] = 0;
        need_ckpt = 1'b0;
        foreach (pend[i]) begin
            if (pend[i].group != pend[0].group) break;
            if (pend[i].dst) begin
                need[pend[i].dst_cls]++;
            end
            if (pend[i].ckpt) need_ckpt = 1'b1;
        end
        short_int = free_n[0] < need[0];
        short_fp = free_n[1] < need[1];
        short_ckpt = need_ckpt && held_n >= LV_CKPT_N;
        if (short_int) cov_int_short++;
        if (short_fp) cov_fp_short++;
        if (short_ckpt) cov_ckpt_short++;
        if (short_int || short_fp || short_ckpt) begin
            stall_count = 0;
        end else if (++stall_count >= STALL_LIMIT) begin
            fail($sformatf("group at pc %h stalled %0d cycles with %0d int, %0d FP registers and %0d checkpoints free (needs %0d, %0d, %0d)",
                           pend[0].pc, stall_count, free_n[0], free_n[1], LV_CKPT_N - held_n, need[0], need[1], need_ckpt));
            stall_count = 0;
        end
    end else begin
        stall_count = 0;
    end
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_ren";
    if (!$value$plusargs("mode=%s", mode)) mode = "s1";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    r2_at_transfer = $test$plusargs("r2_at_transfer");
    void'($urandom(seed));

    ready_pm = 800;
    idle_pm = 100;
    ret_pm = 700;
    res_pm = 250;
    mispredict_pm = 120;
    bred_pm = 3;
    fp_pm = 300;
    branch_pm = 150;
    fault_pm = 5;
    blk_end_pm = 150;
    head_pm = 600;
    reset_gap = 0;
    double_flush_pm = 100;
    case (mode)
        "s2": begin
            branch_pm = 220;
            mispredict_pm = 60;
            bred_pm = 1;
            head_pm = 100;
            blk_end_pm = 400;
        end
        "rst": begin
            reset_gap = 1200;
        end
        "tq": begin
            blk_end_pm = 700;
            head_pm = 250;
            ready_pm = 600;
        end
        "bp": begin
            ready_pm = 350;
            bred_pm = 6;
            mispredict_pm = 250;
        end
        default: ;
    endcase

    errors = 0;
    r2_timing_errors = 0;
    cycle = 0;
    last_flush_cycle = 0;
    last_reset_cycle = 0;
    dispatched = 0;
    group_id = 0;
    stall_count = 0;
    dis_prev_wait = 1'b0;
    next_pc = 64'h8000_0000;
    stream_ftq = 0;
    phase = 0;
    next_reset = reset_gap > 0 ? reset_gap / 2 + urand(reset_gap) : -1;
    model_reset();
    stall_exp_n = 0;
    stall_seen_n = 0;
    drive_idle();
    lv_dis_ready = 1'b0;
    lv_tq_head = 0;
    clear_ib(0);

    // Power-on reset with traffic offered to a block that must not take it
    rst_n = 1'b0;
    repeat (4) begin
        @(posedge clk);
        #1;
        cycle++;
        drive_ib();
        lv_dis_ready = chance(500);
        @(negedge clk);
        end_of_cycle();
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    last_reset_cycle = cycle;
    last_flush_cycle = cycle;

    while (cycle < run_cycles) begin
        // Inputs of this cycle
        cycle++;
        choose_phase();
        if (cycle == next_reset) begin
            int len;
            len = 1 + urand(4);
            rst_n = 1'b0;
            drive_idle();
            cov_reset++;
            repeat (len) begin
                drive_ib();
                lv_dis_ready = chance(500);
                @(negedge clk);
                end_of_cycle();
                @(posedge clk);
                #1;
                cycle++;
            end
            rst_n = 1'b1;
            model_reset();
            last_reset_cycle = cycle - 1;
            last_flush_cycle = cycle - 1;
            dis_prev_wait = 1'b0;
            stall_count = 0;
            next_reset = cycle + reset_gap / 2 + urand(reset_gap);
        end
        drive_back_end();
        drive_ib();
        if (cycle == last_reset_cycle + 1 && lv_ib_valid == 0) begin
            offered_n = 1 + urand(LV_DISP_N);
            drive_ib();
        end

        @(negedge clk);
        end_of_cycle();
        @(posedge clk);
        #1;
    end

    // Stimulus must have reached the cases it is meant to reach
    $display("dispatched %0d micro-ops in %0d cycles", dispatched, cycle);
    $display("cover: int_short %0d fp_short %0d ckpt_short %0d tq_full %0d tq_new %0d",
             cov_int_short, cov_fp_short, cov_ckpt_short, cov_tq_full, cov_tq_new);
    $display("cover: same_group_dep %0d prev_group_dep %0d fp_dep %0d six_wide %0d backpressure %0d",
             cov_same_group_dep, cov_prev_group_dep, cov_fp_dep, cov_six_wide, cov_backpressure);
    $display("cover: same_group_waw %0d ret_same_lreg %0d tq_edge %0d", cov_same_group_waw, cov_ret_same_lreg, cov_tq_edge);
    $display("cover: res_two %0d res_two_flush %0d res_flush %0d jalr_dst_flush %0d",
             cov_res_two, cov_res_two_flush, cov_res_flush, cov_jalr_dst_flush);
    $display("cover: bred %0d bred_ret %0d bred_res %0d ret_six %0d reset %0d reset_first %0d",
             cov_bred, cov_bred_ret, cov_bred_res, cov_ret_six, cov_reset, cov_reset_first);
    if (dispatched < run_cycles / 4) fail($sformatf("only %0d micro-ops dispatched", dispatched));
    if (cov_same_group_dep == 0 || cov_prev_group_dep == 0) fail("no dependency inside or across groups");
    if (cov_res_flush == 0 || cov_bred == 0 || cov_res_two_flush == 0) fail("no flush, or no two flushing resolutions in a cycle");
    if (cov_same_group_waw == 0 || cov_ret_same_lreg == 0 || cov_jalr_dst_flush == 0) fail("a register-reuse case was not reached");
    $display("free-register stalls: %0d expected, %0d reported", stall_exp_n, stall_seen_n);
    if (mode == "s2" && stall_exp_n == 0) fail("no free-register stall");
    if (mode == "s2" && (cov_int_short == 0 || cov_fp_short == 0 || cov_ckpt_short == 0 || cov_tq_full == 0)) begin
        fail("an exhaustion case was not reached");
    end
    if (mode == "rst" && (cov_reset == 0 || cov_reset_first == 0)) fail("no reset in traffic with a rename right after");
    if (errors == 0) $display("PASS %s", test_name);
    else if (errors == 1 && r2_timing_errors > 0) $display("FAIL %s: lv_r2_valid outside the dispatch transfer in %0d cycles", test_name, r2_timing_errors);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
end

// Watchdog
initial begin
    #(64'd10 * 64'd400000);
    $display("FAIL %s: time-out", test_name);
    $finish;
end

endmodule
