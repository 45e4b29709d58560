// =============================================================================
// lv_icache_chk.sv : port-rule assertions bound to the icache
// =============================================================================

`default_nettype none

module lv_icache_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         lv_fetch_valid_f0,
    input wire         lv_fetch_ready_f0,
    input wire [63:0]  lv_fetch_pc_f0,
    input wire         lv_pf_valid,
    input wire         lv_pf_ready,
    input wire [63:0]  lv_pf_vaddr,
    input wire         lv_flush_all,
    input wire [47:0]  lv_flush_mask,
    input wire         lv_tlb_req_valid_f0,
    input wire [63:0]  lv_tlb_req_vaddr_f0,
    input wire         lv_tlb_req_pf_f0,
    input wire         lv_tlb_resp_valid_f1,
    input wire         lv_ic_valid_f1,
    input wire         lv_ic_ready_f1,
    input wire [63:0]  lv_ic_pc_f1,
    input wire [5:0]   lv_ic_idx_f1,
    input wire [255:0] lv_ic_data_f1,
    input wire [1:0]   lv_ic_flt_f1,
    input wire [3:0]   lv_ic_flt_hw_f1,
    input wire         lv_axi_arvalid,
    input wire         lv_axi_arready,
    input wire [2:0]   lv_axi_arid,
    input wire [55:0]  lv_axi_araddr,
    input wire [7:0]   lv_axi_arlen,
    input wire [2:0]   lv_axi_arsize,
    input wire [1:0]   lv_axi_arburst,
    input wire [2:0]   lv_axi_arprot,
    input wire         lv_axi_rvalid,
    input wire         lv_axi_rready,
    input wire [2:0]   lv_axi_rid,
    input wire         lv_axi_rlast,
    input wire         lv_head_valid_q,
    input wire [1:0]   lv_head_state_q,
    input wire         lv_head_tlb_q,
    input wire         lv_probe_valid_q,
    input wire         lv_ppn_held_q
);

// =============================================================================
// Outstanding bursts by ID and the last flush mask
// =============================================================================

reg [7:0] lv_chk_busy;
reg [2:0] lv_chk_since_reset;
reg [47:0] lv_chk_mask_q;
reg        lv_chk_named_q;

always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
        lv_chk_busy        <= 8'd0;
        lv_chk_since_reset <= 3'd0;
        lv_chk_mask_q      <= 48'd0;
        lv_chk_named_q     <= 1'b0;
    end else begin
        lv_chk_mask_q  <= lv_flush_mask;
        lv_chk_named_q <= lv_ic_idx_f1 < 6'd48 && lv_flush_mask[lv_ic_idx_f1];
        if (lv_chk_since_reset != 3'd7) lv_chk_since_reset <= lv_chk_since_reset + 3'd1;
        if (lv_axi_arvalid && lv_axi_arready) lv_chk_busy[lv_axi_arid] <= 1'b1;
        if (lv_axi_rvalid && lv_axi_rready && lv_axi_rlast) lv_chk_busy[lv_axi_rid] <= 1'b0;
    end
end

// =============================================================================
// Reset
// =============================================================================

// Sampled on the clock so that a reset edge inside a cycle is seen once it is settled
a_reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !lv_axi_arvalid && !lv_axi_rready && !lv_fetch_ready_f0 && !lv_pf_ready &&
               !lv_ic_valid_f1 && !lv_tlb_req_valid_f0)
    else $error("icache output active while rst_n is low");

a_reset_first: assert property (@(posedge clk)
    rst_n && $past(!rst_n) |-> !lv_fetch_ready_f0 && !lv_pf_ready)
    else $error("ready high in the first cycle after reset");

a_known_ctrl: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({lv_axi_arvalid, lv_axi_rready, lv_fetch_ready_f0, lv_pf_ready,
                 lv_ic_valid_f1, lv_tlb_req_valid_f0}))
    else $error("icache control output unknown");

// =============================================================================
// AXI read address
// =============================================================================

a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid |-> lv_axi_arlen == 8'd3 && lv_axi_arsize == 3'd4 &&
                       lv_axi_arburst == 2'b01 && lv_axi_araddr[5:0] == 6'd0 &&
                       lv_axi_arprot == 3'b100)
    else $error("AR burst shape: len %0d size %0d burst %0d addr %h prot %b",
                lv_axi_arlen, lv_axi_arsize, lv_axi_arburst, lv_axi_araddr, lv_axi_arprot);

a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid && !lv_axi_arready |=>
        lv_axi_arvalid && $stable(lv_axi_arid) && $stable(lv_axi_araddr))
    else $error("AR request withdrawn or changed before arready");

a_ar_one_per_id: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid |-> !lv_chk_busy[lv_axi_arid])
    else $error("AR on ID %0d with a burst outstanding", lv_axi_arid);

a_r_known_id: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_rvalid |-> lv_chk_busy[lv_axi_rid])
    else $error("R beat on ID %0d with no burst outstanding (slave model)", lv_axi_rid);

// =============================================================================
// AXI read data ready
// =============================================================================

a_rready_duty: assert property (@(posedge clk) disable iff (!rst_n)
    !lv_axi_rready && lv_chk_since_reset >= 3'd3 |->
        $past(lv_axi_rready, 1) && $past(lv_axi_rready, 2) && $past(lv_axi_rready, 3))
    else $error("rready low for more than one cycle in four");

// =============================================================================
// Fetch output
// =============================================================================

// An offered block stays unchanged until taken or dropped by a flush. A
// partial flush drops it one cycle after its mask.
a_f1_hold: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ic_valid_f1 && !lv_ic_ready_f1 && !lv_flush_all |=>
        lv_flush_all || lv_chk_named_q ||
        (lv_ic_valid_f1 && $stable(lv_ic_pc_f1) && $stable(lv_ic_idx_f1) &&
         $stable(lv_ic_flt_f1) && $stable(lv_ic_flt_hw_f1) && $stable(lv_ic_data_f1)))
    else $error("f1 block changed before it was taken");

a_f1_no_flushed: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ic_valid_f1 |-> !lv_flush_all && (lv_ic_idx_f1 >= 6'd48 || !lv_chk_mask_q[lv_ic_idx_f1]))
    else $error("block offered with lv_flush_all or after the flush mask that drops it");

// =============================================================================
// ITLB requests
// =============================================================================

a_tlb_req_accept: assert property (@(posedge clk) disable iff (!rst_n)
    lv_tlb_req_valid_f0 == ((lv_fetch_valid_f0 && lv_fetch_ready_f0) ||
                            (lv_pf_valid && lv_pf_ready)))
    else $error("ITLB request without an accepted fetch or probe, or the reverse");

a_tlb_req_fetch: assert property (@(posedge clk) disable iff (!rst_n)
    lv_fetch_valid_f0 && lv_fetch_ready_f0 |->
        !lv_tlb_req_pf_f0 && lv_tlb_req_vaddr_f0 == lv_fetch_pc_f0)
    else $error("ITLB request does not carry the accepted fetch");

a_tlb_req_probe: assert property (@(posedge clk) disable iff (!rst_n)
    lv_pf_valid && lv_pf_ready |->
        lv_tlb_req_pf_f0 && lv_tlb_req_vaddr_f0[63:12] == lv_pf_vaddr[63:12])
    else $error("ITLB request does not carry the accepted probe");

// =============================================================================
// f0 slot after a flush
// =============================================================================

// No install may take the f0 slot in the two cycles after a flush. In the second
// the fetch is ready when the first one has its ITLB answer.
a_flush_slot1: assert property (@(posedge clk) disable iff (!rst_n)
    lv_flush_all ##1 lv_fetch_valid_f0 |-> lv_fetch_ready_f0)
    else $error("fetch refused in the first cycle after lv_flush_all");

a_flush_slot2: assert property (@(posedge clk) disable iff (!rst_n)
    lv_flush_all ##1
    (lv_fetch_valid_f0 && lv_fetch_ready_f0 && !lv_flush_all && lv_flush_mask == '0) ##1
    (lv_fetch_valid_f0 && lv_tlb_resp_valid_f1) |-> lv_fetch_ready_f0)
    else $error("fetch refused in the second cycle after lv_flush_all");

// =============================================================================
// Probe lookup
// =============================================================================

// The tag compare and the buffer match serve one lookup per cycle, and the
// compare takes the head's kept answer exactly when the head holds one
a_probe_alone: assert property (@(posedge clk) disable iff (!rst_n)
    lv_probe_valid_q |-> !(lv_head_valid_q && lv_head_state_q == 2'd0))
    else $error("probe looked up together with the head");

a_ppn_held: assert property (@(posedge clk) disable iff (!rst_n)
    lv_head_valid_q && lv_head_state_q == 2'd0 |-> lv_ppn_held_q == lv_head_tlb_q)
    else $error("head looked up with the wrong translation select");

endmodule

bind lv_icache lv_icache_chk u_lv_icache_chk (.*);

`default_nettype wire
