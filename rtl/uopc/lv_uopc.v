// =============================================================================
// lv_uopc.v : micro-op cache
// =============================================================================

module lv_uopc (
    clk,
    rst_n,
    lv_ctl_uopc_en,
    lv_bred_valid,
    lv_bred_kind,
    lv_bred_priv,
    lv_bred_satp,
    lv_flush_all,
    lv_flush_mask,
    lv_fetch_valid_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_fetch_uc_ok_f0,
    lv_fetch_drop_f0,
    lv_fetch_base_f0,
    lv_fetch_join_f0,
    lv_fetch_ready_f0,
    lv_ic_fetch_valid_f0,
    lv_ic_fetch_ready_f0,
    lv_uc_hit_f0,
    lv_uc_end_f0,
    lv_uc_strad_f0,
    lv_uc_idx_u1,
    lv_ubi_end_u1,
    lv_ubi_taken_u1,
    lv_ubi_tslot_u1,
    lv_ubi_target_u1,
    lv_ubi_slot_u1,
    lv_urgn_valid_u1,
    lv_urgn_entry_u1,
    lv_urgn_guard_u1,
    lv_urgn_goff_u1,
    lv_urgn_jumper_u1,
    lv_urgn_joff_u1,
    lv_urgn_adopt_u1,
    lv_urgn_adopt_lo_u1,
    lv_urgn_adopt_hi_u1,
    lv_urgn_reconv_u1,
    lv_urgn_target_u1,
    lv_urgn_gpc_u1,
    lv_urgn_type3_u1,
    lv_urgn_grvc_u1,
    lv_upd_valid_u2,
    lv_upd_idx_u2,
    lv_upd_off_u2,
    lv_upd_rvc_u2,
    lv_upd_cfi_u2,
    lv_upd_target_u2,
    lv_upd_jumper_u2,
    lv_uc_done_u2,
    lv_uc_done_idx_u2,
    lv_ufix_valid_p2,
    lv_ufix_idx_p2,
    lv_ufix_end_p2,
    lv_ufix_taken_p2,
    lv_ufix_target_p2,
    lv_rgn_valid_p2,
    lv_rgn_entry_p2,
    lv_rgn_guard_p2,
    lv_rgn_goff_p2,
    lv_rgn_jumper_p2,
    lv_rgn_joff_p2,
    lv_uq_valid,
    lv_uq_ready,
    lv_uq_pc,
    lv_uq_insn,
    lv_uq_rvc,
    lv_uq_off,
    lv_uq_ftq_idx,
    lv_uq_blk_end,
    lv_uq_seg_end,
    lv_uq_pred_taken,
    lv_uq_pred_target,
    lv_uq_br_slot,
    lv_uq_fu,
    lv_uq_op,
    lv_uq_imm,
    lv_uq_use_imm,
    lv_uq_src1_valid,
    lv_uq_src1_class,
    lv_uq_src1_lreg,
    lv_uq_src2_valid,
    lv_uq_src2_class,
    lv_uq_src2_lreg,
    lv_uq_src3_valid,
    lv_uq_src3_class,
    lv_uq_src3_lreg,
    lv_uq_dst_valid,
    lv_uq_dst_class,
    lv_uq_dst_lreg,
    lv_uq_cfi,
    lv_uq_ckpt,
    lv_uq_rgn_valid,
    lv_uq_rgn_entry,
    lv_uq_rgn_guard,
    lv_uq_rgn_jumper,
    lv_uq_fix_valid,
    lv_uq_fix_idx,
    lv_uq_fix_end,
    lv_uq_fix_taken,
    lv_uq_fix_target,
    lv_uq_fix_rgn_valid,
    lv_uq_fix_rgn_entry,
    lv_uq_fix_rgn_guard,
    lv_uq_fix_rgn_goff,
    lv_uq_fix_rgn_jumper,
    lv_uq_fix_rgn_joff,
    lv_uo_src,
    lv_uo_fetch_run,
    lv_uo_pop,
    lv_de_valid,
    lv_de_ready,
    lv_de_src,
    lv_de_pc,
    lv_de_off,
    lv_de_tail,
    lv_de_insn,
    lv_de_rvc,
    lv_de_ftq_idx,
    lv_de_blk_end,
    lv_de_fu,
    lv_de_op,
    lv_de_imm,
    lv_de_use_imm,
    lv_de_src1_valid,
    lv_de_src1_class,
    lv_de_src1_lreg,
    lv_de_src2_valid,
    lv_de_src2_class,
    lv_de_src2_lreg,
    lv_de_src3_valid,
    lv_de_src3_class,
    lv_de_src3_lreg,
    lv_de_dst_valid,
    lv_de_dst_class,
    lv_de_dst_lreg,
    lv_de_cfi,
    lv_de_ckpt_valid,
    lv_de_flt,
    lv_evt_uc_hit,
    lv_evt_uc_miss,
    lv_evt_uc_blk_cache,
    lv_evt_uc_blk_fetch,
    lv_evt_uc_build,
    lv_evt_uc_drop,
    lv_evt_uc_inval
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  `include "lv_uopc.vh"

  localparam DN = LV_DISP_N;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam UOPS = LV_UC_BLK_UOPS;
  localparam REC_W = LV_UC_REC_W;
  localparam RUN_W = LV_UC_RUN_W;
  localparam ROOM_W = LV_UC_Q_IDX_W + 1;

  // Clock, context and flush
  input wire clk;
  input wire rst_n;
  input wire lv_ctl_uopc_en;
  input wire lv_bred_valid;
  input wire [LV_BRK_W-1:0] lv_bred_kind;
  input wire [LV_PRIV_W-1:0] lv_bred_priv;
  // Only the ASID of satp is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bred_satp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_flush_mask;

  // f0
  input wire lv_fetch_valid_f0;
  input wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  input wire lv_fetch_uc_ok_f0;
  input wire lv_fetch_drop_f0;
  input wire [END_W-1:0] lv_fetch_base_f0;
  input wire lv_fetch_join_f0;
  output wire lv_fetch_ready_f0;
  output wire lv_ic_fetch_valid_f0;
  input wire lv_ic_fetch_ready_f0;
  output wire lv_uc_hit_f0;
  output wire [END_W-1:0] lv_uc_end_f0;
  output wire lv_uc_strad_f0;

  // u1 and u2
  output wire [LV_FTQ_IDX_W-1:0] lv_uc_idx_u1;
  input wire [END_W-1:0] lv_ubi_end_u1;
  input wire lv_ubi_taken_u1;
  input wire lv_ubi_tslot_u1;
  input wire [LV_VA_W-1:0] lv_ubi_target_u1;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_ubi_slot_u1;
  input wire lv_urgn_valid_u1;
  input wire [LV_PRED_IDX_W-1:0] lv_urgn_entry_u1;
  input wire lv_urgn_guard_u1;
  input wire [OFF_W-1:0] lv_urgn_goff_u1;
  input wire lv_urgn_jumper_u1;
  input wire [OFF_W-1:0] lv_urgn_joff_u1;
  input wire lv_urgn_adopt_u1;
  input wire [END_W-1:0] lv_urgn_adopt_lo_u1;
  input wire [END_W-1:0] lv_urgn_adopt_hi_u1;
  input wire [LV_VA_W-1:0] lv_urgn_reconv_u1;
  input wire [LV_VA_W-1:0] lv_urgn_target_u1;
  input wire [LV_VA_W-1:0] lv_urgn_gpc_u1;
  input wire lv_urgn_type3_u1;
  input wire lv_urgn_grvc_u1;
  output wire lv_upd_valid_u2;
  output wire [LV_FTQ_IDX_W-1:0] lv_upd_idx_u2;
  output wire [OFF_W-1:0] lv_upd_off_u2;
  output wire lv_upd_rvc_u2;
  output wire [LV_CFI_W-1:0] lv_upd_cfi_u2;
  output wire [LV_VA_W-1:0] lv_upd_target_u2;
  output wire lv_upd_jumper_u2;
  output wire lv_uc_done_u2;
  output wire [LV_FTQ_IDX_W-1:0] lv_uc_done_idx_u2;

  // p2 result
  input wire lv_ufix_valid_p2;
  input wire [LV_FTQ_IDX_W-1:0] lv_ufix_idx_p2;
  input wire [END_W-1:0] lv_ufix_end_p2;
  input wire lv_ufix_taken_p2;
  input wire [LV_VA_W-1:0] lv_ufix_target_p2;
  input wire lv_rgn_valid_p2;
  input wire [LV_PRED_IDX_W-1:0] lv_rgn_entry_p2;
  input wire lv_rgn_guard_p2;
  input wire [OFF_W-1:0] lv_rgn_goff_p2;
  input wire lv_rgn_jumper_p2;
  input wire [OFF_W-1:0] lv_rgn_joff_p2;

  // Decode group and order FIFO
  output wire [DN-1:0] lv_uq_valid;
  input wire lv_uq_ready;
  output wire [DN*LV_VA_W-1:0] lv_uq_pc;
  output wire [DN*LV_INSN_W-1:0] lv_uq_insn;
  output wire [DN-1:0] lv_uq_rvc;
  output wire [DN*OFF_W-1:0] lv_uq_off;
  output wire [DN*LV_FTQ_IDX_W-1:0] lv_uq_ftq_idx;
  output wire [DN-1:0] lv_uq_blk_end;
  output wire [DN-1:0] lv_uq_seg_end;
  output wire [DN-1:0] lv_uq_pred_taken;
  output wire [DN*LV_VA_W-1:0] lv_uq_pred_target;
  output wire [DN*LV_SLOT_W-1:0] lv_uq_br_slot;
  output wire [DN*LV_FU_W-1:0] lv_uq_fu;
  output wire [DN*LV_OP_W-1:0] lv_uq_op;
  output wire [DN*LV_IMM_W-1:0] lv_uq_imm;
  output wire [DN-1:0] lv_uq_use_imm;
  output wire [DN-1:0] lv_uq_src1_valid;
  output wire [DN-1:0] lv_uq_src1_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src1_lreg;
  output wire [DN-1:0] lv_uq_src2_valid;
  output wire [DN-1:0] lv_uq_src2_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src2_lreg;
  output wire [DN-1:0] lv_uq_src3_valid;
  output wire [DN-1:0] lv_uq_src3_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_src3_lreg;
  output wire [DN-1:0] lv_uq_dst_valid;
  output wire [DN-1:0] lv_uq_dst_class;
  output wire [DN*LV_LREG_W-1:0] lv_uq_dst_lreg;
  output wire [DN*LV_CFI_W-1:0] lv_uq_cfi;
  output wire [DN-1:0] lv_uq_ckpt;
  output wire [DN-1:0] lv_uq_rgn_valid;
  output wire [DN*LV_PRED_IDX_W-1:0] lv_uq_rgn_entry;
  output wire [DN-1:0] lv_uq_rgn_guard;
  output wire [DN-1:0] lv_uq_rgn_jumper;
  output wire lv_uq_fix_valid;
  output wire [LV_FTQ_IDX_W-1:0] lv_uq_fix_idx;
  output wire [END_W-1:0] lv_uq_fix_end;
  output wire lv_uq_fix_taken;
  output wire [LV_VA_W-1:0] lv_uq_fix_target;
  output wire lv_uq_fix_rgn_valid;
  output wire [LV_PRED_IDX_W-1:0] lv_uq_fix_rgn_entry;
  output wire lv_uq_fix_rgn_guard;
  output wire [OFF_W-1:0] lv_uq_fix_rgn_goff;
  output wire lv_uq_fix_rgn_jumper;
  output wire [OFF_W-1:0] lv_uq_fix_rgn_joff;
  output wire lv_uo_src;
  output wire [RUN_W-1:0] lv_uo_fetch_run;
  input wire [RUN_W-1:0] lv_uo_pop;

  // Build port
  input wire [DN-1:0] lv_de_valid;
  input wire lv_de_ready;
  input wire lv_de_src;
  input wire [DN*LV_VA_W-1:0] lv_de_pc;
  input wire [DN*OFF_W-1:0] lv_de_off;
  input wire [DN-1:0] lv_de_tail;
  input wire [DN*LV_INSN_W-1:0] lv_de_insn;
  input wire [DN-1:0] lv_de_rvc;
  input wire [DN*LV_FTQ_IDX_W-1:0] lv_de_ftq_idx;
  input wire [DN-1:0] lv_de_blk_end;
  input wire [DN*LV_FU_W-1:0] lv_de_fu;
  input wire [DN*LV_OP_W-1:0] lv_de_op;
  input wire [DN*LV_IMM_W-1:0] lv_de_imm;
  input wire [DN-1:0] lv_de_use_imm;
  input wire [DN-1:0] lv_de_src1_valid;
  input wire [DN-1:0] lv_de_src1_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src1_lreg;
  input wire [DN-1:0] lv_de_src2_valid;
  input wire [DN-1:0] lv_de_src2_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src2_lreg;
  input wire [DN-1:0] lv_de_src3_valid;
  input wire [DN-1:0] lv_de_src3_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src3_lreg;
  input wire [DN-1:0] lv_de_dst_valid;
  input wire [DN-1:0] lv_de_dst_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_dst_lreg;
  input wire [DN*LV_CFI_W-1:0] lv_de_cfi;
  input wire [DN-1:0] lv_de_ckpt_valid;
  input wire [DN*LV_FLT_W-1:0] lv_de_flt;

  // Events
  output wire lv_evt_uc_hit;
  output wire lv_evt_uc_miss;
  output wire [RUN_W-1:0] lv_evt_uc_blk_cache;
  output wire [RUN_W-1:0] lv_evt_uc_blk_fetch;
  output wire lv_evt_uc_build;
  output wire lv_evt_uc_drop;
  output wire lv_evt_uc_inval;

  // ===========================================================================
  // Context, enable and flush mask
  // ===========================================================================

  reg [LV_ASID_W-1:0] lv_asid_q;
  reg [LV_PRIV_W-1:0] lv_priv_q;
  reg [LV_FTQ_N-1:0] lv_mask_q;

  wire lv_inval = lv_bred_valid && ((lv_bred_kind == LV_BRK_FENCEI) ||
      (lv_bred_kind == LV_BRK_SFENCE) || (lv_bred_kind == LV_BRK_SATP));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_asid_q <= {LV_ASID_W{1'b0}};
      lv_priv_q <= {LV_PRIV_W{1'b0}};
      lv_mask_q <= {LV_FTQ_N{1'b0}};
    end else begin
      if (lv_bred_valid) begin
        lv_asid_q <= lv_bred_satp[LV_UC_SATP_ASID_LO+:LV_ASID_W];
        lv_priv_q <= lv_bred_priv;
      end
      lv_mask_q <= lv_flush_all ? {LV_FTQ_N{1'b0}} : lv_flush_mask;
    end
  end

  // Mask padded to every index value
  wire [(1 << LV_FTQ_IDX_W)-1:0] lv_mask_wide = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_mask_q
  };

  // ===========================================================================
  // f0 lookup and path choice
  // ===========================================================================

  wire [LV_UC_SET_W-1:0] lv_look_set;
  wire lv_look_hit;
  wire [LV_UC_WAY_W-1:0] lv_look_way0;
  wire [LV_UC_WAY_W-1:0] lv_look_way1;
  wire lv_look_two;
  wire [END_W-1:0] lv_look_end;
  wire lv_look_strad;

  wire lv_u1_read;
  wire lv_u1_last;
  wire [LV_FTQ_IDX_W-1:0] lv_u1_idx;
  wire [1:0] lv_u2_lines;
  wire [LV_UC_Q_IDX_W-1:0] lv_q_count;
  wire lv_ord_room;

  // Build head way choice and line write
  wire [LV_UC_SET_W-1:0] lv_sel_set;
  wire [LV_UC_KEY_W-2:0] lv_sel_key;
  wire [END_W-1:0] lv_sel_range;
  wire lv_sel_skip;
  wire [LV_UC_WAY_W-1:0] lv_sel_way0;
  wire [LV_UC_WAY_W-1:0] lv_sel_way1;
  wire [LV_UC_SET_W-1:0] lv_tw_set;
  wire [LV_UC_WAY_W-1:0] lv_tw_way;
  wire [LV_UC_KEY_W-1:0] lv_tw_key;
  wire [LV_UC_INFO_W-1:0] lv_tw_info;
  wire lv_bw_req;
  wire [LV_UC_ROW_ADDR_W-1:0] lv_bw_row;
  wire [LV_UC_ROW_W-1:0] lv_bw_data;
  wire lv_bw_go;

  wire lv_rest_f0 = (lv_fetch_base_f0 != {END_W{1'b0}}) || lv_fetch_join_f0;
  wire lv_look_f0 = lv_fetch_valid_f0 && lv_fetch_uc_ok_f0 && !lv_rest_f0 && lv_ctl_uopc_en;
  wire lv_stop_f0 = lv_flush_all || lv_inval;
  wire lv_hit_f0 = lv_look_f0 && lv_look_hit;

  // Queue room counts every line in u1 and u2 at eight micro-ops
  wire [2:0] lv_lines = {2'b00, lv_u1_read} + {1'b0, lv_u2_lines};
  wire [ROOM_W-1:0] lv_need = {1'b0, lv_q_count} + {lv_lines, 3'b000} + LV_UC_Q_RESERVE[ROOM_W-1:0];
  wire lv_q_room = (lv_need <= LV_UC_Q_N[ROOM_W-1:0]);
  wire lv_u1_room = !lv_u1_read || lv_u1_last;

  wire lv_hit_acc = lv_hit_f0 && lv_u1_room && lv_q_room && lv_ord_room && !lv_stop_f0;

  assign lv_ic_fetch_valid_f0 = rst_n && lv_fetch_valid_f0 && !lv_hit_f0 && lv_ord_room && !lv_stop_f0;
  wire lv_miss_acc = lv_ic_fetch_valid_f0 && lv_ic_fetch_ready_f0;

  assign lv_fetch_ready_f0 = rst_n && (lv_hit_acc || lv_miss_acc);
  assign lv_uc_hit_f0 = rst_n && lv_hit_acc;
  assign lv_uc_end_f0 = lv_look_end;
  assign lv_uc_strad_f0 = lv_look_strad;

  lv_uopc_tag u_tag (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_inval        (lv_inval),
      .lv_look_pc_f0   (lv_fetch_pc_f0),
      .lv_look_asid_f0 (lv_asid_q),
      .lv_look_priv_f0 (lv_priv_q),
      .lv_look_tail_f0 (lv_fetch_drop_f0),
      .lv_look_set_f0  (lv_look_set),
      .lv_look_hit_f0  (lv_look_hit),
      .lv_look_way0_f0 (lv_look_way0),
      .lv_look_way1_f0 (lv_look_way1),
      .lv_look_two_f0  (lv_look_two),
      .lv_look_end_f0  (lv_look_end),
      .lv_look_strad_f0(lv_look_strad),
      .lv_hit_acc_f0   (lv_hit_acc),
      .lv_sel_set      (lv_sel_set),
      .lv_sel_key      (lv_sel_key),
      .lv_sel_range    (lv_sel_range),
      .lv_sel_skip     (lv_sel_skip),
      .lv_sel_way0     (lv_sel_way0),
      .lv_sel_way1     (lv_sel_way1),
      .lv_tw_en        (lv_bw_go),
      .lv_tw_set       (lv_tw_set),
      .lv_tw_way       (lv_tw_way),
      .lv_tw_key       (lv_tw_key),
      .lv_tw_info      (lv_tw_info)
  );

  // ===========================================================================
  // Order FIFO
  // ===========================================================================

  wire [RUN_W-1:0] lv_cache_run;

  lv_uopc_ord u_ord (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_flush_all    (lv_flush_all),
      .lv_mask_q       (lv_mask_q),
      .lv_push_f0      (lv_fetch_ready_f0 && !lv_fetch_join_f0),
      .lv_push_idx_f0  (lv_fetch_idx_f0),
      .lv_push_path_f0 (lv_hit_acc ? LV_UC_PATH_CACHE : LV_UC_PATH_FETCH),
      .lv_ord_room     (lv_ord_room),
      .lv_uo_pop       (lv_uo_pop),
      .lv_uo_src       (lv_uo_src),
      .lv_uo_fetch_run (lv_uo_fetch_run),
      .lv_ord_cache_run(lv_cache_run)
  );

  // ===========================================================================
  // u1 read
  // ===========================================================================

  wire lv_load_u1;
  wire [LV_VA_W-1:0] lv_pc_u1;
  wire [END_W-1:0] lv_end_u1;
  wire lv_strad_u1;
  wire lv_two_u1;
  wire [LV_UC_ROW_W-1:0] lv_rdata_u2;

  lv_uopc_data u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_flush_all   (lv_flush_all),
      .lv_drop_u1     (lv_u1_read && lv_mask_wide[lv_u1_idx]),
      .lv_hit_acc_f0  (lv_hit_acc),
      .lv_hit_set_f0  (lv_look_set),
      .lv_hit_way0_f0 (lv_look_way0),
      .lv_hit_way1_f0 (lv_look_way1),
      .lv_hit_two_f0  (lv_look_two),
      .lv_hit_idx_f0  (lv_fetch_idx_f0),
      .lv_hit_pc_f0   (lv_fetch_pc_f0),
      .lv_hit_end_f0  (lv_look_end),
      .lv_hit_strad_f0(lv_look_strad),
      .lv_u1_read     (lv_u1_read),
      .lv_u1_last     (lv_u1_last),
      .lv_u1_idx      (lv_u1_idx),
      .lv_load_u1     (lv_load_u1),
      .lv_pc_u1       (lv_pc_u1),
      .lv_end_u1      (lv_end_u1),
      .lv_strad_u1    (lv_strad_u1),
      .lv_two_u1      (lv_two_u1),
      .lv_bw_req      (lv_bw_req),
      .lv_bw_row      (lv_bw_row),
      .lv_bw_data     (lv_bw_data),
      .lv_bw_go       (lv_bw_go),
      .lv_rdata_u2    (lv_rdata_u2)
  );

  assign lv_uc_idx_u1 = lv_u1_idx;

  // ===========================================================================
  // u2 check and p2 fix registers
  // ===========================================================================

  wire [LV_FTQ_IDX_W-1:0] lv_idx_u2;
  wire [UOPS-1:0] lv_uop_valid;
  wire [UOPS*REC_W-1:0] lv_uop_rec;
  wire [UOPS*LV_VA_W-1:0] lv_uop_pc;
  wire [UOPS-1:0] lv_uop_blk_end;
  wire [UOPS-1:0] lv_uop_seg_end;
  wire [UOPS-1:0] lv_uop_taken;
  wire [UOPS*LV_VA_W-1:0] lv_uop_target;
  wire [UOPS*LV_SLOT_W-1:0] lv_uop_br_slot;
  wire [UOPS*LV_PRED_RGN_W-1:0] lv_uop_rgn;
  wire lv_upd_raw;
  wire lv_fix_apply;

  lv_uopc_u2 u_u2 (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_mask_q          (lv_mask_q),
      .lv_load_u1         (lv_load_u1),
      .lv_idx_u1          (lv_u1_idx),
      .lv_read_u1         (lv_u1_read),
      .lv_pc_u1           (lv_pc_u1),
      .lv_end_u1          (lv_end_u1),
      .lv_strad_u1        (lv_strad_u1),
      .lv_two_u1          (lv_two_u1),
      .lv_ubi_end_u1      (lv_ubi_end_u1),
      .lv_ubi_taken_u1    (lv_ubi_taken_u1),
      .lv_ubi_tslot_u1    (lv_ubi_tslot_u1),
      .lv_ubi_target_u1   (lv_ubi_target_u1),
      .lv_ubi_slot_u1     (lv_ubi_slot_u1),
      .lv_urgn_valid_u1   (lv_urgn_valid_u1),
      .lv_urgn_entry_u1   (lv_urgn_entry_u1),
      .lv_urgn_guard_u1   (lv_urgn_guard_u1),
      .lv_urgn_goff_u1    (lv_urgn_goff_u1),
      .lv_urgn_jumper_u1  (lv_urgn_jumper_u1),
      .lv_urgn_joff_u1    (lv_urgn_joff_u1),
      .lv_urgn_adopt_u1   (lv_urgn_adopt_u1),
      .lv_urgn_adopt_lo_u1(lv_urgn_adopt_lo_u1),
      .lv_urgn_adopt_hi_u1(lv_urgn_adopt_hi_u1),
      .lv_urgn_reconv_u1  (lv_urgn_reconv_u1),
      .lv_urgn_target_u1  (lv_urgn_target_u1),
      .lv_urgn_gpc_u1     (lv_urgn_gpc_u1),
      .lv_urgn_type3_u1   (lv_urgn_type3_u1),
      .lv_urgn_grvc_u1    (lv_urgn_grvc_u1),
      .lv_rdata_u2        (lv_rdata_u2),
      .lv_lines_u2        (lv_u2_lines),
      .lv_idx_u2          (lv_idx_u2),
      .lv_upd_valid_u2    (lv_upd_raw),
      .lv_upd_idx_u2      (lv_upd_idx_u2),
      .lv_upd_off_u2      (lv_upd_off_u2),
      .lv_upd_rvc_u2      (lv_upd_rvc_u2),
      .lv_upd_cfi_u2      (lv_upd_cfi_u2),
      .lv_upd_target_u2   (lv_upd_target_u2),
      .lv_upd_jumper_u2   (lv_upd_jumper_u2),
      .lv_uc_done_u2      (lv_uc_done_u2),
      .lv_uc_done_idx_u2  (lv_uc_done_idx_u2),
      .lv_uop_valid_u2    (lv_uop_valid),
      .lv_uop_rec_u2      (lv_uop_rec),
      .lv_uop_pc_u2       (lv_uop_pc),
      .lv_uop_blk_end_u2  (lv_uop_blk_end),
      .lv_uop_seg_end_u2  (lv_uop_seg_end),
      .lv_uop_taken_u2    (lv_uop_taken),
      .lv_uop_target_u2   (lv_uop_target),
      .lv_uop_br_slot_u2  (lv_uop_br_slot),
      .lv_uop_rgn_u2      (lv_uop_rgn),
      .lv_ufix_valid_p2   (lv_ufix_valid_p2),
      .lv_ufix_idx_p2     (lv_ufix_idx_p2),
      .lv_ufix_end_p2     (lv_ufix_end_p2),
      .lv_ufix_taken_p2   (lv_ufix_taken_p2),
      .lv_ufix_target_p2  (lv_ufix_target_p2),
      .lv_rgn_valid_p2    (lv_rgn_valid_p2),
      .lv_rgn_entry_p2    (lv_rgn_entry_p2),
      .lv_rgn_guard_p2    (lv_rgn_guard_p2),
      .lv_rgn_goff_p2     (lv_rgn_goff_p2),
      .lv_rgn_jumper_p2   (lv_rgn_jumper_p2),
      .lv_rgn_joff_p2     (lv_rgn_joff_p2),
      .lv_fix_apply       (lv_fix_apply),
      .lv_fix_idx         (lv_uq_fix_idx),
      .lv_fix_end         (lv_uq_fix_end),
      .lv_fix_taken       (lv_uq_fix_taken),
      .lv_fix_target      (lv_uq_fix_target),
      .lv_fix_rgn_valid   (lv_uq_fix_rgn_valid),
      .lv_fix_rgn_entry   (lv_uq_fix_rgn_entry),
      .lv_fix_rgn_guard   (lv_uq_fix_rgn_guard),
      .lv_fix_rgn_goff    (lv_uq_fix_rgn_goff),
      .lv_fix_rgn_jumper  (lv_uq_fix_rgn_jumper),
      .lv_fix_rgn_joff    (lv_uq_fix_rgn_joff)
  );

  assign lv_upd_valid_u2 = rst_n && lv_upd_raw;
  assign lv_uq_fix_valid = lv_fix_apply;

  // ===========================================================================
  // Micro-op queue
  // ===========================================================================

  wire [DN-1:0] lv_uq_grp;
  wire [RUN_W-1:0] lv_q_blk_taken;

  lv_uopc_q u_q (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_flush_all     (lv_flush_all),
      .lv_mask_q        (lv_mask_q),
      .lv_uop_valid_u2  (lv_uop_valid),
      .lv_uop_idx_u2    (lv_idx_u2),
      .lv_uop_rec_u2    (lv_uop_rec),
      .lv_uop_pc_u2     (lv_uop_pc),
      .lv_uop_blk_end_u2(lv_uop_blk_end),
      .lv_uop_seg_end_u2(lv_uop_seg_end),
      .lv_uop_taken_u2  (lv_uop_taken),
      .lv_uop_target_u2 (lv_uop_target),
      .lv_uop_br_slot_u2(lv_uop_br_slot),
      .lv_uop_rgn_u2    (lv_uop_rgn),
      .lv_fix_apply     (lv_fix_apply),
      .lv_fix_idx       (lv_uq_fix_idx),
      .lv_fix_end       (lv_uq_fix_end),
      .lv_fix_taken     (lv_uq_fix_taken),
      .lv_fix_target    (lv_uq_fix_target),
      .lv_fix_rgn_valid (lv_uq_fix_rgn_valid),
      .lv_fix_rgn_entry (lv_uq_fix_rgn_entry),
      .lv_fix_rgn_guard (lv_uq_fix_rgn_guard),
      .lv_fix_rgn_goff  (lv_uq_fix_rgn_goff),
      .lv_fix_rgn_jumper(lv_uq_fix_rgn_jumper),
      .lv_fix_rgn_joff  (lv_uq_fix_rgn_joff),
      .lv_cache_run     (lv_cache_run),
      .lv_q_count       (lv_q_count),
      .lv_q_blk_taken   (lv_q_blk_taken),
      .lv_uq_valid      (lv_uq_grp),
      .lv_uq_ready      (lv_uq_ready),
      .lv_uq_pc         (lv_uq_pc),
      .lv_uq_insn       (lv_uq_insn),
      .lv_uq_rvc        (lv_uq_rvc),
      .lv_uq_off        (lv_uq_off),
      .lv_uq_ftq_idx    (lv_uq_ftq_idx),
      .lv_uq_blk_end    (lv_uq_blk_end),
      .lv_uq_seg_end    (lv_uq_seg_end),
      .lv_uq_pred_taken (lv_uq_pred_taken),
      .lv_uq_pred_target(lv_uq_pred_target),
      .lv_uq_br_slot    (lv_uq_br_slot),
      .lv_uq_fu         (lv_uq_fu),
      .lv_uq_op         (lv_uq_op),
      .lv_uq_imm        (lv_uq_imm),
      .lv_uq_use_imm    (lv_uq_use_imm),
      .lv_uq_src1_valid (lv_uq_src1_valid),
      .lv_uq_src1_class (lv_uq_src1_class),
      .lv_uq_src1_lreg  (lv_uq_src1_lreg),
      .lv_uq_src2_valid (lv_uq_src2_valid),
      .lv_uq_src2_class (lv_uq_src2_class),
      .lv_uq_src2_lreg  (lv_uq_src2_lreg),
      .lv_uq_src3_valid (lv_uq_src3_valid),
      .lv_uq_src3_class (lv_uq_src3_class),
      .lv_uq_src3_lreg  (lv_uq_src3_lreg),
      .lv_uq_dst_valid  (lv_uq_dst_valid),
      .lv_uq_dst_class  (lv_uq_dst_class),
      .lv_uq_dst_lreg   (lv_uq_dst_lreg),
      .lv_uq_cfi        (lv_uq_cfi),
      .lv_uq_ckpt       (lv_uq_ckpt),
      .lv_uq_rgn_valid  (lv_uq_rgn_valid),
      .lv_uq_rgn_entry  (lv_uq_rgn_entry),
      .lv_uq_rgn_guard  (lv_uq_rgn_guard),
      .lv_uq_rgn_jumper (lv_uq_rgn_jumper)
  );

  assign lv_uq_valid = rst_n ? lv_uq_grp : {DN{1'b0}};

  // ===========================================================================
  // Build
  // ===========================================================================

  wire lv_evt_build;
  wire lv_evt_drop;

  lv_uopc_bld u_bld (
      .clk             (clk),
      .rst_n           (rst_n),
      .lv_flush_all    (lv_flush_all),
      .lv_mask_q       (lv_mask_q),
      .lv_inval        (lv_inval),
      .lv_en           (lv_ctl_uopc_en),
      .lv_asid         (lv_asid_q),
      .lv_priv         (lv_priv_q),
      .lv_de_valid     (lv_de_valid),
      .lv_de_ready     (lv_de_ready),
      .lv_de_src       (lv_de_src),
      .lv_de_pc        (lv_de_pc),
      .lv_de_off       (lv_de_off),
      .lv_de_tail      (lv_de_tail),
      .lv_de_insn      (lv_de_insn),
      .lv_de_rvc       (lv_de_rvc),
      .lv_de_ftq_idx   (lv_de_ftq_idx),
      .lv_de_blk_end   (lv_de_blk_end),
      .lv_de_fu        (lv_de_fu),
      .lv_de_op        (lv_de_op),
      .lv_de_imm       (lv_de_imm),
      .lv_de_use_imm   (lv_de_use_imm),
      .lv_de_src1_valid(lv_de_src1_valid),
      .lv_de_src1_class(lv_de_src1_class),
      .lv_de_src1_lreg (lv_de_src1_lreg),
      .lv_de_src2_valid(lv_de_src2_valid),
      .lv_de_src2_class(lv_de_src2_class),
      .lv_de_src2_lreg (lv_de_src2_lreg),
      .lv_de_src3_valid(lv_de_src3_valid),
      .lv_de_src3_class(lv_de_src3_class),
      .lv_de_src3_lreg (lv_de_src3_lreg),
      .lv_de_dst_valid (lv_de_dst_valid),
      .lv_de_dst_class (lv_de_dst_class),
      .lv_de_dst_lreg  (lv_de_dst_lreg),
      .lv_de_cfi       (lv_de_cfi),
      .lv_de_ckpt_valid(lv_de_ckpt_valid),
      .lv_de_flt       (lv_de_flt),
      .lv_sel_set      (lv_sel_set),
      .lv_sel_key      (lv_sel_key),
      .lv_sel_range    (lv_sel_range),
      .lv_sel_skip     (lv_sel_skip),
      .lv_sel_way0     (lv_sel_way0),
      .lv_sel_way1     (lv_sel_way1),
      .lv_bw_req       (lv_bw_req),
      .lv_bw_row       (lv_bw_row),
      .lv_bw_data      (lv_bw_data),
      .lv_bw_go        (lv_bw_go),
      .lv_tw_set       (lv_tw_set),
      .lv_tw_way       (lv_tw_way),
      .lv_tw_key       (lv_tw_key),
      .lv_tw_info      (lv_tw_info),
      .lv_evt_build    (lv_evt_build),
      .lv_evt_drop     (lv_evt_drop)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  wire lv_fetch_head = (lv_uo_src == LV_UC_PATH_FETCH) && !lv_flush_all;

  assign lv_evt_uc_hit = lv_uc_hit_f0;
  assign lv_evt_uc_miss = rst_n && lv_look_f0 && lv_miss_acc;
  assign lv_evt_uc_blk_cache = rst_n ? lv_q_blk_taken : {RUN_W{1'b0}};
  assign lv_evt_uc_blk_fetch = (rst_n && lv_fetch_head) ? lv_uo_pop : {RUN_W{1'b0}};
  assign lv_evt_uc_build = rst_n && lv_evt_build;
  assign lv_evt_uc_drop = rst_n && lv_evt_drop;
  assign lv_evt_uc_inval = rst_n && lv_inval;

endmodule
