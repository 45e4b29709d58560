// =============================================================================
// cover_monitor.sv : cover events from observation points in the block
// =============================================================================

module lv_cover_monitor (
    input wire clk,
    input wire rst_n
);

`include "lv_pred.vh"

import "DPI-C" function void lv_dpi_cover_obs(
    input int point,
    input int value);

localparam ENTRIES        = 32;
localparam POINT_ADOPT    = 30;
localparam POINT_THROTTLE = 31;
localparam PROBE_PRESENT  = 32'hffff;

reg [ENTRIES*LV_THR_W-1:0] state_seen;
reg                        primed;
integer                    entry;

// Throttle state moves, from lv_thr_state_q one cycle apart
always @(posedge clk) begin
    if (!rst_n) begin
        primed <= 1'b0;
    end else begin
        if (primed) begin
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                if (u_thr.lv_thr_state_q[entry*LV_THR_W+:LV_THR_W] != state_seen[entry*LV_THR_W+:LV_THR_W])
                    lv_dpi_cover_obs(POINT_THROTTLE,
                                     int'(state_seen[entry*LV_THR_W+:LV_THR_W]) * 8 +
                                     int'(u_thr.lv_thr_state_q[entry*LV_THR_W+:LV_THR_W]));
            end
        end
        if (!primed) begin
            lv_dpi_cover_obs(POINT_THROTTLE, PROBE_PRESENT);
            lv_dpi_cover_obs(POINT_ADOPT, PROBE_PRESENT);
        end
        state_seen <= u_thr.lv_thr_state_q;
        primed     <= 1'b1;
    end
end

// Jumper adoption in f2, from the predecode redirect at the lv_pred ports.
// A redirect in a flush cycle is dropped, so it is not counted.
always @(posedge clk) begin
    if (rst_n && u_pred.lv_pd_valid_f2 && u_pred.lv_pd_jumper_f2 && !u_pred.lv_flush_all)
        lv_dpi_cover_obs(POINT_ADOPT, 0);
end

endmodule

bind lv_fe_top lv_cover_monitor u_lv_cover_monitor (
    .clk  (clk),
    .rst_n(rst_n)
);
