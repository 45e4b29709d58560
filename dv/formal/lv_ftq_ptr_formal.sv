// =============================================================================
// lv_ftq_ptr_formal.sv : FTQ pointer-module proof harness
// =============================================================================

module lv_ftq_ptr_formal (
    input logic clk,
    input logic rst_n,

    // Prediction and redirects
    input logic       issue_p0,
    input logic       flush_all,
    input logic       part_valid,
    input logic       part_self,
    input logic [7:0] part_idx,
    input logic [7:0] part_tail,
    input logic [7:0] idx_p2,

    // Copy queue
    input logic       copy_busy,
    input logic [7:0] copy_ptr,

    // Rename, fetch and prefetch
    input logic [ 5:0] r2_valid,
    input logic [ 5:0] r2_blk_end,
    input logic [47:0] r2_idx,
    input logic        pf_hold,
    input logic        fetch_ready,
    input logic        pf_ready,
    input logic [63:0] rd_fetch_start,
    input logic [63:0] rd_pf_start,
    input logic [ 7:0] rd_pf_end
);

  `include "lv_params.vh"

  localparam IDX_W = LV_FTQ_IDX_W;
  localparam PTR_W = IDX_W + 1;

  wire [PTR_W-1:0] head;
  wire [PTR_W-1:0] tail;
  wire [PTR_W-1:0] fetch;
  wire [PTR_W-1:0] keep;
  wire [PTR_W-1:0] pf_cand;
  wire             room;
  wire             sent_p2;
  wire             pf_done;
  wire [      2:0] release_cnt;
  wire             fetch_valid;

  lv_ftq_ptr u_ptr (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_issue_p0      (issue_p0),
      .lv_bp_pc_p0      (rd_fetch_start[LV_VA_W-1:0]),
      .lv_idx_p2        (idx_p2[IDX_W-1:0]),
      .lv_flush_all     (flush_all),
      .lv_part_valid    (part_valid),
      .lv_part_tail     (part_tail[PTR_W-1:0]),
      .lv_part_self     (part_self),
      .lv_pf_hold       (pf_hold),
      .lv_copy_busy     (copy_busy),
      .lv_copy_ptr      (copy_ptr[PTR_W-1:0]),
      .lv_r2_valid      (r2_valid),
      .lv_r2_blk_end    (r2_blk_end),
      .lv_rd_fetch_start(rd_fetch_start[LV_VA_W-1:0]),
      .lv_rd_pf_start   (rd_pf_start[LV_VA_W-1:1]),
      .lv_rd_pf_end     (rd_pf_end[LV_FB_END_W-1:0]),
      .lv_head          (head),
      .lv_tail          (tail),
      .lv_fetch_ptr     (fetch),
      .lv_keep_ptr      (keep),
      .lv_room_p0       (room),
      .lv_sent_p2       (sent_p2),
      .lv_release       (release_cnt),
      .lv_pf_cand       (pf_cand),
      .lv_pf_done       (pf_done),
      .lv_fetch_valid_f0(fetch_valid),
      .lv_fetch_ready_f0(fetch_ready),
      .lv_fetch_pc_f0   (),
      .lv_fetch_idx_f0  (),
      .lv_pf_valid      (),
      .lv_pf_ready      (pf_ready),
      .lv_pf_vaddr      ()
  );

  lv_ftq_formal #(
      .ENTRIES(LV_FTQ_N),
      .IDX_W  (IDX_W),
      .INNER  (1)
  ) u_ftq_formal (
      .clk        (clk),
      .rst_n      (rst_n),
      .head       (head),
      .tail       (tail),
      .fetch      (fetch),
      .prefetch   (pf_cand),
      .probe      (pf_done),
      .keep       (keep),
      .room       (room),
      .copy_busy  (copy_busy),
      .copy_ptr   (copy_ptr[PTR_W-1:0]),
      .sent_p2    (sent_p2),
      .sent_q     (sent_p2),
      .part_tail  (part_tail[PTR_W-1:0]),
      .part_idx   (part_idx[IDX_W-1:0]),
      .live_p1    (1'b0),
      .idx_p1     ({IDX_W{1'b0}}),
      .live_p2    (1'b0),
      .idx_p2     (idx_p2[IDX_W-1:0]),
      .issue_p0   (issue_p0),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .release_cnt(release_cnt),
      .r2_valid   (r2_valid),
      .r2_blk_end (r2_blk_end),
      .r2_idx     (r2_idx[6*IDX_W-1:0]),
      .flush_all  (flush_all),
      .part_valid (part_valid),
      .part_self  (part_self),
      .pd_valid   (1'b0),
      .pd_idx     ({IDX_W{1'b0}})
  );

endmodule
