// =============================================================================
// lv_xreset_tb.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module lv_xreset_tb;

localparam int RESET_CYCLES = 16;
localparam int RUN_CYCLES   = 200;

logic            clk;
logic            rst_n;
logic            lv_axi_arvalid;
logic            lv_axi_arready;
logic [2:0]      lv_axi_arid;
logic [55:0]     lv_axi_araddr;
logic [7:0]      lv_axi_arlen;
logic [2:0]      lv_axi_arsize;
logic [1:0]      lv_axi_arburst;
logic [2:0]      lv_axi_arprot;
logic            lv_axi_rvalid;
logic            lv_axi_rready;
logic [2:0]      lv_axi_rid;
logic [127:0]    lv_axi_rdata;
logic [1:0]      lv_axi_rresp;
logic            lv_axi_rlast;
logic            lv_ptw_req_valid;
logic            lv_ptw_req_ready;
logic [63:0]     lv_ptw_req_vaddr;
logic [63:0]     lv_ptw_req_satp;
logic [1:0]      lv_ptw_req_priv;
logic            lv_ptw_resp_valid;
logic [43:0]     lv_ptw_resp_ppn;
logic [1:0]      lv_ptw_resp_level;
logic [7:0]      lv_ptw_resp_perm;
logic            lv_ptw_resp_pf;
logic            lv_ptw_resp_af;
logic            lv_dis_valid;
logic            lv_dis_ready;
logic [5:0]      lv_dis_slot_valid;
logic [6*64-1:0] lv_dis_pc;
logic [6*32-1:0] lv_dis_insn;
logic [5:0]      lv_dis_rvc;
logic [6*4-1:0]  lv_dis_fu;
logic [6*6-1:0]  lv_dis_op;
logic [6*32-1:0] lv_dis_imm;
logic [5:0]      lv_dis_use_imm;
logic [5:0]      lv_dis_src1_valid;
logic [5:0]      lv_dis_src1_class;
logic [6*8-1:0]  lv_dis_src1_preg;
logic [5:0]      lv_dis_src2_valid;
logic [5:0]      lv_dis_src2_class;
logic [6*8-1:0]  lv_dis_src2_preg;
logic [5:0]      lv_dis_src3_valid;
logic [5:0]      lv_dis_src3_class;
logic [6*8-1:0]  lv_dis_src3_preg;
logic [5:0]      lv_dis_dst_valid;
logic [5:0]      lv_dis_dst_class;
logic [6*5-1:0]  lv_dis_dst_lreg;
logic [6*8-1:0]  lv_dis_dst_preg;
logic [6*8-1:0]  lv_dis_dst_old;
logic [6*3-1:0]  lv_dis_cfi;
logic [6*2-1:0]  lv_dis_br_slot;
logic [5:0]      lv_dis_pred_taken;
logic [6*64-1:0] lv_dis_pred_target;
logic [5:0]      lv_dis_ckpt_valid;
logic [6*4-1:0]  lv_dis_ckpt;
logic [5:0]      lv_dis_tq_valid;
logic [6*6-1:0]  lv_dis_tq_idx;
logic [5:0]      lv_dis_blk_end;
logic [6*2-1:0]  lv_dis_flt;
logic [6*64-1:0] lv_dis_tval;
logic [6*2-1:0]  lv_dis_role;
logic [6*4-1:0]  lv_dis_gtag;
logic [5:0]      lv_dis_path;
logic            lv_rgn_valid;
logic            lv_rgn_ready;
logic [3:0]      lv_rgn_gtag;
logic            lv_rgn_diverged;
logic [1:0]      lv_res_valid;
logic [2*4-1:0]  lv_res_ckpt;
logic [2*6-1:0]  lv_res_tq_idx;
logic [1:0]      lv_res_taken;
logic [2*64-1:0] lv_res_target;
logic [1:0]      lv_res_mispredict;
logic [1:0]      lv_res_diverged;
logic [1:0]      lv_res_oldq;
logic [5:0]      lv_ret_valid;
logic [5:0]      lv_ret_tq_valid;
logic [6*6-1:0]  lv_ret_tq_idx;
logic [5:0]      lv_ret_blk_end;
logic [6*64-1:0] lv_ret_pc;
logic [5:0]      lv_ret_rvc;
logic [6*3-1:0]  lv_ret_cfi;
logic [6*2-1:0]  lv_ret_br_slot;
logic [5:0]      lv_ret_taken;
logic [6*64-1:0] lv_ret_target;
logic [5:0]      lv_ret_dst_valid;
logic [5:0]      lv_ret_dst_class;
logic [6*5-1:0]  lv_ret_dst_lreg;
logic [6*8-1:0]  lv_ret_dst_preg;
logic [6*8-1:0]  lv_ret_dst_old;
logic [5:0]      lv_ret_false_path;
logic [6*2-1:0]  lv_ret_role;
logic            lv_bred_valid;
logic [2:0]      lv_bred_kind;
logic [63:0]     lv_bred_target;
logic [1:0]      lv_bred_priv;
logic [63:0]     lv_bred_satp;
logic            lv_bred_sf_vaddr_valid;
logic [63:0]     lv_bred_sf_vaddr;
logic            lv_bred_sf_asid_valid;
logic [15:0]     lv_bred_sf_asid;
logic            lv_csr_req_valid;
logic            lv_csr_req_ready;
logic [11:0]     lv_csr_req_addr;
logic            lv_csr_req_write;
logic [63:0]     lv_csr_req_wdata;
logic            lv_csr_resp_valid;
logic [63:0]     lv_csr_resp_rdata;
logic            lv_csr_resp_err;

int unknown_count;
int cycle;

lv_fe_top u_dut (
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

// Clock
initial clk = 1'b0;
always #1.25 clk = ~clk;

// Idle inputs, with the back end and the walker ready
initial begin
    lv_axi_arready         = '0;
    lv_axi_rvalid          = '0;
    lv_axi_rid             = '0;
    lv_axi_rdata           = '0;
    lv_axi_rresp           = '0;
    lv_axi_rlast           = '0;
    lv_ptw_req_ready       = 1'b1;
    lv_ptw_resp_valid      = '0;
    lv_ptw_resp_ppn        = '0;
    lv_ptw_resp_level      = '0;
    lv_ptw_resp_perm       = '0;
    lv_ptw_resp_pf         = '0;
    lv_ptw_resp_af         = '0;
    lv_dis_ready           = 1'b1;
    lv_rgn_ready           = 1'b1;
    lv_res_valid           = '0;
    lv_res_ckpt            = '0;
    lv_res_tq_idx          = '0;
    lv_res_taken           = '0;
    lv_res_target          = '0;
    lv_res_mispredict      = '0;
    lv_res_diverged        = '0;
    lv_res_oldq            = '0;
    lv_ret_valid           = '0;
    lv_ret_tq_valid        = '0;
    lv_ret_tq_idx          = '0;
    lv_ret_blk_end         = '0;
    lv_ret_pc              = '0;
    lv_ret_rvc             = '0;
    lv_ret_cfi             = '0;
    lv_ret_br_slot         = '0;
    lv_ret_taken           = '0;
    lv_ret_target          = '0;
    lv_ret_dst_valid       = '0;
    lv_ret_dst_class       = '0;
    lv_ret_dst_lreg        = '0;
    lv_ret_dst_preg        = '0;
    lv_ret_dst_old         = '0;
    lv_ret_false_path      = '0;
    lv_ret_role            = '0;
    lv_bred_valid          = '0;
    lv_bred_kind           = '0;
    lv_bred_target         = '0;
    lv_bred_priv           = '0;
    lv_bred_satp           = '0;
    lv_bred_sf_vaddr_valid = '0;
    lv_bred_sf_vaddr       = '0;
    lv_bred_sf_asid_valid  = '0;
    lv_bred_sf_asid        = '0;
    lv_csr_req_valid       = '0;
    lv_csr_req_addr        = '0;
    lv_csr_req_write       = '0;
    lv_csr_req_wdata       = '0;
end

task automatic check(input string name, input logic [5:0] value);
    if ($isunknown(value)) begin
        unknown_count++;
        if (unknown_count <= 20)
            $display("cycle %0d: %s is unknown (%b)", cycle, name, value);
    end
endtask

// Every handshake output must be known from the second reset cycle on, so that no
// request leaves the block before its state is set
always @(negedge clk) begin
    if (cycle >= 2) begin
    check("lv_axi_arvalid", lv_axi_arvalid);
    check("lv_axi_rready", lv_axi_rready);
    check("lv_ptw_req_valid", lv_ptw_req_valid);
    check("lv_dis_valid", lv_dis_valid);
    check("lv_dis_slot_valid", lv_dis_slot_valid);
    check("lv_rgn_valid", lv_rgn_valid);
    check("lv_csr_req_ready", lv_csr_req_ready);
    check("lv_csr_resp_valid", lv_csr_resp_valid);
    end
end

initial begin
    unknown_count = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    repeat (RESET_CYCLES) begin
        @(posedge clk);
        cycle++;
    end
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
        @(posedge clk);
        cycle++;
    end
    if (unknown_count != 0)
        $error("xreset: %0d unknown control outputs", unknown_count);
    else
        $display("xreset: PASS, every control output known over %0d cycles", cycle - 2);
    $finish;
end

endmodule
