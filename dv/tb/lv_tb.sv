// =============================================================================
// lv_tb.sv : top-level testbench of the front end
// =============================================================================

`timescale 1ns / 1ps

module tb #(
    parameter int CRIT_N   = 128,
    parameter int TAGE_NUM = 8
);

// =============================================================================
// Harness entry points
// =============================================================================

import "DPI-C" function string lv_dpi_option_name(input int index);
import "DPI-C" function void   lv_dpi_option(input string name, input string value);
import "DPI-C" function int    lv_dpi_start();
import "DPI-C" function void   lv_dpi_gate_level();
import "DPI-C" function string lv_dpi_message();
import "DPI-C" function void   lv_dpi_begin(input bit rst_n, output bit rst_n_next);
import "DPI-C" function int    lv_dpi_step();

import "DPI-C" function void lv_dpi_dis_slot(
    input int     index,
    input bit     valid,
    input longint pc,
    input int     insn,
    input bit     rvc,
    input int     fu,
    input int     op,
    input int     imm,
    input bit     use_imm,
    input bit [2:0]  src_valid,
    input bit [2:0]  src_class,
    input bit [23:0] src_preg,
    input bit     dst_valid,
    input bit     dst_class,
    input int     dst_lreg,
    input int     dst_preg,
    input int     dst_old,
    input int     cfi,
    input int     br_slot,
    input bit     pred_taken,
    input longint pred_target,
    input bit     ckpt_valid,
    input int     ckpt,
    input bit     tq_valid,
    input int     tq_idx,
    input bit     blk_end,
    input int     flt,
    input longint tval,
    input int     role,
    input int     gtag,
    input bit     path);

import "DPI-C" function void lv_dpi_dis(
    input bit valid,
    input bit rgn_valid,
    input int rgn_gtag,
    input bit rgn_diverged);

import "DPI-C" function void lv_dpi_axi(
    input bit     arvalid,
    input int     arid,
    input longint araddr,
    input int     arlen,
    input int     arsize,
    input int     arburst,
    input int     arprot,
    input bit     rready);

import "DPI-C" function void lv_dpi_ptw(
    input bit     req_valid,
    input longint vaddr,
    input longint satp,
    input int     priv);

import "DPI-C" function void lv_dpi_csr(
    input bit req_ready,
    input bit resp_valid,
    input bit resp_err,
    input longint resp_rdata);

import "DPI-C" function void lv_dpi_get_axi(
    output bit         arready,
    output bit         rvalid,
    output int         rid,
    output bit [127:0] rdata,
    output int         rresp,
    output bit         rlast);

import "DPI-C" function void lv_dpi_get_ptw(
    output bit     req_ready,
    output bit     resp_valid,
    output longint ppn,
    output int     level,
    output int     perm,
    output bit     pf,
    output bit     af);

import "DPI-C" function void lv_dpi_get_be(
    output bit     dis_ready,
    output bit     rgn_ready,
    output bit     bred_valid,
    output int     kind,
    output longint target,
    output int     priv,
    output longint satp,
    output bit     sf_vaddr_valid,
    output longint sf_vaddr,
    output bit     sf_asid_valid,
    output int     sf_asid);

import "DPI-C" function void lv_dpi_get_res(
    input  int     index,
    output bit     valid,
    output int     ckpt,
    output int     tq_idx,
    output bit     taken,
    output longint target,
    output bit     mispredict,
    output bit     diverged,
    output bit     oldq);

import "DPI-C" function void lv_dpi_get_ret(
    input  int     index,
    output bit     valid,
    output bit     tq_valid,
    output int     tq_idx,
    output bit     blk_end,
    output longint pc,
    output bit     rvc,
    output int     cfi,
    output int     br_slot,
    output bit     taken,
    output longint target,
    output bit     dst_valid,
    output bit     dst_class,
    output int     dst_lreg,
    output int     dst_preg,
    output int     dst_old,
    output bit     false_path,
    output int     role);

import "DPI-C" function void lv_dpi_get_csr(
    output bit     valid,
    output int     addr,
    output bit     write,
    output longint wdata);

localparam real HALF_PERIOD = 1.25;
localparam int  DISP_N      = 6;
localparam int  RES_N       = 2;
localparam int  RET_N       = 6;

// =============================================================================
// Clock and reset
// =============================================================================

// The clock starts high so that the first falling edge asserts reset with a
// real transition before the first rising edge
reg clk   = 1'b1;
reg rst_n = 1'b1;

always #(HALF_PERIOD) clk = ~clk;

// Reset asserts at the falling edge and releases at the rising edge
reg lv_rst_assert  = 1'b1;
reg lv_rst_release = 1'b0;

always @(posedge clk or negedge clk) begin
    if (clk) begin
        if (lv_rst_release)
            rst_n <= 1'b1;
    end else if (lv_rst_assert) begin
        rst_n <= 1'b0;
    end
end

// =============================================================================
// Block under test
// =============================================================================

`include "lv_fe_top_dut.svh"

// Handshake outputs of the partners, registered at the rising edge
reg                 lv_axi_arready_q;
reg                 lv_axi_rvalid_q;
reg                 lv_ptw_req_ready_q;
reg                 lv_ptw_resp_valid_q;
reg                 lv_dis_ready_q;
reg                 lv_rgn_ready_q;
reg  [1:0]          lv_res_valid_q;
reg  [5:0]          lv_ret_valid_q;
reg                 lv_bred_valid_q;
reg                 lv_csr_req_valid_q;

// Partners share rst_n, so their valid and ready outputs drop with it at once
assign lv_axi_arready    = rst_n & lv_axi_arready_q;
assign lv_axi_rvalid     = rst_n & lv_axi_rvalid_q;
assign lv_ptw_req_ready  = rst_n & lv_ptw_req_ready_q;
assign lv_ptw_resp_valid = rst_n & lv_ptw_resp_valid_q;
assign lv_dis_ready      = rst_n & lv_dis_ready_q;
assign lv_rgn_ready      = rst_n & lv_rgn_ready_q;
assign lv_res_valid      = {2{rst_n}} & lv_res_valid_q;
assign lv_ret_valid      = {6{rst_n}} & lv_ret_valid_q;
assign lv_bred_valid     = rst_n & lv_bred_valid_q;
assign lv_csr_req_valid  = rst_n & lv_csr_req_valid_q;

initial begin
    lv_axi_arready_q    = 1'b0;
    lv_axi_rvalid_q     = 1'b0;
    lv_ptw_req_ready_q  = 1'b0;
    lv_ptw_resp_valid_q = 1'b0;
    lv_dis_ready_q      = 1'b0;
    lv_rgn_ready_q      = 1'b0;
    lv_res_valid_q      = '0;
    lv_ret_valid_q      = '0;
    lv_bred_valid_q     = 1'b0;
    lv_csr_req_valid_q  = 1'b0;
end

// =============================================================================
// Start
// =============================================================================

string lv_test_name = "unnamed";
int    lv_status    = 0;

initial begin : start
    string name;
    string value;

    for (int index = 0; ; index++) begin
        name = lv_dpi_option_name(index);
        if (name == "")
            break;
        if ($value$plusargs({name, "=%s"}, value))
            lv_dpi_option(name, value);
    end
    void'($value$plusargs("test=%s", lv_test_name));

    // A netlist has no observation points for the transaction-level model
`ifdef LV_GATE_LEVEL
    lv_dpi_gate_level();
`endif

    lv_status = lv_dpi_start();
    if (lv_status != 0)
        finish_test(lv_status);
end

task automatic finish_test(input int status);
    if (status == 1) begin
        $display("PASS %s", lv_test_name);
        $finish;
    end else begin
        $display("FAIL %s: %s", lv_test_name, lv_dpi_message());
        $fatal(1, "test %s failed", lv_test_name);
    end
endtask

// =============================================================================
// Cycle exchange with the harness
// =============================================================================

// Outputs are sampled before the edge and partner outputs are written with
// nonblocking assignments, so the block sees them from the next cycle on
always @(posedge clk) begin : exchange
    bit         rst_next;
    bit         flag [0:7];
    int         number [0:7];
    longint     wide [0:2];
    bit [127:0] data;

    lv_dpi_begin(rst_n, rst_next);
    lv_rst_assert  <= rst_n & ~rst_next;
    lv_rst_release <= ~rst_n & rst_next;

    // Block outputs of the cycle that ends
    for (int slot = 0; slot < DISP_N; slot++)
        lv_dpi_dis_slot(slot, lv_dis_slot_valid[slot], lv_dis_pc[slot*64 +: 64], lv_dis_insn[slot*32 +: 32],
                        lv_dis_rvc[slot], int'(lv_dis_fu[slot*4 +: 4]), int'(lv_dis_op[slot*6 +: 6]),
                        lv_dis_imm[slot*32 +: 32], lv_dis_use_imm[slot],
                        {lv_dis_src3_valid[slot], lv_dis_src2_valid[slot], lv_dis_src1_valid[slot]},
                        {lv_dis_src3_class[slot], lv_dis_src2_class[slot], lv_dis_src1_class[slot]},
                        {lv_dis_src3_preg[slot*8 +: 8], lv_dis_src2_preg[slot*8 +: 8], lv_dis_src1_preg[slot*8 +: 8]},
                        lv_dis_dst_valid[slot], lv_dis_dst_class[slot], int'(lv_dis_dst_lreg[slot*5 +: 5]),
                        int'(lv_dis_dst_preg[slot*8 +: 8]), int'(lv_dis_dst_old[slot*8 +: 8]),
                        int'(lv_dis_cfi[slot*3 +: 3]), int'(lv_dis_br_slot[slot*2 +: 2]),
                        lv_dis_pred_taken[slot], lv_dis_pred_target[slot*64 +: 64],
                        lv_dis_ckpt_valid[slot], int'(lv_dis_ckpt[slot*4 +: 4]),
                        lv_dis_tq_valid[slot], int'(lv_dis_tq_idx[slot*6 +: 6]), lv_dis_blk_end[slot],
                        int'(lv_dis_flt[slot*2 +: 2]), lv_dis_tval[slot*64 +: 64],
                        int'(lv_dis_role[slot*2 +: 2]), int'(lv_dis_gtag[slot*4 +: 4]), lv_dis_path[slot]);
    lv_dpi_dis(lv_dis_valid, lv_rgn_valid, int'(lv_rgn_gtag), lv_rgn_diverged);
    lv_dpi_axi(lv_axi_arvalid, int'(lv_axi_arid), longint'(lv_axi_araddr), int'(lv_axi_arlen),
               int'(lv_axi_arsize), int'(lv_axi_arburst), int'(lv_axi_arprot), lv_axi_rready);
    lv_dpi_ptw(lv_ptw_req_valid, lv_ptw_req_vaddr, lv_ptw_req_satp, int'(lv_ptw_req_priv));
    lv_dpi_csr(lv_csr_req_ready, lv_csr_resp_valid, lv_csr_resp_err, lv_csr_resp_rdata);

    lv_status = lv_dpi_step();

    // Partner outputs of the next cycle
    lv_dpi_get_axi(flag[0], flag[1], number[0], data, number[1], flag[2]);
    lv_axi_arready_q <= flag[0];
    lv_axi_rvalid_q  <= flag[1];
    lv_axi_rid       <= number[0][2:0];
    lv_axi_rdata     <= data;
    lv_axi_rresp     <= number[1][1:0];
    lv_axi_rlast     <= flag[2];

    lv_dpi_get_ptw(flag[0], flag[1], wide[0], number[0], number[1], flag[2], flag[3]);
    lv_ptw_req_ready_q  <= flag[0];
    lv_ptw_resp_valid_q <= flag[1];
    lv_ptw_resp_ppn     <= wide[0][43:0];
    lv_ptw_resp_level   <= number[0][1:0];
    lv_ptw_resp_perm    <= number[1][7:0];
    lv_ptw_resp_pf      <= flag[2];
    lv_ptw_resp_af      <= flag[3];

    lv_dpi_get_be(flag[0], flag[1], flag[2], number[0], wide[0], number[1], wide[1], flag[3],
                  wide[2], flag[4], number[2]);
    lv_dis_ready_q         <= flag[0];
    lv_rgn_ready_q         <= flag[1];
    lv_bred_valid_q        <= flag[2];
    lv_bred_kind           <= number[0][2:0];
    lv_bred_priv           <= number[1][1:0];
    lv_bred_sf_vaddr_valid <= flag[3];
    lv_bred_sf_asid_valid  <= flag[4];
    lv_bred_sf_asid        <= number[2][15:0];
    lv_bred_target         <= wide[0];
    lv_bred_satp           <= wide[1];
    lv_bred_sf_vaddr       <= wide[2];

    for (int slot = 0; slot < RES_N; slot++) begin
        lv_dpi_get_res(slot, flag[0], number[0], number[1], flag[1], wide[0], flag[2], flag[3], flag[4]);
        lv_res_valid_q[slot]          <= flag[0];
        lv_res_ckpt[slot*4 +: 4]      <= number[0][3:0];
        lv_res_tq_idx[slot*6 +: 6]    <= number[1][5:0];
        lv_res_taken[slot]            <= flag[1];
        lv_res_target[slot*64 +: 64]  <= wide[0];
        lv_res_mispredict[slot]       <= flag[2];
        lv_res_diverged[slot]         <= flag[3];
        lv_res_oldq[slot]             <= flag[4];
    end

    for (int slot = 0; slot < RET_N; slot++) begin
        lv_dpi_get_ret(slot, flag[0], flag[1], number[0], flag[2], wide[0], flag[3], number[1], number[2],
                       flag[4], wide[1], flag[5], flag[6], number[3], number[4], number[5], flag[7],
                       number[6]);
        lv_ret_valid_q[slot]          <= flag[0];
        lv_ret_tq_valid[slot]         <= flag[1];
        lv_ret_tq_idx[slot*6 +: 6]    <= number[0][5:0];
        lv_ret_blk_end[slot]          <= flag[2];
        lv_ret_pc[slot*64 +: 64]      <= wide[0];
        lv_ret_rvc[slot]              <= flag[3];
        lv_ret_cfi[slot*3 +: 3]       <= number[1][2:0];
        lv_ret_br_slot[slot*2 +: 2]   <= number[2][1:0];
        lv_ret_taken[slot]            <= flag[4];
        lv_ret_target[slot*64 +: 64]  <= wide[1];
        lv_ret_dst_valid[slot]        <= flag[5];
        lv_ret_dst_class[slot]        <= flag[6];
        lv_ret_dst_lreg[slot*5 +: 5]  <= number[3][4:0];
        lv_ret_dst_preg[slot*8 +: 8]  <= number[4][7:0];
        lv_ret_dst_old[slot*8 +: 8]   <= number[5][7:0];
        lv_ret_false_path[slot]       <= flag[7];
        lv_ret_role[slot*2 +: 2]      <= number[6][1:0];
    end

    lv_dpi_get_csr(flag[0], number[0], flag[1], wide[0]);
    lv_csr_req_valid_q <= flag[0];
    lv_csr_req_addr    <= number[0][11:0];
    lv_csr_req_write   <= flag[1];
    lv_csr_req_wdata   <= wide[0];

    if (lv_status != 0)
        finish_test(lv_status);
end

endmodule

bind lv_fe_top lv_port_chk u_lv_port_chk (.*);
