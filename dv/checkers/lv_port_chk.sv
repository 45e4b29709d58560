// =============================================================================
// lv_port_chk.sv : port-rule assertions bound to the front end
// =============================================================================

module lv_port_chk (
    input wire              clk,
    input wire              rst_n,

    input wire              lv_axi_arvalid,
    input wire              lv_axi_arready,
    input wire [2:0]        lv_axi_arid,
    input wire [55:0]       lv_axi_araddr,
    input wire [7:0]        lv_axi_arlen,
    input wire [2:0]        lv_axi_arsize,
    input wire [1:0]        lv_axi_arburst,
    input wire [2:0]        lv_axi_arprot,
    input wire              lv_axi_rvalid,
    input wire              lv_axi_rready,
    input wire [2:0]        lv_axi_rid,
    input wire [127:0]      lv_axi_rdata,
    input wire [1:0]        lv_axi_rresp,
    input wire              lv_axi_rlast,

    input wire              lv_ptw_req_valid,
    input wire              lv_ptw_req_ready,
    input wire [63:0]       lv_ptw_req_vaddr,
    input wire [63:0]       lv_ptw_req_satp,
    input wire [1:0]        lv_ptw_req_priv,
    input wire              lv_ptw_resp_valid,

    input wire              lv_dis_valid,
    input wire              lv_dis_ready,
    input wire [5:0]        lv_dis_slot_valid,
    input wire [6*64-1:0]   lv_dis_pc,
    input wire [6*32-1:0]   lv_dis_insn,
    input wire [5:0]        lv_dis_rvc,
    input wire [6*4-1:0]    lv_dis_fu,
    input wire [6*6-1:0]    lv_dis_op,
    input wire [6*32-1:0]   lv_dis_imm,
    input wire [5:0]        lv_dis_use_imm,
    input wire [5:0]        lv_dis_src1_valid,
    input wire [5:0]        lv_dis_src1_class,
    input wire [6*8-1:0]    lv_dis_src1_preg,
    input wire [5:0]        lv_dis_src2_valid,
    input wire [5:0]        lv_dis_src2_class,
    input wire [6*8-1:0]    lv_dis_src2_preg,
    input wire [5:0]        lv_dis_src3_valid,
    input wire [5:0]        lv_dis_src3_class,
    input wire [6*8-1:0]    lv_dis_src3_preg,
    input wire [5:0]        lv_dis_dst_valid,
    input wire [5:0]        lv_dis_dst_class,
    input wire [6*5-1:0]    lv_dis_dst_lreg,
    input wire [6*8-1:0]    lv_dis_dst_preg,
    input wire [6*8-1:0]    lv_dis_dst_old,
    input wire [6*3-1:0]    lv_dis_cfi,
    input wire [6*2-1:0]    lv_dis_br_slot,
    input wire [5:0]        lv_dis_pred_taken,
    input wire [6*64-1:0]   lv_dis_pred_target,
    input wire [5:0]        lv_dis_ckpt_valid,
    input wire [6*4-1:0]    lv_dis_ckpt,
    input wire [5:0]        lv_dis_tq_valid,
    input wire [6*6-1:0]    lv_dis_tq_idx,
    input wire [5:0]        lv_dis_blk_end,
    input wire [6*2-1:0]    lv_dis_flt,
    input wire [6*64-1:0]   lv_dis_tval,
    input wire [6*2-1:0]    lv_dis_role,
    input wire [6*4-1:0]    lv_dis_gtag,
    input wire [5:0]        lv_dis_path,

    input wire              lv_rgn_valid,
    input wire              lv_rgn_ready,
    input wire [3:0]        lv_rgn_gtag,

    input wire [1:0]        lv_res_valid,
    input wire [2*4-1:0]    lv_res_ckpt,
    input wire [1:0]        lv_res_mispredict,
    input wire [1:0]        lv_res_diverged,

    input wire [5:0]        lv_ret_valid,

    input wire              lv_bred_valid,

    input wire              lv_csr_req_valid,
    input wire              lv_csr_req_ready,
    input wire              lv_csr_resp_valid
);

localparam int DISP_N     = 6;
localparam int CKPT_N     = 16;
localparam int SEQ_W      = 32;
localparam int GROUP_W    = 2100;

localparam bit [2:0] CFI_BR    = 3'd1;
localparam bit [2:0] CFI_JALR  = 3'd4;
localparam bit [2:0] CFI_ICALL = 3'd5;
localparam bit [2:0] CFI_RET   = 3'd6;
localparam bit [2:0] CFI_SWAP  = 3'd7;

localparam bit [1:0] ROLE_GUARD = 2'd1;

// =============================================================================
// Derived events
// =============================================================================

wire       lv_flush_res  = |(lv_res_valid & (lv_res_mispredict | lv_res_diverged));
wire       lv_flush      = lv_bred_valid | lv_flush_res;
wire       lv_dis_fire   = lv_dis_valid & lv_dis_ready & ~lv_flush;
wire       lv_ar_fire    = lv_axi_arvalid & lv_axi_arready;
wire       lv_r_fire     = lv_axi_rvalid & lv_axi_rready;
wire       lv_ptw_fire   = lv_ptw_req_valid & lv_ptw_req_ready;
wire [5:0] lv_dis_live   = lv_dis_slot_valid & {6{lv_dis_valid}};

// Whole group, for the stability rule
wire [GROUP_W-1:0] lv_dis_group = {
    lv_dis_slot_valid, lv_dis_pc, lv_dis_insn, lv_dis_rvc, lv_dis_fu, lv_dis_op, lv_dis_imm,
    lv_dis_use_imm, lv_dis_src1_valid, lv_dis_src1_class, lv_dis_src1_preg, lv_dis_src2_valid,
    lv_dis_src2_class, lv_dis_src2_preg, lv_dis_src3_valid, lv_dis_src3_class, lv_dis_src3_preg,
    lv_dis_dst_valid, lv_dis_dst_class, lv_dis_dst_lreg, lv_dis_dst_preg, lv_dis_dst_old,
    lv_dis_cfi, lv_dis_br_slot, lv_dis_pred_taken, lv_dis_pred_target, lv_dis_ckpt_valid,
    lv_dis_ckpt, lv_dis_tq_valid, lv_dis_tq_idx, lv_dis_blk_end, lv_dis_flt, lv_dis_tval,
    lv_dis_role, lv_dis_gtag, lv_dis_path};

// =============================================================================
// Tracking state
// =============================================================================

// AXI bursts outstanding per ID and beats seen
reg [7:0]   lv_axi_busy;
reg [2:0]   lv_axi_beats [0:7];

// Walk outstanding
reg         lv_ptw_busy;

// Live checkpoints with their dispatch order
reg [CKPT_N-1:0] lv_ckpt_live;
reg [SEQ_W-1:0]  lv_ckpt_seq [0:CKPT_N-1];
reg [SEQ_W-1:0]  lv_seq_next;

// Guards dispatched and still waiting for their region status
reg [CKPT_N-1:0] lv_rgn_owed;

// Control-register request accepted in the previous cycle
reg         lv_csr_fired;

// Oldest flushing resolution of the cycle
wire        lv_flush_slot = ~(lv_res_valid[0] & (lv_res_mispredict[0] | lv_res_diverged[0]));
wire [3:0]  lv_flush_ckpt = lv_res_ckpt[lv_flush_slot*4 +: 4];

always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
        lv_axi_busy  <= '0;
        lv_ptw_busy  <= 1'b0;
        lv_ckpt_live <= '0;
        lv_seq_next  <= '0;
        lv_rgn_owed  <= '0;
        lv_csr_fired <= 1'b0;
        for (int id = 0; id < 8; id++)
            lv_axi_beats[id] <= '0;
        for (int index = 0; index < CKPT_N; index++)
            lv_ckpt_seq[index] <= '0;
    end else begin
        // Bursts
        if (lv_r_fire) begin
            lv_axi_beats[lv_axi_rid] <= lv_axi_rlast ? 3'd0 : lv_axi_beats[lv_axi_rid] + 3'd1;
            if (lv_axi_rlast)
                lv_axi_busy[lv_axi_rid] <= 1'b0;
        end
        if (lv_ar_fire)
            lv_axi_busy[lv_axi_arid] <= 1'b1;

        // Walks
        if (lv_ptw_resp_valid)
            lv_ptw_busy <= 1'b0;
        if (lv_ptw_fire)
            lv_ptw_busy <= 1'b1;

        // Checkpoints: release, flush, then allocation by dispatch
        begin : checkpoints
            reg [CKPT_N-1:0] live;
            reg [SEQ_W-1:0]  seq;
            live = lv_ckpt_live;
            seq  = lv_seq_next;
            if (lv_bred_valid) begin
                live = '0;
            end else begin
                if (lv_flush_res)
                    for (int index = 0; index < CKPT_N; index++)
                        if (lv_ckpt_seq[index] > lv_ckpt_seq[lv_flush_ckpt])
                            live[index] = 1'b0;
                for (int slot = 0; slot < 2; slot++)
                    if (lv_res_valid[slot])
                        live[lv_res_ckpt[slot*4 +: 4]] = 1'b0;
            end
            if (lv_dis_fire)
                for (int slot = 0; slot < DISP_N; slot++)
                    if (lv_dis_slot_valid[slot] && lv_dis_ckpt_valid[slot]) begin
                        live[lv_dis_ckpt[slot*4 +: 4]] = 1'b1;
                        lv_ckpt_seq[lv_dis_ckpt[slot*4 +: 4]] <= seq;
                        seq = seq + 1'b1;
                    end
            lv_ckpt_live <= live;
            lv_seq_next  <= seq;
        end

        // Region status owed to each dispatched guard
        begin : regions
            reg [CKPT_N-1:0] owed;
            owed = lv_rgn_owed;
            if (lv_rgn_valid && lv_rgn_ready)
                owed[lv_rgn_gtag] = 1'b0;
            if (lv_dis_fire)
                for (int slot = 0; slot < DISP_N; slot++)
                    if (lv_dis_slot_valid[slot] && lv_dis_role[slot*2 +: 2] == ROLE_GUARD)
                        owed[lv_dis_ckpt[slot*4 +: 4]] = 1'b1;
            lv_rgn_owed <= owed;
        end

        lv_csr_fired <= lv_csr_req_valid & lv_csr_req_ready;
    end
end

// =============================================================================
// Reset
// =============================================================================

// No port offers or accepts a transfer while rst_n is low
a_reset_outputs_low: assert property (@(posedge clk)
    !rst_n |-> !lv_axi_arvalid && !lv_axi_rready && !lv_ptw_req_valid && !lv_dis_valid &&
               !lv_rgn_valid && !lv_csr_req_ready && !lv_csr_resp_valid)
    else $error("block offers or accepts a transfer during reset");

a_reset_inputs_low: assert property (@(posedge clk)
    !rst_n |-> !lv_axi_arready && !lv_axi_rvalid && !lv_ptw_req_ready && !lv_ptw_resp_valid &&
               !lv_dis_ready && !lv_rgn_ready && lv_res_valid == 2'b00 && lv_ret_valid == 6'b0 &&
               !lv_bred_valid && !lv_csr_req_valid)
    else $error("partner drives a port during reset");

a_controls_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({lv_axi_arvalid, lv_axi_rready, lv_ptw_req_valid, lv_dis_valid, lv_rgn_valid,
                 lv_csr_req_ready, lv_csr_resp_valid}))
    else $error("control output unknown after reset");

// =============================================================================
// AXI read
// =============================================================================

a_ar_known: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid |-> !$isunknown({lv_axi_arid, lv_axi_araddr, lv_axi_arlen, lv_axi_arsize,
                                    lv_axi_arburst, lv_axi_arprot}))
    else $error("AR payload unknown");

a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid && !lv_axi_arready |=>
        lv_axi_arvalid && $stable({lv_axi_arid, lv_axi_araddr, lv_axi_arlen, lv_axi_arsize,
                                   lv_axi_arburst, lv_axi_arprot}))
    else $error("AR request changed or withdrawn before arready");

a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_arvalid |-> lv_axi_arlen == 8'd3 && lv_axi_arsize == 3'd4 && lv_axi_arburst == 2'b01 &&
                       lv_axi_arprot == 3'b100 && lv_axi_araddr[5:0] == 6'd0)
    else $error("AR burst is not a four-beat INCR line fill");

a_ar_one_per_id: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ar_fire |-> !lv_axi_busy[lv_axi_arid])
    else $error("second burst on AXI ID %0d", lv_axi_arid);

a_r_expected: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_rvalid |-> lv_axi_busy[lv_axi_rid] && (lv_axi_rlast == (lv_axi_beats[lv_axi_rid] == 3'd3)))
    else $error("R beat on an idle ID or with a wrong rlast");

a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    lv_axi_rvalid && !lv_axi_rready |=>
        lv_axi_rvalid && $stable({lv_axi_rid, lv_axi_rdata, lv_axi_rresp, lv_axi_rlast}))
    else $error("R beat changed before rready");

// rready is low for at most one cycle in four. The antecedent names rst_n
// because rready is also low in reset, when the disable condition alone lets
// an attempt started in the last reset cycle run on.
a_rready_duty: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !lv_axi_rready |=> lv_axi_rready [*3])
    else $error("rready low twice within four cycles");

// =============================================================================
// Page-table walker
// =============================================================================

a_ptw_one_walk: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ptw_req_valid |-> !lv_ptw_busy || lv_ptw_resp_valid)
    else $error("walk request while a walk is outstanding");

a_ptw_resp_expected: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ptw_resp_valid |-> lv_ptw_busy)
    else $error("walk response without a request");

a_ptw_known: assert property (@(posedge clk) disable iff (!rst_n)
    lv_ptw_req_valid |-> !$isunknown({lv_ptw_req_vaddr, lv_ptw_req_satp, lv_ptw_req_priv}))
    else $error("walk request payload unknown");

// =============================================================================
// Dispatch
// =============================================================================

a_dis_stable: assert property (@(posedge clk) disable iff (!rst_n)
    lv_dis_valid && !lv_dis_ready && !lv_flush |=> lv_dis_valid && $stable(lv_dis_group))
    else $error("dispatch group changed before it transferred");

a_dis_contiguous: assert property (@(posedge clk) disable iff (!rst_n)
    lv_dis_valid |-> lv_dis_slot_valid != 6'd0 && (lv_dis_slot_valid & (lv_dis_slot_valid + 6'd1)) == 6'd0)
    else $error("dispatch slots %b are not contiguous from slot 0", lv_dis_slot_valid);

a_dis_one_ckpt: assert property (@(posedge clk) disable iff (!rst_n)
    lv_dis_valid |-> $onehot0(lv_dis_live & lv_dis_ckpt_valid))
    else $error("group holds more than one checkpointed micro-op");

a_dis_slots_known: assert property (@(posedge clk) disable iff (!rst_n)
    lv_dis_valid |-> !$isunknown(lv_dis_slot_valid))
    else $error("slot valid bits unknown");

// Rules for each slot
for (genvar slot = 0; slot < DISP_N; slot++) begin : g_slot
    wire [2:0] cfi = lv_dis_cfi[slot*3 +: 3];

    a_slot_known: assert property (@(posedge clk) disable iff (!rst_n)
        lv_dis_live[slot] |-> !$isunknown({lv_dis_pc[slot*64 +: 64], lv_dis_insn[slot*32 +: 32],
                                           lv_dis_fu[slot*4 +: 4], lv_dis_op[slot*6 +: 6],
                                           lv_dis_dst_valid[slot], lv_dis_ckpt_valid[slot],
                                           lv_dis_cfi[slot*3 +: 3], lv_dis_flt[slot*2 +: 2]}))
        else $error("slot %0d payload unknown", slot);

    a_slot_ckpt_cfi: assert property (@(posedge clk) disable iff (!rst_n)
        lv_dis_live[slot] && (cfi == CFI_BR || cfi == CFI_JALR || cfi == CFI_ICALL || cfi == CFI_RET ||
                              cfi == CFI_SWAP)
            |-> lv_dis_ckpt_valid[slot])
        else $error("slot %0d branch or JALR without a checkpoint", slot);

    a_slot_no_x0: assert property (@(posedge clk) disable iff (!rst_n)
        lv_dis_live[slot] && lv_dis_dst_valid[slot] && !lv_dis_dst_class[slot]
            |-> lv_dis_dst_lreg[slot*5 +: 5] != 5'd0)
        else $error("slot %0d writes integer x0", slot);

    a_slot_ckpt_free: assert property (@(posedge clk) disable iff (!rst_n)
        lv_dis_fire && lv_dis_slot_valid[slot] && lv_dis_ckpt_valid[slot]
            |-> !lv_ckpt_live[lv_dis_ckpt[slot*4 +: 4]])
        else $error("checkpoint %0d dispatched while still live", lv_dis_ckpt[slot*4 +: 4]);
end

// =============================================================================
// Resolution and retirement
// =============================================================================

// Slot 1 may name a checkpoint that slot 0 flushes in the same cycle
a_res0_live: assert property (@(posedge clk) disable iff (!rst_n)
    lv_res_valid[0] && !lv_bred_valid |-> lv_ckpt_live[lv_res_ckpt[3:0]])
    else $error("resolution of checkpoint %0d, which is not dispatched and unresolved", lv_res_ckpt[3:0]);

a_res1_live: assert property (@(posedge clk) disable iff (!rst_n)
    lv_res_valid[1] && !lv_bred_valid |-> lv_ckpt_live[lv_res_ckpt[7:4]])
    else $error("resolution of checkpoint %0d, which is not dispatched and unresolved", lv_res_ckpt[7:4]);

a_res_order: assert property (@(posedge clk) disable iff (!rst_n)
    lv_res_valid == 2'b11 && !lv_bred_valid
        |-> lv_res_ckpt[3:0] != lv_res_ckpt[7:4] &&
            lv_ckpt_seq[lv_res_ckpt[3:0]] < lv_ckpt_seq[lv_res_ckpt[7:4]])
    else $error("resolution slot 0 is not older than slot 1");

a_ret_contiguous: assert property (@(posedge clk) disable iff (!rst_n)
    (lv_ret_valid & (lv_ret_valid + 6'd1)) == 6'd0)
    else $error("retirement slots %b are not contiguous from slot 0", lv_ret_valid);

// =============================================================================
// Region status
// =============================================================================

// The guard tag is the guard's checkpoint index
a_rgn_owed: assert property (@(posedge clk) disable iff (!rst_n)
    lv_rgn_valid && lv_rgn_ready |-> lv_rgn_owed[lv_rgn_gtag])
    else $error("region status for guard tag %0d, which has no dispatched guard waiting", lv_rgn_gtag);

// =============================================================================
// Control registers
// =============================================================================

a_csr_response: assert property (@(posedge clk) disable iff (!rst_n)
    lv_csr_resp_valid == lv_csr_fired)
    else $error("control-register response not in the cycle after its request");

endmodule
