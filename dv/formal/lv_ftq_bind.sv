// =============================================================================
// lv_ftq_bind.sv : FTQ proof checker binding
// =============================================================================

`default_nettype none

bind lv_ftq_core lv_ftq_formal #(
    .ENTRIES(LV_FTQ_N),
    .IDX_W  (LV_FTQ_IDX_W)
) u_ftq_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .head       (lv_head),
    .tail       (lv_tail),
    .fetch      (lv_fetch_ptr),
    .prefetch   (lv_pf_cand),
    .probe      (lv_pf_done),
    .keep       (lv_keep_ptr),
    .room       (lv_room_p0),
    .copy_busy  (lv_copy_busy),
    .copy_ptr   (lv_copy_ptr),
    .sent_p2    (u_store.lv_ptr_sent_p2),
    .sent_q     (lv_sent_p2),
    .part_tail  (lv_part_tail),
    .part_idx   (lv_part_idx),
    .live_p1    (lv_live_p1),
    .idx_p1     (lv_idx_p1),
    .live_p2    (lv_live_p2),
    .idx_p2     (lv_idx_p2),
    .issue_p0   (lv_bp_valid_p0),
    // Block fetches, leaving out the second fetch of a straddling block
    .fetch_valid(u_store.lv_blk_valid_f0),
    .fetch_ready(u_store.lv_blk_ready_f0),
    .release_cnt(lv_release),
    .r2_valid   (lv_r2_valid),
    .r2_blk_end (lv_r2_blk_end),
    .r2_idx     (lv_r2_ftq_idx),
    .flush_all  (lv_flush_all),
    .part_valid (lv_part_valid),
    .part_self  (lv_part_self),
    .pd_valid   (lv_pd_valid_f2),
    .pd_idx     (lv_pd_idx_f2)
);

`default_nettype wire
