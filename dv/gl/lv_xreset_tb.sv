// =============================================================================
// lv_xreset_tb.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module lv_xreset_tb #(
    parameter int CRIT_N   = 128,
    parameter int TAGE_NUM = 8
);

localparam int RESET_CYCLES = 16;
localparam int RUN_CYCLES   = 200;

logic clk;
logic rst_n;
int   unknown_count;
int   cycle;

`include "lv_fe_top_dut.svh"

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
