// =============================================================================
// prefetch_probe.sv : probes, fills in flight and line arrival times
// =============================================================================

module lv_prefetch_probe (
    clk,
    rst_n,
    lv_pf_valid,
    lv_pf_ready,
    lv_axi_arvalid,
    lv_axi_arready,
    lv_axi_rvalid,
    lv_axi_rready,
    lv_axi_rlast,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_pc
);

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_csr.vh"

localparam HALF_W = LV_CSR_DATA_W / 2;

input wire                        clk;
input wire                        rst_n;
input wire                        lv_pf_valid;
input wire                        lv_pf_ready;
input wire                        lv_axi_arvalid;
input wire                        lv_axi_arready;
input wire                        lv_axi_rvalid;
input wire                        lv_axi_rready;
input wire                        lv_axi_rlast;
input wire                        lv_dis_valid;
input wire                        lv_dis_ready;
input wire [LV_DISP_N-1:0]        lv_dis_slot_valid;
input wire [LV_DISP_N*LV_VA_W-1:0] lv_dis_pc;

longint unsigned cycle;
longint unsigned handshakes;
int              fills;
int              fills_peak;
reg [LV_VA_W-7:0] line_last;
bit              line_known;

// Counter value, with the carry that the high half takes a cycle late
function automatic longint unsigned prefetch_count();
    longint unsigned low;
    longint unsigned high;
    low  = u_csr.lv_csr_cnt_lo_q[LV_CSR_CNT_IC_PREFETCH*HALF_W+:HALF_W];
    high = u_csr.lv_csr_cnt_hi_q[LV_CSR_CNT_IC_PREFETCH*HALF_W+:HALF_W] +
           u_csr.lv_csr_cnt_cy_q[LV_CSR_CNT_IC_PREFETCH];
    return (high << HALF_W) + low;
endfunction

always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
        if (lv_pf_valid && lv_pf_ready)
            handshakes = handshakes + 1;

        // Bursts between their address and their last beat
        fills = fills + (lv_axi_arvalid && lv_axi_arready) - (lv_axi_rvalid && lv_axi_rready && lv_axi_rlast);
        if (fills > fills_peak)
            fills_peak = fills;

        // First dispatch from each new line
        if (lv_dis_valid && lv_dis_ready && lv_dis_slot_valid[0] &&
            (!line_known || lv_dis_pc[LV_VA_W-1:6] != line_last)) begin
            line_known = 1;
            line_last  = lv_dis_pc[LV_VA_W-1:6];
            $display("PROBE_LINE %0d %h", cycle, {lv_dis_pc[LV_VA_W-1:6], 6'd0});
        end
    end
end

final $display("PROBE_PF handshakes=%0d counter=%0d fills_peak=%0d", handshakes, prefetch_count(),
               fills_peak);

endmodule

bind lv_fe_top lv_prefetch_probe u_lv_prefetch_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_pf_valid      (lv_pf_valid),
    .lv_pf_ready      (lv_pf_ready),
    .lv_axi_arvalid   (lv_axi_arvalid),
    .lv_axi_arready   (lv_axi_arready),
    .lv_axi_rvalid    (lv_axi_rvalid),
    .lv_axi_rready    (lv_axi_rready),
    .lv_axi_rlast     (lv_axi_rlast),
    .lv_dis_valid     (lv_dis_valid),
    .lv_dis_ready     (lv_dis_ready),
    .lv_dis_slot_valid(lv_dis_slot_valid),
    .lv_dis_pc        (lv_dis_pc)
);
