// =============================================================================
// bp_probe.sv : direction of every trained conditional slot
// =============================================================================

module lv_bp_probe (
    clk,
    rst_n,
    lv_ret_valid,
    lv_ret_false_path,
    lv_blk_live_p2,
    lv_blk_upd_p2,
    lv_blk_idx_p2,
    lv_blk_taken_p2,
    lv_blk_tslot_p2,
    lv_blk_final_p2,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_tq_new,
    lv_r2_tq_idx,
    lv_pred_trn_valid,
    lv_pred_trn_pc,
    lv_pred_trn_slot,
    lv_pred_trn_cond,
    lv_pred_trn_taken
);

`include "lv_params.vh"
`include "lv_uop.vh"

input wire clk;
input wire rst_n;
input wire [LV_RET_N-1:0] lv_ret_valid;
input wire [LV_RET_N-1:0] lv_ret_false_path;
input wire lv_blk_live_p2;
input wire lv_blk_upd_p2;
input wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_p2;
input wire lv_blk_taken_p2;
input wire lv_blk_tslot_p2;
input wire lv_blk_final_p2;
input wire [LV_DISP_N-1:0] lv_r2_valid;
input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
input wire [LV_DISP_N-1:0] lv_r2_tq_new;
input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;
input wire lv_pred_trn_valid;
input wire [LV_VA_W-1:0] lv_pred_trn_pc;
input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_pred_trn_slot;
input wire [LV_FB_SLOTS-1:0] lv_pred_trn_cond;
input wire [LV_FB_SLOTS-1:0] lv_pred_trn_taken;

// Block state in p2, kept by FTQ index and moved to the training-queue index
// at rename
longint unsigned   cycle;
longint unsigned   retired;
longint unsigned   ftq_p2_cycle[0:LV_FTQ_N-1];
reg [1:0]          ftq_used[0:LV_FTQ_N-1];
reg [1:0]          ftq_final[0:LV_FTQ_N-1];
reg                ftq_kept[0:LV_FTQ_N-1];
longint unsigned   tq_p2_cycle[0:LV_TQ_N-1];
reg [1:0]          tq_used[0:LV_TQ_N-1];
reg [1:0]          tq_final[0:LV_TQ_N-1];
reg                tq_kept[0:LV_TQ_N-1];
reg                train_q;
reg [LV_TQ_IDX_W-1:0] train_tq;
integer            slot;
integer            index;
integer            tq_index;

always @(posedge clk) begin
    cycle = cycle + 1;

    // True-path instructions, as the measured window counts them
    if (rst_n) retired = retired + $countones(lv_ret_valid & ~lv_ret_false_path);

    // Direction each slot was fetched with, and the final direction of the predictor
    if (rst_n && lv_blk_live_p2 && lv_blk_upd_p2) begin
        index = lv_blk_idx_p2;
        ftq_p2_cycle[index] = cycle;
        ftq_used[index]     = {lv_blk_taken_p2 && lv_blk_tslot_p2, lv_blk_taken_p2 && !lv_blk_tslot_p2};
        ftq_final[index]    = u_bpd.lv_bpd_taken_p2;
        ftq_kept[index]     = !lv_blk_final_p2;
    end

    if (rst_n) begin
        for (slot = 0; slot < LV_DISP_N; slot = slot + 1) begin
            if (lv_r2_valid[slot] && lv_r2_tq_new[slot]) begin
                index    = lv_r2_ftq_idx[slot*LV_FTQ_IDX_W+:LV_FTQ_IDX_W];
                tq_index = lv_r2_tq_idx[slot*LV_TQ_IDX_W+:LV_TQ_IDX_W];
                tq_p2_cycle[tq_index] = ftq_p2_cycle[index];
                tq_used[tq_index]     = ftq_used[index];
                tq_final[tq_index]    = ftq_final[index];
                tq_kept[tq_index]     = ftq_kept[index];
            end
        end
    end

    // The training output register is loaded one cycle after the head is read
    if (rst_n && train_q && lv_pred_trn_valid)
        $display("PROBE_BP %0d ret=%0d p2=%0d pc=%h slot=%h cond=%b taken=%b used=%b final=%b kept=%0d meta=%h",
                 cycle, retired, tq_p2_cycle[train_tq], lv_pred_trn_pc, lv_pred_trn_slot, lv_pred_trn_cond,
                 lv_pred_trn_taken, tq_used[train_tq], tq_final[train_tq], tq_kept[train_tq],
                 u_ftq.u_tq.lv_r_bpd_meta_q);
    train_q  = rst_n && u_ftq.u_tq.lv_load && u_ftq.u_tq.lv_s1_ok_q &&
        (u_ftq.u_tq.lv_s1_cond_q != {LV_FB_SLOTS{1'b0}});
    train_tq = u_ftq.u_tq.lv_head_idx;
end

endmodule

bind lv_fe_top lv_bp_probe u_lv_bp_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_ret_valid     (lv_ret_valid),
    .lv_ret_false_path(lv_ret_false_path),
    .lv_blk_live_p2   (lv_blk_live_p2),
    .lv_blk_upd_p2    (lv_blk_upd_p2),
    .lv_blk_idx_p2    (lv_blk_idx_p2),
    .lv_blk_taken_p2  (lv_blk_taken_p2),
    .lv_blk_tslot_p2  (lv_blk_tslot_p2),
    .lv_blk_final_p2  (lv_blk_final_p2),
    .lv_r2_valid      (lv_r2_valid),
    .lv_r2_ftq_idx    (lv_r2_ftq_idx),
    .lv_r2_tq_new     (lv_r2_tq_new),
    .lv_r2_tq_idx     (lv_r2_tq_idx),
    .lv_pred_trn_valid(lv_pred_trn_valid),
    .lv_pred_trn_pc   (lv_pred_trn_pc),
    .lv_pred_trn_slot (lv_pred_trn_slot),
    .lv_pred_trn_cond (lv_pred_trn_cond),
    .lv_pred_trn_taken(lv_pred_trn_taken)
);
