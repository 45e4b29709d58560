// =============================================================================
// lv_ftq_store.v : FTQ entries, pointers, predecode rewrite and repair
// =============================================================================

module lv_ftq_store (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_ras_ckpt_p2,
    lv_ras_fix_valid,
    lv_ras_fix_ckpt,
    lv_ras_fix_push,
    lv_ras_fix_pop,
    lv_ras_fix_addr,
    lv_pred_noshift_p2,
    lv_bpd_hist_p2,
    lv_hist_fix_valid,
    lv_hist_fix_state,
    lv_hist_fix_shift,
    lv_hist_fix_bits,
    lv_hist_fix_path_valid,
    lv_hist_fix_path_tgt,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_pf_valid,
    lv_pf_ready,
    lv_pf_vaddr,
    lv_flush_all,
    lv_flush_ckpt,
    lv_al_take_f1,
    lv_al_idx_f1,
    lv_fbi_end_f1,
    lv_fbi_taken_f1,
    lv_fbi_tslot_f1,
    lv_fbi_target_f1,
    lv_fbi_slot_f1,
    lv_pd_idx_f2,
    lv_pd_off_f2,
    lv_pd_rvc_f2,
    lv_pd_cfi_f2,
    lv_pd_target_f2,
    lv_r2_valid,
    lv_r2_ftq_idx,
    lv_r2_blk_end,
    lv_r2_ckpt_valid,
    lv_r2_ckpt,
    lv_r2_pc,
    lv_r2_rvc,
    lv_r2_cfi,
    lv_r2_role,
    lv_bred_valid,
    lv_tail,
    lv_fetch_ptr,
    lv_pf_cand,
    lv_keep_ptr,
    lv_release,
    lv_pf_done,
    lv_head,
    lv_live_p1,
    lv_live_p2,
    lv_idx_p1,
    lv_idx_p2,
    lv_pd_win,
    lv_res_win,
    lv_res_win_taken,
    lv_res_win_target,
    lv_part_valid,
    lv_part_tail,
    lv_part_self,
    lv_pf_hold,
    lv_room_p0,
    lv_sent_p2,
    lv_rd_info_p2,
    lv_p0_end,
    lv_p0_taken,
    lv_p0_tslot,
    lv_p0_target,
    lv_p0_slot,
    lv_p0_straddle,
    lv_p1_end,
    lv_p1_taken,
    lv_p1_tslot,
    lv_p1_target,
    lv_p1_slot,
    lv_p2_end,
    lv_p2_taken,
    lv_p2_tslot,
    lv_p2_target,
    lv_p2_shift,
    lv_copy_busy,
    lv_copy_idx,
    lv_copy_ptr,
    lv_rd_copy_start,
    lv_rd_copy_slot,
    lv_rd_copy_fixed,
    lv_rd_copy_tslot,
    lv_rd_copy_target
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
  localparam PTR_W = LV_FTQ_IDX_W + 1;
  localparam CNT_W = 3;

  input wire clk;
  input wire rst_n;

  // Prediction pipeline
  input wire lv_bp_valid_p0;
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  // Return stack repair and committed copy
  output wire lv_ras_fix_valid;
  output wire [LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  output wire lv_ras_fix_push;
  output wire lv_ras_fix_pop;
  output wire [LV_VA_W-1:0] lv_ras_fix_addr;

  // Direction predictor
  input wire [LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  input wire [LV_HIST_W-1:0] lv_bpd_hist_p2;
  output wire lv_hist_fix_valid;
  output wire [LV_HIST_W-1:0] lv_hist_fix_state;
  output wire [LV_HIST_SHIFT_W-1:0] lv_hist_fix_shift;
  output wire [LV_FB_SLOTS:0] lv_hist_fix_bits;
  output wire lv_hist_fix_path_valid;
  output wire [LV_VA_W-1:0] lv_hist_fix_path_tgt;

  // Fetch and prefetch
  output wire lv_fetch_valid_f0;
  input wire lv_fetch_ready_f0;
  output wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  output wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  output wire lv_pf_valid;
  input wire lv_pf_ready;
  output wire [LV_VA_W-1:0] lv_pf_vaddr;

  // Flush
  input wire lv_flush_all;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Aligner
  input wire lv_al_take_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  output wire [LV_FB_END_W-1:0] lv_fbi_end_f1;
  output wire lv_fbi_taken_f1;
  output wire lv_fbi_tslot_f1;
  output wire [LV_VA_W-1:0] lv_fbi_target_f1;
  output wire [SLOTS_W-1:0] lv_fbi_slot_f1;
  input wire [LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  input wire [LV_FB_HW_W-1:0] lv_pd_off_f2;
  input wire lv_pd_rvc_f2;
  input wire [LV_CFI_W-1:0] lv_pd_cfi_f2;
  input wire [LV_VA_W-1:0] lv_pd_target_f2;

  // Rename
  input wire [LV_DISP_N-1:0] lv_r2_valid;
  input wire [LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  input wire [LV_DISP_N-1:0] lv_r2_blk_end;
  input wire [LV_DISP_N-1:0] lv_r2_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_r2_pc;
  input wire [LV_DISP_N-1:0] lv_r2_rvc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_r2_cfi;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_r2_role;

  // Back end
  input wire lv_bred_valid;

  // Prediction pipeline and redirects
  output wire [PTR_W-1:0] lv_tail;
  output wire [PTR_W-1:0] lv_head;
  input wire lv_live_p1;
  input wire lv_live_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p1;
  input wire [LV_FTQ_IDX_W-1:0] lv_idx_p2;
  input wire lv_pd_win;
  input wire lv_res_win;
  input wire lv_res_win_taken;
  input wire [LV_VA_W-1:0] lv_res_win_target;
  input wire lv_part_valid;
  input wire [PTR_W-1:0] lv_part_tail;
  input wire lv_part_self;
  input wire lv_pf_hold;
  output wire lv_room_p0;
  output wire lv_sent_p2;
  output wire lv_rd_info_p2;
  input wire [LV_FB_END_W-1:0] lv_p0_end;
  input wire lv_p0_taken;
  input wire lv_p0_tslot;
  input wire [LV_VA_W-1:0] lv_p0_target;
  input wire [SLOTS_W-1:0] lv_p0_slot;
  input wire lv_p0_straddle;
  input wire [LV_FB_END_W-1:0] lv_p1_end;
  input wire lv_p1_taken;
  input wire lv_p1_tslot;
  input wire [LV_VA_W-1:0] lv_p1_target;
  input wire [SLOTS_W-1:0] lv_p1_slot;
  input wire [LV_FB_END_W-1:0] lv_p2_end;
  input wire lv_p2_taken;
  input wire lv_p2_tslot;
  input wire [LV_VA_W-1:0] lv_p2_target;
  input wire [LV_FB_SLOTS-1:0] lv_p2_shift;

  // Training queue
  input wire lv_copy_busy;
  input wire [LV_FTQ_IDX_W-1:0] lv_copy_idx;
  input wire [PTR_W-1:0] lv_copy_ptr;
  output wire [LV_VA_W-1:0] lv_rd_copy_start;
  output wire [SLOTS_W-1:0] lv_rd_copy_slot;
  output wire lv_rd_copy_fixed;
  output wire [LV_FB_SLOTS-1:0] lv_rd_copy_tslot;
  output wire [LV_VA_W-1:0] lv_rd_copy_target;

  // Pointer state read by the bound proof checker
  output wire [PTR_W-1:0] lv_fetch_ptr;
  output wire [PTR_W-1:0] lv_pf_cand;
  output wire [PTR_W-1:0] lv_keep_ptr;
  output wire [CNT_W-1:0] lv_release;
  output wire lv_pf_done;

  `include "lv_ftq_ptr.vh"

  // ===========================================================================
  // Predecode rewrite
  // ===========================================================================

  wire [LV_FB_SLOTS-1:0] lv_pd_noshift;
  wire [LV_FB_END_W-1:0] lv_pd_end;
  wire lv_pd_taken;
  wire lv_pd_tslot;
  wire [SLOTS_W-1:0] lv_pd_slot;
  wire [LV_FB_SLOTS-1:0] lv_pd_shift;
  wire [LV_FB_SLOTS-1:0] lv_pd_fix_cond;
  wire lv_pd_fix_own;
  wire lv_pd_fix_path_valid;
  wire lv_pd_ras_push;
  wire lv_pd_ras_pop;
  wire [SLOTS_W-1:0] lv_rd_pd_slot;
  wire [LV_FB_SLOTS-1:0] lv_rd_pd_noshift;

  lv_ftq_pd u_pd (
      .lv_pd_slot_old      (lv_rd_pd_slot),
      .lv_pd_noshift_old   (lv_rd_pd_noshift),
      .lv_pd_off_f2        (lv_pd_off_f2),
      .lv_pd_rvc_f2        (lv_pd_rvc_f2),
      .lv_pd_cfi_f2        (lv_pd_cfi_f2),
      .lv_pd_end           (lv_pd_end),
      .lv_pd_taken         (lv_pd_taken),
      .lv_pd_tslot         (lv_pd_tslot),
      .lv_pd_slot          (lv_pd_slot),
      .lv_pd_shift         (lv_pd_shift),
      .lv_pd_noshift       (lv_pd_noshift),
      .lv_pd_fix_cond      (lv_pd_fix_cond),
      .lv_pd_fix_own       (lv_pd_fix_own),
      .lv_pd_fix_path_valid(lv_pd_fix_path_valid),
      .lv_pd_ras_push      (lv_pd_ras_push),
      .lv_pd_ras_pop       (lv_pd_ras_pop)
  );

  // ===========================================================================
  // Entries
  // ===========================================================================

  wire [LV_VA_W-1:0] lv_rd_fetch_start;
  wire [LV_FB_END_W-1:0] lv_rd_fetch_end;
  wire [LV_VA_W-1:1] lv_rd_pf_start;
  wire [LV_FB_END_W-1:0] lv_rd_pf_end;
  wire lv_snap_valid;
  wire [LV_FTQ_IDX_W-1:0] lv_snap_ftq;
  wire [LV_CKPT_IDX_W-1:0] lv_snap_ckpt;
  wire [LV_VA_W-1:0] lv_snap_pc;
  wire lv_snap_rvc;
  wire [LV_CFI_W-1:0] lv_snap_cfi;
  wire [1:0] lv_snap_older;
  wire lv_snap_guard;
  wire [LV_FTQ_IDX_W-1:0] lv_fix_idx;
  wire [LV_VA_W-1:0] lv_rd_fix_start;

  lv_ftq_entry u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_issue_p0      (lv_bp_valid_p0),
      .lv_alloc_idx_p0  (lv_tail[LV_FTQ_IDX_W-1:0]),
      .lv_bp_pc_p0      (lv_bp_pc_p0),
      .lv_p0_end        (lv_p0_end),
      .lv_p0_taken      (lv_p0_taken),
      .lv_p0_tslot      (lv_p0_tslot),
      .lv_p0_target     (lv_p0_target),
      .lv_p0_slot       (lv_p0_slot),
      .lv_live_p1       (lv_live_p1),
      .lv_idx_p1        (lv_idx_p1),
      .lv_p1_end        (lv_p1_end),
      .lv_p1_taken      (lv_p1_taken),
      .lv_p1_tslot      (lv_p1_tslot),
      .lv_p1_target     (lv_p1_target),
      .lv_p1_slot       (lv_p1_slot),
      .lv_live_p2       (lv_live_p2),
      .lv_idx_p2        (lv_idx_p2),
      .lv_p2_end        (lv_p2_end),
      .lv_p2_taken      (lv_p2_taken),
      .lv_p2_tslot      (lv_p2_tslot),
      .lv_p2_target     (lv_p2_target),
      .lv_p2_shift      (lv_p2_shift),
      .lv_p2_noshift    (lv_pred_noshift_p2),
      .lv_pd_win        (lv_pd_win),
      .lv_pd_idx_f2     (lv_pd_idx_f2),
      .lv_pd_end        (lv_pd_end),
      .lv_pd_taken      (lv_pd_taken),
      .lv_pd_tslot      (lv_pd_tslot),
      .lv_pd_target_f2  (lv_pd_target_f2),
      .lv_pd_slot       (lv_pd_slot),
      .lv_pd_shift      (lv_pd_shift),
      .lv_pd_noshift    (lv_pd_noshift),
      .lv_al_take_f1    (lv_al_take_f1),
      .lv_al_idx_f1     (lv_al_idx_f1),
      .lv_fetch_idx     (lv_fetch_ptr[LV_FTQ_IDX_W-1:0]),
      .lv_pf_idx        (lv_pf_cand[LV_FTQ_IDX_W-1:0]),
      .lv_copy_idx      (lv_copy_idx),
      .lv_fix_idx       (lv_fix_idx),
      .lv_flush_all     (lv_flush_all),
      .lv_r2_valid      (lv_r2_valid),
      .lv_r2_ftq_idx    (lv_r2_ftq_idx),
      .lv_r2_ckpt_valid (lv_r2_ckpt_valid),
      .lv_r2_ckpt       (lv_r2_ckpt),
      .lv_r2_pc         (lv_r2_pc),
      .lv_r2_rvc        (lv_r2_rvc),
      .lv_r2_cfi        (lv_r2_cfi),
      .lv_r2_role       (lv_r2_role),
      .lv_rd_pd_slot    (lv_rd_pd_slot),
      .lv_rd_pd_noshift (lv_rd_pd_noshift),
      .lv_rd_fetch_start(lv_rd_fetch_start),
      .lv_rd_fetch_end  (lv_rd_fetch_end),
      .lv_rd_pf_start   (lv_rd_pf_start),
      .lv_rd_pf_end     (lv_rd_pf_end),
      .lv_rd_copy_start (lv_rd_copy_start),
      .lv_rd_copy_slot  (lv_rd_copy_slot),
      .lv_rd_copy_fixed (lv_rd_copy_fixed),
      .lv_rd_copy_tslot (lv_rd_copy_tslot),
      .lv_rd_copy_target(lv_rd_copy_target),
      .lv_rd_fix_start  (lv_rd_fix_start),
      .lv_rd_info_p2    (lv_rd_info_p2),
      .lv_fbi_end_f1    (lv_fbi_end_f1),
      .lv_fbi_taken_f1  (lv_fbi_taken_f1),
      .lv_fbi_tslot_f1  (lv_fbi_tslot_f1),
      .lv_fbi_target_f1 (lv_fbi_target_f1),
      .lv_fbi_slot_f1   (lv_fbi_slot_f1),
      .lv_snap_valid    (lv_snap_valid),
      .lv_snap_ftq      (lv_snap_ftq),
      .lv_snap_ckpt     (lv_snap_ckpt),
      .lv_snap_pc       (lv_snap_pc),
      .lv_snap_rvc      (lv_snap_rvc),
      .lv_snap_cfi      (lv_snap_cfi),
      .lv_snap_older    (lv_snap_older),
      .lv_snap_guard    (lv_snap_guard)
  );

  // ===========================================================================
  // Pointers, fetch and prefetch
  // ===========================================================================

  wire lv_blk_valid_f0;
  wire lv_blk_ready_f0;
  wire [LV_VA_W-1:0] lv_blk_pc_f0;
  wire [LV_FTQ_IDX_W-1:0] lv_blk_idx_f0;

  // Pointer compare behind the p2 sent flop, read by the bound proof checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire lv_ptr_sent_p2;
  /* verilator lint_on UNUSEDSIGNAL */

  lv_ftq_ptr u_ptr (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_issue_p0      (lv_bp_valid_p0),
      .lv_bp_pc_p0      (lv_bp_pc_p0),
      .lv_idx_p2        (lv_idx_p2),
      .lv_flush_all     (lv_flush_all),
      .lv_part_valid    (lv_part_valid),
      .lv_part_tail     (lv_part_tail),
      .lv_part_self     (lv_part_self),
      .lv_pf_hold       (lv_pf_hold),
      .lv_copy_busy     (lv_copy_busy),
      .lv_copy_ptr      (lv_copy_ptr),
      .lv_r2_valid      (lv_r2_valid),
      .lv_r2_blk_end    (lv_r2_blk_end),
      .lv_rd_fetch_start(lv_rd_fetch_start),
      .lv_rd_pf_start   (lv_rd_pf_start),
      .lv_rd_pf_end     (lv_rd_pf_end),
      .lv_head          (lv_head),
      .lv_tail          (lv_tail),
      .lv_fetch_ptr     (lv_fetch_ptr),
      .lv_keep_ptr      (lv_keep_ptr),
      .lv_room_p0       (lv_room_p0),
      .lv_sent_p2       (lv_ptr_sent_p2),
      .lv_release       (lv_release),
      .lv_pf_cand       (lv_pf_cand),
      .lv_pf_done       (lv_pf_done),
      .lv_fetch_valid_f0(lv_blk_valid_f0),
      .lv_fetch_ready_f0(lv_blk_ready_f0),
      .lv_fetch_pc_f0   (lv_blk_pc_f0),
      .lv_fetch_idx_f0  (lv_blk_idx_f0),
      .lv_pf_valid      (lv_pf_valid),
      .lv_pf_ready      (lv_pf_ready),
      .lv_pf_vaddr      (lv_pf_vaddr)
  );

  // The p2 block's sent state comes from a flop, set in p1 from the fetch
  // pointer and the fetch handshake, because the pointer compare in p2 ends
  // too late for the predictor. A flush that moves fetch back over the p1
  // block also ends that block in the predictor, so the flop needs no other
  // update.
  wire lv_sent_p1;
  reg  lv_sent_q;

  assign lv_sent_p1 = (ptr_dist(
      lv_head, ptr_of(lv_idx_p1, lv_head)
  ) < ptr_dist(
      lv_head, lv_fetch_ptr
  )) || (lv_blk_valid_f0 && lv_blk_ready_f0 && (lv_fetch_ptr[LV_FTQ_IDX_W-1:0] == lv_idx_p1));
  assign lv_sent_p2 = lv_sent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_sent_q <= 1'b0;
    end else begin
      lv_sent_q <= lv_sent_p1;
    end
  end

  lv_ftq_tail u_tail (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_flush_all     (lv_flush_all),
      .lv_part_valid    (lv_part_valid),
      .lv_part_tail     (lv_part_tail),
      .lv_part_self     (lv_part_self),
      .lv_head          (lv_head),
      .lv_tail          (lv_tail),
      .lv_fetch_ptr     (lv_fetch_ptr),
      .lv_rd_fetch_end  (lv_rd_fetch_end),
      .lv_p0_straddle   (lv_p0_straddle),
      .lv_live_p1       (lv_live_p1),
      .lv_idx_p1        (lv_idx_p1),
      .lv_p1_end        (lv_p1_end),
      .lv_live_p2       (lv_live_p2),
      .lv_idx_p2        (lv_idx_p2),
      .lv_p2_end        (lv_p2_end),
      .lv_blk_valid_f0  (lv_blk_valid_f0),
      .lv_blk_ready_f0  (lv_blk_ready_f0),
      .lv_blk_pc_f0     (lv_blk_pc_f0),
      .lv_blk_idx_f0    (lv_blk_idx_f0),
      .lv_fetch_valid_f0(lv_fetch_valid_f0),
      .lv_fetch_ready_f0(lv_fetch_ready_f0),
      .lv_fetch_pc_f0   (lv_fetch_pc_f0),
      .lv_fetch_idx_f0  (lv_fetch_idx_f0)
  );

  // ===========================================================================
  // Checkpoints and repair
  // ===========================================================================

  lv_ftq_fix u_fix (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_wr_valid_p2        (lv_live_p2),
      .lv_wr_idx_p2          (lv_idx_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
      .lv_ras_ckpt_p2        (lv_ras_ckpt_p2),
      .lv_snap_valid_r2      (lv_snap_valid),
      .lv_snap_ftq_r2        (lv_snap_ftq),
      .lv_snap_ckpt_r2       (lv_snap_ckpt),
      .lv_snap_pc_r2         (lv_snap_pc),
      .lv_snap_rvc_r2        (lv_snap_rvc),
      .lv_snap_cfi_r2        (lv_snap_cfi),
      .lv_snap_older_r2      (lv_snap_older),
      .lv_snap_guard_r2      (lv_snap_guard),
      .lv_bred_valid         (lv_bred_valid),
      .lv_pd_win             (lv_pd_win),
      .lv_pd_idx_f2          (lv_pd_idx_f2),
      .lv_pd_fix_cond        (lv_pd_fix_cond),
      .lv_pd_fix_own         (lv_pd_fix_own),
      .lv_pd_fix_path_valid  (lv_pd_fix_path_valid),
      .lv_pd_target_f2       (lv_pd_target_f2),
      .lv_pd_ras_push        (lv_pd_ras_push),
      .lv_pd_ras_pop         (lv_pd_ras_pop),
      .lv_pd_end             (lv_pd_end),
      .lv_fix_idx            (lv_fix_idx),
      .lv_fix_start          (lv_rd_fix_start),
      .lv_res_win            (lv_res_win),
      .lv_res_win_ckpt       (lv_flush_ckpt),
      .lv_res_win_taken      (lv_res_win_taken),
      .lv_res_win_target     (lv_res_win_target),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_ras_fix_valid      (lv_ras_fix_valid),
      .lv_ras_fix_ckpt       (lv_ras_fix_ckpt),
      .lv_ras_fix_push       (lv_ras_fix_push),
      .lv_ras_fix_pop        (lv_ras_fix_pop),
      .lv_ras_fix_addr       (lv_ras_fix_addr)
  );


endmodule
