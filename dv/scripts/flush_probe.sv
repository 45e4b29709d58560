// =============================================================================
// flush_probe.sv : p2 guard conditions for the flush-cause analysis
// =============================================================================

module lv_flush_probe (
    clk,
    rst_n,
    lv_ret_valid,
    lv_ret_false_path
);

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_pred.vh"

input wire                clk;
input wire                rst_n;
input wire [LV_RET_N-1:0] lv_ret_valid;
input wire [LV_RET_N-1:0] lv_ret_false_path;

localparam ENTRIES = 32;

longint unsigned cycle;
integer          slot;
integer          entry;
reg [LV_SI_W-1:0] info;
reg [ENTRIES-1:0] select;
reg [LV_PRED_IDX_W-1:0] index;

// The count matches the cycle numbers of the harness trace
always @(posedge clk) begin
    cycle = cycle + 1;

    // False-path retirements, so that the window counts true-path instructions
    if (rst_n && |(lv_ret_valid & lv_ret_false_path))
        $display("PROBE_FP %0d %0d", cycle, $countones(lv_ret_valid & lv_ret_false_path));

    // Every conditional slot of a live p2 block
    if (rst_n && u_pred.u_rgn.lv_live_p2 && u_pred.u_rgn.lv_upd_p2) begin
        for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
            info   = u_pred.u_rgn.lv_slot_p2[slot*LV_SI_W+:LV_SI_W];
            select = u_pred.u_rgn.lv_sel_p2[slot*ENTRIES+:ENTRIES];
            index  = '0;
            for (entry = 0; entry < ENTRIES; entry = entry + 1)
                if (select[entry])
                    index = entry[LV_PRED_IDX_W-1:0];
            if (info[LV_SI_VALID] && info[LV_SI_CFI_HI:LV_SI_CFI_LO] == LV_CFI_BR)
                $display("PROBE_P2 %0d pc=%h slot=%0d hit=%0d guard=%0d final=%0d open=%0d whole=%0d ok=%0d conf=%0d allow=%0d thr=%0d before=%0d",
                         cycle,
                         u_pred.u_rgn.lv_pc_p2 + 2 * info[LV_SI_OFF_HI:LV_SI_OFF_LO],
                         slot,
                         u_pred.u_rgn.lv_hit_p2[slot],
                         slot == 0 ? u_pred.u_rgn.lv_g0 : u_pred.u_rgn.lv_g1,
                         u_pred.u_rgn.lv_final_p2,
                         u_pred.u_rgn.lv_open_q,
                         slot == 0 ? u_pred.u_rgn.lv_whole0 : u_pred.u_rgn.lv_whole1,
                         u_pred.u_match.lv_ok_p2[index],
                         u_pred.u_table.lv_tab_conf_q[index],
                         u_pred.lv_thr_allow[index],
                         u_thr.lv_thr_state_q[index*LV_THR_W+:LV_THR_W],
                         slot == 1 && (u_pred.u_rgn.lv_appl_p2[0] || u_pred.u_rgn.lv_end0));
        end
    end
end

endmodule

bind lv_fe_top lv_flush_probe u_lv_flush_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_ret_valid     (lv_ret_valid),
    .lv_ret_false_path(lv_ret_false_path)
);
