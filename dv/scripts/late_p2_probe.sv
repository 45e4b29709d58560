// =============================================================================
// late_p2_probe.sv : blocks that the aligner takes in their p2 cycle
// =============================================================================

module lv_late_p2_probe (
    clk,
    rst_n
);

`include "lv_params.vh"

input wire clk;
input wire rst_n;

longint unsigned takes;
longint unsigned cuts;

// A take in the block's own p2 cycle, and those where p2 ends the block
// earlier than the prediction that the aligner read
always @(posedge clk) begin
    if (rst_n && u_align.lv_al_take_f1 && u_align.lv_fix_valid_p2 &&
        u_align.lv_fix_idx_p2 == u_align.lv_ic_idx_f1) begin
        takes = takes + 1;
        if (u_align.lv_fix_end_p2 < u_align.lv_fbi_end_f1)
            cuts = cuts + 1;
    end
end

final $display("PROBE_LATE_P2 takes=%0d cuts=%0d", takes, cuts);

endmodule

bind lv_fe_top lv_late_p2_probe u_lv_late_p2_probe (
    .clk  (clk),
    .rst_n(rst_n)
);
