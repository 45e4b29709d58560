// =============================================================================
// pd_monitor.sv : predecode redirects for the performance monitor
// =============================================================================

`default_nettype none

module lv_pd_monitor (
    input wire        clk,
    input wire        rst_n,
    input wire        lv_flush_all,
    input wire        lv_pd_valid_f2,
    input wire [63:0] lv_pd_target_f2,
    input wire        lv_pd_straddle_f2
);

import "DPI-C" function void lv_dpi_pd_redirect(
    input bit      probe,
    input bit      straddle,
    input longint  target);

reg primed;
reg straddle_q;

// The report reaches the FTQ one cycle after the check that raised it
always @(posedge clk) begin
    straddle_q <= lv_pd_straddle_f2;
end

// The FTQ drops a redirect raised in a flush cycle, so it is not counted
always @(posedge clk) begin
    if (!rst_n) begin
        primed <= 1'b0;
    end else begin
        if (!primed)
            lv_dpi_pd_redirect(1'b1, 1'b0, 64'd0);
        if (lv_pd_valid_f2 && !lv_flush_all)
            lv_dpi_pd_redirect(1'b0, straddle_q, longint'(lv_pd_target_f2));
        primed <= 1'b1;
    end
end

endmodule

bind lv_fe_top lv_pd_monitor u_lv_pd_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_flush_all   (lv_flush_all),
    .lv_pd_valid_f2 (lv_pd_valid_f2),
    .lv_pd_target_f2(lv_pd_target_f2),
    // The reported instruction straddles: cut in its own block, reported
    // after the join, or cut because the rest of its block did not follow
    .lv_pd_straddle_f2(u_align.lv_cut_f2 || (u_align.lv_join_f2 && u_align.u_f2.lv_cause_f2[0]) ||
                       (|(u_align.u_f2.lv_cause_f2 & u_align.u_f2.lv_split_f2)))
);

`default_nettype wire
