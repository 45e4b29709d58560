// =============================================================================
// lv_bpd_chk.sv : direction predictor write queues
// =============================================================================

`default_nettype none

// A full queue takes p0 except in the two cycles after a full flush, so it
// drains within three cycles
bind lv_bpd_tage lv_fifo_chk #(
    .NAME     ("tagged write queue"),
    .DEPTH    (WQ_N),
    .WIDTH    (LV_TAGE_IDX_W + WE_W + 2 * LV_TAGE_ENTRY_W + LV_FB_SLOTS),
    .CNT_W    (WQ_CNT_W),
    .FULL_WAIT(3)
) u_lv_wq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lv_clear    (1'b0),
    .lv_push     (lv_wq_push),
    .lv_push_data({lv_wq_set, lv_wq_we, lv_wq_entry0, lv_wq_entry1, lv_wq_u}),
    .lv_pop      (lv_wq_pop),
    .lv_pop_data ({
        lv_wq_set_q[lv_wq_head_q],
        lv_wq_we_q[lv_wq_head_q],
        lv_wq_entry0_q[lv_wq_head_q],
        lv_wq_entry1_q[lv_wq_head_q],
        lv_wq_u_q[lv_wq_head_q]
    }),
    .lv_count    (lv_wq_count_q),
    .lv_full     (lv_wq_full)
);

bind lv_bpd_bim lv_fifo_chk #(
    .NAME     ("bimodal write queue"),
    .DEPTH    (WQ_N),
    .WIDTH    (LV_BIM_IDX_W + SET_W),
    .CNT_W    (WQ_CNT_W),
    .FULL_WAIT(3)
) u_lv_wq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lv_clear    (1'b0),
    .lv_push     (lv_wq_push),
    .lv_push_data({lv_upd_idx, lv_upd_new}),
    .lv_pop      (lv_wq_pop),
    .lv_pop_data ({lv_wq_idx_q[lv_wq_head_q], lv_wq_ctr_q[lv_wq_head_q]}),
    .lv_count    (lv_wq_count_q),
    .lv_full     (lv_bim_full)
);

`default_nettype wire
