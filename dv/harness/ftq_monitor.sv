// =============================================================================
// ftq_monitor.sv : FTQ occupancy for the redirect classes
// =============================================================================

`default_nettype none

module lv_ftq_monitor (
    clk,
    rst_n,
    keep,
    tail
);

`include "lv_params.vh"

localparam PTR_W = LV_FTQ_IDX_W + 1;

input wire             clk;
input wire             rst_n;
input wire [PTR_W-1:0] keep;
input wire [PTR_W-1:0] tail;

import "DPI-C" function void lv_dpi_ftq_occupancy(input int entries);

int entries;

// Entries from the keep pointer to the tail, which the room check counts,
// sampled in the middle of the cycle so that the harness sees the value of
// the cycle that its next exchange closes
always @(negedge clk) begin
    if (rst_n) begin
        if (keep[PTR_W-1] == tail[PTR_W-1])
            entries = int'(tail[PTR_W-2:0]) - int'(keep[PTR_W-2:0]);
        else
            entries = LV_FTQ_N - int'(keep[PTR_W-2:0]) + int'(tail[PTR_W-2:0]);
        lv_dpi_ftq_occupancy(entries);
    end
end

endmodule

bind lv_ftq_core lv_ftq_monitor u_lv_ftq_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .keep (lv_keep_ptr),
    .tail (lv_tail)
);

`default_nettype wire
