// =============================================================================
// lv_fe_top_dut.svh : block ports and instance for the testbenches
// =============================================================================

// The including module declares clk, rst_n, TAGE_NUM and CRIT_N. Block inputs are
// variables, which it drives in procedures or by continuous assignment.

// L2 read port
wire               lv_axi_arvalid;
logic              lv_axi_arready;
wire  [2:0]        lv_axi_arid;
wire  [55:0]       lv_axi_araddr;
wire  [7:0]        lv_axi_arlen;
wire  [2:0]        lv_axi_arsize;
wire  [1:0]        lv_axi_arburst;
wire  [2:0]        lv_axi_arprot;
logic              lv_axi_rvalid;
wire               lv_axi_rready;
logic [2:0]        lv_axi_rid;
logic [127:0]      lv_axi_rdata;
logic [1:0]        lv_axi_rresp;
logic              lv_axi_rlast;

// Page-table walker
wire               lv_ptw_req_valid;
logic              lv_ptw_req_ready;
wire  [63:0]       lv_ptw_req_vaddr;
wire  [63:0]       lv_ptw_req_satp;
wire  [1:0]        lv_ptw_req_priv;
logic              lv_ptw_resp_valid;
logic [43:0]       lv_ptw_resp_ppn;
logic [1:0]        lv_ptw_resp_level;
logic [7:0]        lv_ptw_resp_perm;
logic              lv_ptw_resp_pf;
logic              lv_ptw_resp_af;

// Dispatch
wire               lv_dis_valid;
logic              lv_dis_ready;
wire  [5:0]        lv_dis_slot_valid;
wire  [6*64-1:0]   lv_dis_pc;
wire  [6*32-1:0]   lv_dis_insn;
wire  [5:0]        lv_dis_rvc;
wire  [6*4-1:0]    lv_dis_fu;
wire  [6*6-1:0]    lv_dis_op;
wire  [6*32-1:0]   lv_dis_imm;
wire  [5:0]        lv_dis_use_imm;
wire  [5:0]        lv_dis_src1_valid;
wire  [5:0]        lv_dis_src1_class;
wire  [6*8-1:0]    lv_dis_src1_preg;
wire  [5:0]        lv_dis_src2_valid;
wire  [5:0]        lv_dis_src2_class;
wire  [6*8-1:0]    lv_dis_src2_preg;
wire  [5:0]        lv_dis_src3_valid;
wire  [5:0]        lv_dis_src3_class;
wire  [6*8-1:0]    lv_dis_src3_preg;
wire  [5:0]        lv_dis_dst_valid;
wire  [5:0]        lv_dis_dst_class;
wire  [6*5-1:0]    lv_dis_dst_lreg;
wire  [6*8-1:0]    lv_dis_dst_preg;
wire  [6*8-1:0]    lv_dis_dst_old;
wire  [6*3-1:0]    lv_dis_cfi;
wire  [6*2-1:0]    lv_dis_br_slot;
wire  [5:0]        lv_dis_pred_taken;
wire  [6*64-1:0]   lv_dis_pred_target;
wire  [5:0]        lv_dis_ckpt_valid;
wire  [6*4-1:0]    lv_dis_ckpt;
wire  [5:0]        lv_dis_tq_valid;
wire  [6*6-1:0]    lv_dis_tq_idx;
wire  [5:0]        lv_dis_blk_end;
wire  [6*2-1:0]    lv_dis_flt;
wire  [6*64-1:0]   lv_dis_tval;
wire  [6*2-1:0]    lv_dis_role;
wire  [6*4-1:0]    lv_dis_gtag;
wire  [5:0]        lv_dis_path;

// Predicated regions
wire               lv_rgn_valid;
logic              lv_rgn_ready;
wire  [3:0]        lv_rgn_gtag;
wire               lv_rgn_diverged;

// Branch resolution
logic [1:0]        lv_res_valid;
logic [2*4-1:0]    lv_res_ckpt;
logic [2*6-1:0]    lv_res_tq_idx;
logic [1:0]        lv_res_taken;
logic [2*64-1:0]   lv_res_target;
logic [1:0]        lv_res_mispredict;
logic [1:0]        lv_res_diverged;
logic [1:0]        lv_res_oldq;

// Retirement
logic [5:0]        lv_ret_valid;
logic [5:0]        lv_ret_tq_valid;
logic [6*6-1:0]    lv_ret_tq_idx;
logic [5:0]        lv_ret_blk_end;
logic [6*64-1:0]   lv_ret_pc;
logic [5:0]        lv_ret_rvc;
logic [6*3-1:0]    lv_ret_cfi;
logic [6*2-1:0]    lv_ret_br_slot;
logic [5:0]        lv_ret_taken;
logic [6*64-1:0]   lv_ret_target;
logic [5:0]        lv_ret_dst_valid;
logic [5:0]        lv_ret_dst_class;
logic [6*5-1:0]    lv_ret_dst_lreg;
logic [6*8-1:0]    lv_ret_dst_preg;
logic [6*8-1:0]    lv_ret_dst_old;
logic [5:0]        lv_ret_false_path;
logic [6*2-1:0]    lv_ret_role;

// Back-end redirect
logic              lv_bred_valid;
logic [2:0]        lv_bred_kind;
logic [63:0]       lv_bred_target;
logic [1:0]        lv_bred_priv;
logic [63:0]       lv_bred_satp;
logic              lv_bred_sf_vaddr_valid;
logic [63:0]       lv_bred_sf_vaddr;
logic              lv_bred_sf_asid_valid;
logic [15:0]       lv_bred_sf_asid;

// CSR port
logic              lv_csr_req_valid;
wire               lv_csr_req_ready;
logic [11:0]       lv_csr_req_addr;
logic              lv_csr_req_write;
logic [63:0]       lv_csr_req_wdata;
wire               lv_csr_resp_valid;
wire  [63:0]       lv_csr_resp_rdata;
wire               lv_csr_resp_err;

// Block under test
lv_fe_top #(
    .TAGE_NUM(TAGE_NUM),
    .CRIT_N  (CRIT_N)
) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lv_axi_arvalid         (lv_axi_arvalid),
    .lv_axi_arready         (lv_axi_arready),
    .lv_axi_arid            (lv_axi_arid),
    .lv_axi_araddr          (lv_axi_araddr),
    .lv_axi_arlen           (lv_axi_arlen),
    .lv_axi_arsize          (lv_axi_arsize),
    .lv_axi_arburst         (lv_axi_arburst),
    .lv_axi_arprot          (lv_axi_arprot),
    .lv_axi_rvalid          (lv_axi_rvalid),
    .lv_axi_rready          (lv_axi_rready),
    .lv_axi_rid             (lv_axi_rid),
    .lv_axi_rdata           (lv_axi_rdata),
    .lv_axi_rresp           (lv_axi_rresp),
    .lv_axi_rlast           (lv_axi_rlast),
    .lv_ptw_req_valid       (lv_ptw_req_valid),
    .lv_ptw_req_ready       (lv_ptw_req_ready),
    .lv_ptw_req_vaddr       (lv_ptw_req_vaddr),
    .lv_ptw_req_satp        (lv_ptw_req_satp),
    .lv_ptw_req_priv        (lv_ptw_req_priv),
    .lv_ptw_resp_valid      (lv_ptw_resp_valid),
    .lv_ptw_resp_ppn        (lv_ptw_resp_ppn),
    .lv_ptw_resp_level      (lv_ptw_resp_level),
    .lv_ptw_resp_perm       (lv_ptw_resp_perm),
    .lv_ptw_resp_pf         (lv_ptw_resp_pf),
    .lv_ptw_resp_af         (lv_ptw_resp_af),
    .lv_dis_valid           (lv_dis_valid),
    .lv_dis_ready           (lv_dis_ready),
    .lv_dis_slot_valid      (lv_dis_slot_valid),
    .lv_dis_pc              (lv_dis_pc),
    .lv_dis_insn            (lv_dis_insn),
    .lv_dis_rvc             (lv_dis_rvc),
    .lv_dis_fu              (lv_dis_fu),
    .lv_dis_op              (lv_dis_op),
    .lv_dis_imm             (lv_dis_imm),
    .lv_dis_use_imm         (lv_dis_use_imm),
    .lv_dis_src1_valid      (lv_dis_src1_valid),
    .lv_dis_src1_class      (lv_dis_src1_class),
    .lv_dis_src1_preg       (lv_dis_src1_preg),
    .lv_dis_src2_valid      (lv_dis_src2_valid),
    .lv_dis_src2_class      (lv_dis_src2_class),
    .lv_dis_src2_preg       (lv_dis_src2_preg),
    .lv_dis_src3_valid      (lv_dis_src3_valid),
    .lv_dis_src3_class      (lv_dis_src3_class),
    .lv_dis_src3_preg       (lv_dis_src3_preg),
    .lv_dis_dst_valid       (lv_dis_dst_valid),
    .lv_dis_dst_class       (lv_dis_dst_class),
    .lv_dis_dst_lreg        (lv_dis_dst_lreg),
    .lv_dis_dst_preg        (lv_dis_dst_preg),
    .lv_dis_dst_old         (lv_dis_dst_old),
    .lv_dis_cfi             (lv_dis_cfi),
    .lv_dis_br_slot         (lv_dis_br_slot),
    .lv_dis_pred_taken      (lv_dis_pred_taken),
    .lv_dis_pred_target     (lv_dis_pred_target),
    .lv_dis_ckpt_valid      (lv_dis_ckpt_valid),
    .lv_dis_ckpt            (lv_dis_ckpt),
    .lv_dis_tq_valid        (lv_dis_tq_valid),
    .lv_dis_tq_idx          (lv_dis_tq_idx),
    .lv_dis_blk_end         (lv_dis_blk_end),
    .lv_dis_flt             (lv_dis_flt),
    .lv_dis_tval            (lv_dis_tval),
    .lv_dis_role            (lv_dis_role),
    .lv_dis_gtag            (lv_dis_gtag),
    .lv_dis_path            (lv_dis_path),
    .lv_rgn_valid           (lv_rgn_valid),
    .lv_rgn_ready           (lv_rgn_ready),
    .lv_rgn_gtag            (lv_rgn_gtag),
    .lv_rgn_diverged        (lv_rgn_diverged),
    .lv_res_valid           (lv_res_valid),
    .lv_res_ckpt            (lv_res_ckpt),
    .lv_res_tq_idx          (lv_res_tq_idx),
    .lv_res_taken           (lv_res_taken),
    .lv_res_target          (lv_res_target),
    .lv_res_mispredict      (lv_res_mispredict),
    .lv_res_diverged        (lv_res_diverged),
    .lv_res_oldq            (lv_res_oldq),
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
    .lv_ret_dst_valid       (lv_ret_dst_valid),
    .lv_ret_dst_class       (lv_ret_dst_class),
    .lv_ret_dst_lreg        (lv_ret_dst_lreg),
    .lv_ret_dst_preg        (lv_ret_dst_preg),
    .lv_ret_dst_old         (lv_ret_dst_old),
    .lv_ret_false_path      (lv_ret_false_path),
    .lv_ret_role            (lv_ret_role),
    .lv_bred_valid          (lv_bred_valid),
    .lv_bred_kind           (lv_bred_kind),
    .lv_bred_target         (lv_bred_target),
    .lv_bred_priv           (lv_bred_priv),
    .lv_bred_satp           (lv_bred_satp),
    .lv_bred_sf_vaddr_valid (lv_bred_sf_vaddr_valid),
    .lv_bred_sf_vaddr       (lv_bred_sf_vaddr),
    .lv_bred_sf_asid_valid  (lv_bred_sf_asid_valid),
    .lv_bred_sf_asid        (lv_bred_sf_asid),
    .lv_csr_req_valid       (lv_csr_req_valid),
    .lv_csr_req_ready       (lv_csr_req_ready),
    .lv_csr_req_addr        (lv_csr_req_addr),
    .lv_csr_req_write       (lv_csr_req_write),
    .lv_csr_req_wdata       (lv_csr_req_wdata),
    .lv_csr_resp_valid      (lv_csr_resp_valid),
    .lv_csr_resp_rdata      (lv_csr_resp_rdata),
    .lv_csr_resp_err        (lv_csr_resp_err)
);
