// =============================================================================
// lv_fe_top.v : Livingston-FE front end and rename top level
// =============================================================================

module lv_fe_top #(
    // Tagged components, 2 to 8
    parameter TAGE_NUM = 8,
    // Critical-table entries, a power of two from 32 to 256
    parameter CRIT_N   = 128
) (
    clk,
    rst_n,
    lv_axi_arvalid,
    lv_axi_arready,
    lv_axi_arid,
    lv_axi_araddr,
    lv_axi_arlen,
    lv_axi_arsize,
    lv_axi_arburst,
    lv_axi_arprot,
    lv_axi_rvalid,
    lv_axi_rready,
    lv_axi_rid,
    lv_axi_rdata,
    lv_axi_rresp,
    lv_axi_rlast,
    lv_ptw_req_valid,
    lv_ptw_req_ready,
    lv_ptw_req_vaddr,
    lv_ptw_req_satp,
    lv_ptw_req_priv,
    lv_ptw_resp_valid,
    lv_ptw_resp_ppn,
    lv_ptw_resp_level,
    lv_ptw_resp_perm,
    lv_ptw_resp_pf,
    lv_ptw_resp_af,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_pc,
    lv_dis_insn,
    lv_dis_rvc,
    lv_dis_fu,
    lv_dis_op,
    lv_dis_imm,
    lv_dis_use_imm,
    lv_dis_src1_valid,
    lv_dis_src1_class,
    lv_dis_src1_preg,
    lv_dis_src2_valid,
    lv_dis_src2_class,
    lv_dis_src2_preg,
    lv_dis_src3_valid,
    lv_dis_src3_class,
    lv_dis_src3_preg,
    lv_dis_dst_valid,
    lv_dis_dst_class,
    lv_dis_dst_lreg,
    lv_dis_dst_preg,
    lv_dis_dst_old,
    lv_dis_cfi,
    lv_dis_br_slot,
    lv_dis_pred_taken,
    lv_dis_pred_target,
    lv_dis_ckpt_valid,
    lv_dis_ckpt,
    lv_dis_tq_valid,
    lv_dis_tq_idx,
    lv_dis_blk_end,
    lv_dis_flt,
    lv_dis_tval,
    lv_dis_role,
    lv_dis_gtag,
    lv_dis_path,
    lv_rgn_valid,
    lv_rgn_ready,
    lv_rgn_gtag,
    lv_rgn_diverged,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_tq_idx,
    lv_res_taken,
    lv_res_target,
    lv_res_mispredict,
    lv_res_diverged,
    lv_res_oldq,
    lv_ret_valid,
    lv_ret_tq_valid,
    lv_ret_tq_idx,
    lv_ret_blk_end,
    lv_ret_pc,
    lv_ret_rvc,
    lv_ret_cfi,
    lv_ret_br_slot,
    lv_ret_taken,
    lv_ret_target,
    lv_ret_dst_valid,
    lv_ret_dst_class,
    lv_ret_dst_lreg,
    lv_ret_dst_preg,
    lv_ret_dst_old,
    lv_ret_false_path,
    lv_ret_role,
    lv_bred_valid,
    lv_bred_kind,
    lv_bred_target,
    lv_bred_priv,
    lv_bred_satp,
    lv_bred_sf_vaddr_valid,
    lv_bred_sf_vaddr,
    lv_bred_sf_asid_valid,
    lv_bred_sf_asid,
    lv_csr_req_valid,
    lv_csr_req_ready,
    lv_csr_req_addr,
    lv_csr_req_write,
    lv_csr_req_wdata,
    lv_csr_resp_valid,
    lv_csr_resp_rdata,
    lv_csr_resp_err
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_ctl.vh"
  `include "lv_pred.vh"
  `include "lv_csr.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 read master toward the L2
  output wire lv_axi_arvalid;
  input wire lv_axi_arready;
  output wire [LV_AXI_ID_W-1:0] lv_axi_arid;
  output wire [LV_AXI_ADDR_W-1:0] lv_axi_araddr;
  output wire [LV_AXI_LEN_W-1:0] lv_axi_arlen;
  output wire [LV_AXI_SIZE_W-1:0] lv_axi_arsize;
  output wire [LV_AXI_BURST_W-1:0] lv_axi_arburst;
  output wire [LV_AXI_PROT_W-1:0] lv_axi_arprot;
  input wire lv_axi_rvalid;
  output wire lv_axi_rready;
  input wire [LV_AXI_ID_W-1:0] lv_axi_rid;
  input wire [LV_AXI_DATA_W-1:0] lv_axi_rdata;
  input wire [LV_AXI_RESP_W-1:0] lv_axi_rresp;
  input wire lv_axi_rlast;

  // Page-table walker
  output wire lv_ptw_req_valid;
  input wire lv_ptw_req_ready;
  output wire [LV_VA_W-1:0] lv_ptw_req_vaddr;
  output wire [LV_XLEN-1:0] lv_ptw_req_satp;
  output wire [LV_PRIV_W-1:0] lv_ptw_req_priv;
  input wire lv_ptw_resp_valid;
  input wire [LV_PPN_W-1:0] lv_ptw_resp_ppn;
  input wire [LV_PGLVL_W-1:0] lv_ptw_resp_level;
  input wire [LV_PTE_PERM_W-1:0] lv_ptw_resp_perm;
  input wire lv_ptw_resp_pf;
  input wire lv_ptw_resp_af;

  // Dispatch, six slots
  output wire lv_dis_valid;
  input wire lv_dis_ready;
  output wire [LV_DISP_N-1:0] lv_dis_slot_valid;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_dis_pc;
  output wire [LV_DISP_N*LV_INSN_W-1:0] lv_dis_insn;
  output wire [LV_DISP_N-1:0] lv_dis_rvc;
  output wire [LV_DISP_N*LV_FU_W-1:0] lv_dis_fu;
  output wire [LV_DISP_N*LV_OP_W-1:0] lv_dis_op;
  output wire [LV_DISP_N*LV_IMM_W-1:0] lv_dis_imm;
  output wire [LV_DISP_N-1:0] lv_dis_use_imm;
  output wire [LV_DISP_N-1:0] lv_dis_src1_valid;
  output wire [LV_DISP_N-1:0] lv_dis_src1_class;
  output wire [LV_DISP_N*LV_PREG_W-1:0] lv_dis_src1_preg;
  output wire [LV_DISP_N-1:0] lv_dis_src2_valid;
  output wire [LV_DISP_N-1:0] lv_dis_src2_class;
  output wire [LV_DISP_N*LV_PREG_W-1:0] lv_dis_src2_preg;
  output wire [LV_DISP_N-1:0] lv_dis_src3_valid;
  output wire [LV_DISP_N-1:0] lv_dis_src3_class;
  output wire [LV_DISP_N*LV_PREG_W-1:0] lv_dis_src3_preg;
  output wire [LV_DISP_N-1:0] lv_dis_dst_valid;
  output wire [LV_DISP_N-1:0] lv_dis_dst_class;
  output wire [LV_DISP_N*LV_LREG_W-1:0] lv_dis_dst_lreg;
  output wire [LV_DISP_N*LV_PREG_W-1:0] lv_dis_dst_preg;
  output wire [LV_DISP_N*LV_PREG_W-1:0] lv_dis_dst_old;
  output wire [LV_DISP_N*LV_CFI_W-1:0] lv_dis_cfi;
  output wire [LV_DISP_N*LV_SLOT_W-1:0] lv_dis_br_slot;
  output wire [LV_DISP_N-1:0] lv_dis_pred_taken;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_dis_pred_target;
  output wire [LV_DISP_N-1:0] lv_dis_ckpt_valid;
  output wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_dis_ckpt;
  output wire [LV_DISP_N-1:0] lv_dis_tq_valid;
  output wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_dis_tq_idx;
  output wire [LV_DISP_N-1:0] lv_dis_blk_end;
  output wire [LV_DISP_N*LV_FLT_W-1:0] lv_dis_flt;
  output wire [LV_DISP_N*LV_VA_W-1:0] lv_dis_tval;
  output wire [LV_DISP_N*LV_ROLE_W-1:0] lv_dis_role;
  output wire [LV_DISP_N*LV_GTAG_W-1:0] lv_dis_gtag;
  output wire [LV_DISP_N-1:0] lv_dis_path;

  // Region status
  output wire lv_rgn_valid;
  input wire lv_rgn_ready;
  output wire [LV_GTAG_W-1:0] lv_rgn_gtag;
  output wire lv_rgn_diverged;

  // Resolution, two slots, slot 0 older
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  input wire [LV_RES_N*LV_TQ_IDX_W-1:0] lv_res_tq_idx;
  input wire [LV_RES_N-1:0] lv_res_taken;
  input wire [LV_RES_N*LV_VA_W-1:0] lv_res_target;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire [LV_RES_N-1:0] lv_res_oldq;

  // Retirement, six slots in program order
  input wire [LV_DISP_N-1:0] lv_ret_valid;
  input wire [LV_DISP_N-1:0] lv_ret_tq_valid;
  input wire [LV_DISP_N*LV_TQ_IDX_W-1:0] lv_ret_tq_idx;
  input wire [LV_DISP_N-1:0] lv_ret_blk_end;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_ret_pc;
  input wire [LV_DISP_N-1:0] lv_ret_rvc;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_ret_cfi;
  input wire [LV_DISP_N*LV_SLOT_W-1:0] lv_ret_br_slot;
  input wire [LV_DISP_N-1:0] lv_ret_taken;
  input wire [LV_DISP_N*LV_VA_W-1:0] lv_ret_target;
  input wire [LV_DISP_N-1:0] lv_ret_dst_valid;
  input wire [LV_DISP_N-1:0] lv_ret_dst_class;
  input wire [LV_DISP_N*LV_LREG_W-1:0] lv_ret_dst_lreg;
  input wire [LV_DISP_N*LV_PREG_W-1:0] lv_ret_dst_preg;
  input wire [LV_DISP_N*LV_PREG_W-1:0] lv_ret_dst_old;
  input wire [LV_DISP_N-1:0] lv_ret_false_path;
  input wire [LV_DISP_N*LV_ROLE_W-1:0] lv_ret_role;

  // Back-end redirect
  input wire lv_bred_valid;
  input wire [LV_BRK_W-1:0] lv_bred_kind;
  input wire [LV_VA_W-1:0] lv_bred_target;
  input wire [LV_PRIV_W-1:0] lv_bred_priv;
  input wire [LV_XLEN-1:0] lv_bred_satp;
  input wire lv_bred_sf_vaddr_valid;
  input wire [LV_VA_W-1:0] lv_bred_sf_vaddr;
  input wire lv_bred_sf_asid_valid;
  input wire [LV_ASID_W-1:0] lv_bred_sf_asid;

  // Control registers
  input wire lv_csr_req_valid;
  output wire lv_csr_req_ready;
  input wire [LV_CSR_ADDR_W-1:0] lv_csr_req_addr;
  input wire lv_csr_req_write;
  input wire [LV_CSR_DATA_W-1:0] lv_csr_req_wdata;
  output wire lv_csr_resp_valid;
  output wire [LV_CSR_DATA_W-1:0] lv_csr_resp_rdata;
  output wire lv_csr_resp_err;

  // =============================================================================
  // Predictor pipeline, p0 to p2
  // =============================================================================

  wire                               lv_bp_valid_p0;
  wire [                LV_VA_W-1:0] lv_bp_pc_p0;
  wire [              LV_PATH_W-1:0] lv_bp_path_p0;

  // L0 BTB result in p0
  wire                               lv_l0_hit_p0;
  wire [              2*LV_SI_W-1:0] lv_l0_slot_p0;
  wire [            LV_FB_SLOTS-1:0] lv_l0_taken_p0;
  wire [                LV_VA_W-1:0] lv_l0_target_p0;

  // Main BTB result in p1
  wire                               lv_btb_hit_p1;
  wire [              2*LV_SI_W-1:0] lv_btb_slot_p1;
  wire [              2*LV_VA_W-1:0] lv_btb_target_p1;
  wire [          LV_BTB_META_W-1:0] lv_btb_meta_p1;

  // Return stack and indirect target in p2
  wire [                LV_VA_W-1:0] lv_ras_top_p2;
  wire                               lv_ind_hit_p2;
  wire [                LV_VA_W-1:0] lv_ind_target_p2;
  wire                               lv_ras_push_p2;
  wire                               lv_ras_pop_p2;
  wire [                LV_VA_W-1:0] lv_ras_addr_p2;
  wire [          LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  // Return stack repair and committed copy
  wire                               lv_ras_fix_valid;
  wire [          LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  wire                               lv_ras_fix_push;
  wire                               lv_ras_fix_pop;
  wire [                LV_VA_W-1:0] lv_ras_fix_addr;
  wire                               lv_ras_cmt_restore;
  wire [               LV_RET_N-1:0] lv_ras_cmt_valid;
  wire [               LV_RET_N-1:0] lv_ras_cmt_push;
  wire [               LV_RET_N-1:0] lv_ras_cmt_pop;
  wire [       LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  // L0 fill and table training
  wire                               lv_l0_wr_valid;
  wire [                LV_VA_W-1:0] lv_l0_wr_pc;
  wire [              2*LV_SI_W-1:0] lv_l0_wr_slot;
  wire [            LV_FB_SLOTS-1:0] lv_l0_wr_taken;
  wire [                LV_VA_W-1:0] lv_l0_wr_target;
  wire                               lv_btb_upd_valid;
  wire                               lv_btb_upd_ready;
  wire [                LV_VA_W-1:0] lv_btb_upd_pc;
  wire [              2*LV_SI_W-1:0] lv_btb_upd_slot;
  wire [              2*LV_VA_W-1:0] lv_btb_upd_target;
  wire [          LV_BTB_META_W-1:0] lv_btb_upd_meta;
  wire                               lv_ind_upd_valid;
  wire [                LV_VA_W-1:0] lv_ind_upd_pc;
  wire [              LV_PATH_W-1:0] lv_ind_upd_path;
  wire [                LV_VA_W-1:0] lv_ind_upd_target;
  wire                               lv_btb_steal_p0;

  // Direction predictor
  wire [            LV_FB_SLOTS-1:0] lv_bpd_taken_p1;
  wire [            LV_FB_SLOTS-1:0] lv_bpd_taken_p2;
  wire [          LV_BPD_META_W-1:0] lv_bpd_meta_p2;
  wire [              LV_HIST_W-1:0] lv_bpd_hist_p2;
  wire                               lv_bpd_steal_p0;
  wire [            LV_FB_SLOTS-1:0] lv_hist_shift_p2;
  wire [            LV_FB_SLOTS-1:0] lv_hist_bits_p2;
  wire                               lv_hist_path_valid_p2;
  wire [                LV_VA_W-1:0] lv_hist_path_tgt_p2;
  wire                               lv_hist_fix_valid;
  wire [              LV_HIST_W-1:0] lv_hist_fix_state;
  wire [            LV_FB_SLOTS-1:0] lv_hist_fix_shift;
  wire [              LV_FB_SLOTS:0] lv_hist_fix_bits;
  wire                               lv_hist_fix_path_valid;
  wire [                LV_VA_W-1:0] lv_hist_fix_path_tgt;
  wire                               lv_hist_cmt_restore;
  wire [               LV_RET_N-1:0] lv_hist_cmt_br;
  wire [               LV_RET_N-1:0] lv_hist_cmt_taken;
  wire [       LV_RET_N*LV_VA_W-1:0] lv_hist_cmt_tgt;
  wire                               lv_bpd_upd_valid;
  wire                               lv_bpd_upd_ready;
  wire [                LV_VA_W-1:0] lv_bpd_upd_pc;
  wire [          LV_BPD_META_W-1:0] lv_bpd_upd_meta;
  wire [            LV_FB_SLOTS-1:0] lv_bpd_upd_cond;
  wire [            LV_FB_SLOTS-1:0] lv_bpd_upd_taken;
  wire                               lv_bpd_upd_lost;

  // =============================================================================
  // Fetch, f0 to f2
  // =============================================================================

  wire                               lv_fetch_valid_f0;
  wire                               lv_fetch_ready_f0;
  wire                               lv_ic_fetch_valid_f0;
  wire                               lv_ic_fetch_ready_f0;
  wire [                LV_VA_W-1:0] lv_fetch_pc_f0;
  wire [           LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  wire                               lv_pf_valid;
  wire                               lv_pf_ready;
  wire [                LV_VA_W-1:0] lv_pf_vaddr;

  // Flush from redirect arbitration
  wire                               lv_flush_all;
  wire [               LV_FTQ_N-1:0] lv_flush_mask;
  wire                               lv_flush_be;
  wire                               lv_flush_ckpt_valid;
  wire [          LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Override events for the performance counters
  wire                               lv_evt_rdr_p2;
  wire                               lv_evt_rdr_p1;

  // ITLB lookup for the cache
  wire                               lv_tlb_req_valid_f0;
  wire [                LV_VA_W-1:0] lv_tlb_req_vaddr_f0;
  wire                               lv_tlb_req_pf_f0;
  wire                               lv_tlb_kill_f1;
  wire                               lv_tlb_resp_valid_f1;
  wire [               LV_PPN_W-1:0] lv_tlb_resp_ppn_f1;
  wire [               LV_FLT_W-1:0] lv_tlb_resp_flt_f1;
  wire                               lv_tlb_resp_miss_f1;

  // Cache to aligner
  wire                               lv_ic_valid_f1;
  wire                               lv_ic_ready_f1;
  wire [                LV_VA_W-1:0] lv_ic_pc_f1;
  wire [           LV_FTQ_IDX_W-1:0] lv_ic_idx_f1;
  wire [          8*LV_FB_BYTES-1:0] lv_ic_data_f1;
  wire [               LV_FLT_W-1:0] lv_ic_flt_f1;
  wire [             LV_FB_HW_W-1:0] lv_ic_flt_hw_f1;

  // Block information for the aligner
  wire                               lv_drop_f2;
  wire                               lv_fix_valid_p2;
  wire [            LV_FB_END_W-1:0] lv_fix_end_p2;
  wire                               lv_fix_taken_p2;
  wire [                LV_VA_W-1:0] lv_fix_target_p2;
  wire                               lv_al_take_f1;
  wire [           LV_FTQ_IDX_W-1:0] lv_al_idx_f1;
  wire [            LV_FB_END_W-1:0] lv_fbi_end_f1;
  wire                               lv_fbi_taken_f1;
  wire                               lv_fbi_tslot_f1;
  wire [                LV_VA_W-1:0] lv_fbi_target_f1;
  wire [              2*LV_SI_W-1:0] lv_fbi_slot_f1;

  // Predecode redirect
  wire                               lv_pd_valid_f2;
  wire [           LV_FTQ_IDX_W-1:0] lv_pd_idx_f2;
  wire [             LV_FB_HW_W-1:0] lv_pd_off_f2;
  wire                               lv_pd_rvc_f2;
  wire [               LV_CFI_W-1:0] lv_pd_cfi_f2;
  wire [                LV_VA_W-1:0] lv_pd_target_f2;

  // Predication in the prediction pipeline
  wire [            LV_FB_SLOTS-1:0] lv_pred_force_p2;
  wire [            LV_FB_SLOTS-1:0] lv_pred_guard_dir_p2;
  wire [                LV_VA_W-1:0] lv_pred_guard_tgt_p2;
  wire [            LV_FB_SLOTS-1:0] lv_pred_jcand_p2;
  wire [                LV_VA_W-1:0] lv_pred_jtarget_p2;
  wire                               lv_pred_gmoved_p2;
  wire                               lv_pred_jmoved_p2;
  wire [            LV_FB_SLOTS-1:0] lv_pred_noshift_p2;
  wire [         LV_PRED_META_W-1:0] lv_pred_meta_p2;
  wire                               lv_blk_live_p1;
  wire [           LV_FTQ_IDX_W-1:0] lv_blk_idx_p1;
  wire                               lv_blk_live_p2;
  wire                               lv_blk_upd_p2;
  wire                               lv_blk_final_p2;
  wire [           LV_FTQ_IDX_W-1:0] lv_blk_idx_p2;
  wire [              2*LV_SI_W-1:0] lv_blk_slot_p1;
  wire [              2*LV_VA_W-1:0] lv_blk_tgts_p1;
  wire [                LV_VA_W-1:0] lv_blk_target_p1;
  wire                               lv_blk_taken_p2;
  wire                               lv_blk_tslot_p2;
  wire [            LV_FB_END_W-1:0] lv_blk_end_p2;

  // Predication-table training
  wire                               lv_pred_trn_valid;
  wire [                LV_VA_W-1:0] lv_pred_trn_pc;
  wire [              2*LV_SI_W-1:0] lv_pred_trn_slot;
  wire [            LV_FB_SLOTS-1:0] lv_pred_trn_cond;
  wire [            LV_FB_SLOTS-1:0] lv_pred_trn_taken;
  wire [         LV_PRED_META_W-1:0] lv_pred_trn_meta;

  // Region fields for the aligner
  wire                               lv_rgn_valid_f1;
  wire [          LV_PRED_IDX_W-1:0] lv_rgn_entry_f1;
  wire                               lv_rgn_guard_f1;
  wire [             LV_FB_HW_W-1:0] lv_rgn_goff_f1;
  wire                               lv_rgn_jumper_f1;
  wire [             LV_FB_HW_W-1:0] lv_rgn_joff_f1;
  wire                               lv_rgn_adopt_f1;
  wire [            LV_FB_END_W-1:0] lv_rgn_adopt_lo_f1;
  wire [            LV_FB_END_W-1:0] lv_rgn_adopt_hi_f1;
  wire [                LV_VA_W-1:0] lv_rgn_reconv_f1;
  wire [                LV_VA_W-1:0] lv_rgn_target_f1;
  wire [                LV_VA_W-1:0] lv_rgn_gpc_f1;
  wire                               lv_rgn_type3_f1;
  wire                               lv_rgn_grvc_f1;
  wire                               lv_pd_jumper_f2;

  // Predication units
  wire                               lv_ctl_pred_en;
  wire [      LV_CTL_BODY_MAX_W-1:0] lv_ctl_body_max;
  wire [              LV_PRED_N-1:0] lv_thr_allow;
  wire                               lv_conv_wr_valid;
  wire [                LV_VA_W-1:0] lv_conv_wr_pc;
  wire [              LV_CONV_W-1:0] lv_conv_wr_type;
  wire                               lv_conv_wr_backward;
  wire [                LV_VA_W-1:0] lv_conv_wr_target;
  wire [                LV_VA_W-1:0] lv_conv_wr_reconv;
  wire [              LV_SIZE_W-1:0] lv_conv_wr_size;
  wire                               lv_pred_new_valid;
  wire [          LV_PRED_IDX_W-1:0] lv_pred_new_entry;
  wire                               lv_pred_inv_valid;
  wire [          LV_PRED_IDX_W-1:0] lv_pred_inv_entry;
  wire                               lv_pred_flush_avoid;
  wire [          LV_PRED_IDX_W-1:0] lv_pred_rd_entry_ib;
  wire [              LV_CONV_W-1:0] lv_pred_rd_type_ib;
  wire                               lv_pred_rd_back_ib;
  wire [                LV_VA_W-1:0] lv_pred_rd_target_ib;
  wire [                LV_VA_W-1:0] lv_pred_rd_reconv_ib;
  wire [       LV_RES_N*LV_VA_W-1:0] lv_res_pc;
  wire [               LV_RES_N-1:0] lv_res_cond;
  wire [               LV_RES_N-1:0] lv_res_guard;

  // =============================================================================
  // Instruction buffer to decode
  // =============================================================================

  wire [              LV_DISP_N-1:0] lv_ib_valid;
  wire                               lv_ib_ready;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_ib_pc;
  wire [           LV_DISP_N*32-1:0] lv_ib_insn;
  wire [              LV_DISP_N-1:0] lv_ib_rvc;
  wire [ LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_ib_ftq_idx;
  wire [              LV_DISP_N-1:0] lv_ib_blk_end;
  wire [              LV_DISP_N-1:0] lv_ib_pred_taken;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_ib_pred_target;
  wire [    LV_DISP_N*LV_SLOT_W-1:0] lv_ib_br_slot;
  wire [     LV_DISP_N*LV_FLT_W-1:0] lv_ib_flt;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_ib_tval;
  wire [              LV_DISP_N-1:0] lv_ib_rgn_valid;
  wire [LV_DISP_N*LV_PRED_IDX_W-1:0] lv_ib_rgn_entry;
  wire [              LV_DISP_N-1:0] lv_ib_rgn_guard;
  wire [              LV_DISP_N-1:0] lv_ib_rgn_jumper;

  // =============================================================================
  // Rename to the FTQ
  // =============================================================================

  wire [              LV_DISP_N-1:0] lv_r2_valid;
  wire [ LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_r2_ftq_idx;
  wire [              LV_DISP_N-1:0] lv_r2_blk_end;
  wire [              LV_DISP_N-1:0] lv_r2_tq_new;
  wire [  LV_DISP_N*LV_TQ_IDX_W-1:0] lv_r2_tq_idx;
  wire [              LV_DISP_N-1:0] lv_r2_ckpt_valid;
  wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_r2_ckpt;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_r2_pc;
  wire [              LV_DISP_N-1:0] lv_r2_rvc;
  wire [     LV_DISP_N*LV_CFI_W-1:0] lv_r2_cfi;
  wire [    LV_DISP_N*LV_SLOT_W-1:0] lv_r2_br_slot;
  wire [              LV_DISP_N-1:0] lv_r2_pred_taken;
  wire [    LV_DISP_N*LV_ROLE_W-1:0] lv_r2_role;
  wire [              LV_TQ_IDX_W:0] lv_tq_head;
  wire                               lv_evt_stall_preg;

  // Decode to rename
  wire [              LV_DISP_N-1:0] lv_de_valid;
  wire                               lv_de_ready;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_de_pc;
  wire [    LV_DISP_N*LV_INSN_W-1:0] lv_de_insn;
  wire [              LV_DISP_N-1:0] lv_de_rvc;
  wire [ LV_DISP_N*LV_FTQ_IDX_W-1:0] lv_de_ftq_idx;
  wire [              LV_DISP_N-1:0] lv_de_blk_end;
  wire [              LV_DISP_N-1:0] lv_de_pred_taken;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_de_pred_target;
  wire [    LV_DISP_N*LV_SLOT_W-1:0] lv_de_br_slot;
  wire [      LV_DISP_N*LV_FU_W-1:0] lv_de_fu;
  wire [      LV_DISP_N*LV_OP_W-1:0] lv_de_op;
  wire [    LV_DISP_N*LV_INSN_W-1:0] lv_de_imm;
  wire [              LV_DISP_N-1:0] lv_de_use_imm;
  wire [              LV_DISP_N-1:0] lv_de_src1_valid;
  wire [              LV_DISP_N-1:0] lv_de_src1_class;
  wire [    LV_DISP_N*LV_LREG_W-1:0] lv_de_src1_lreg;
  wire [              LV_DISP_N-1:0] lv_de_src2_valid;
  wire [              LV_DISP_N-1:0] lv_de_src2_class;
  wire [    LV_DISP_N*LV_LREG_W-1:0] lv_de_src2_lreg;
  wire [              LV_DISP_N-1:0] lv_de_src3_valid;
  wire [              LV_DISP_N-1:0] lv_de_src3_class;
  wire [    LV_DISP_N*LV_LREG_W-1:0] lv_de_src3_lreg;
  wire [              LV_DISP_N-1:0] lv_de_dst_valid;
  wire [              LV_DISP_N-1:0] lv_de_dst_class;
  wire [    LV_DISP_N*LV_LREG_W-1:0] lv_de_dst_lreg;
  wire [     LV_DISP_N*LV_CFI_W-1:0] lv_de_cfi;
  wire [              LV_DISP_N-1:0] lv_de_ckpt_valid;
  wire [          LV_CKPT_IDX_W-1:0] lv_de_ckpt;
  wire [     LV_DISP_N*LV_FLT_W-1:0] lv_de_flt;
  wire [      LV_DISP_N*LV_VA_W-1:0] lv_de_tval;
  wire [    LV_DISP_N*LV_ROLE_W-1:0] lv_de_role;
  wire [    LV_DISP_N*LV_GTAG_W-1:0] lv_de_gtag;
  wire [              LV_DISP_N-1:0] lv_de_path;

  // Decode events for the performance counters
  wire                               lv_evt_stall_ckpt;
  wire                               lv_evt_stall_gtag;
  wire                               lv_evt_rgn_open;

  // Predication
  wire [     LV_CTL_LEARN_WIN_W-1:0] lv_ctl_learn_win;
  wire                               lv_crit_cand_valid;
  wire [                LV_VA_W-1:0] lv_crit_cand_pc;
  wire                               lv_conv_cand_ready;
  wire                               lv_conv_done_valid;
  wire [                LV_VA_W-1:0] lv_conv_done_pc;
  wire                               lv_conv_done_ok;

  // =============================================================================
  // Units
  // =============================================================================

  lv_ftq u_ftq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_bp_valid_p0        (lv_bp_valid_p0),
      .lv_bp_pc_p0           (lv_bp_pc_p0),
      .lv_bp_path_p0         (lv_bp_path_p0),
      .lv_l0_hit_p0          (lv_l0_hit_p0),
      .lv_l0_slot_p0         (lv_l0_slot_p0),
      .lv_l0_taken_p0        (lv_l0_taken_p0),
      .lv_l0_target_p0       (lv_l0_target_p0),
      .lv_btb_hit_p1         (lv_btb_hit_p1),
      .lv_btb_slot_p1        (lv_btb_slot_p1),
      .lv_btb_target_p1      (lv_btb_target_p1),
      .lv_btb_meta_p1        (lv_btb_meta_p1),
      .lv_ras_top_p2         (lv_ras_top_p2),
      .lv_ind_hit_p2         (lv_ind_hit_p2),
      .lv_ind_target_p2      (lv_ind_target_p2),
      .lv_ras_push_p2        (lv_ras_push_p2),
      .lv_ras_pop_p2         (lv_ras_pop_p2),
      .lv_ras_addr_p2        (lv_ras_addr_p2),
      .lv_ras_ckpt_p2        (lv_ras_ckpt_p2),
      .lv_ras_fix_valid      (lv_ras_fix_valid),
      .lv_ras_fix_ckpt       (lv_ras_fix_ckpt),
      .lv_ras_fix_push       (lv_ras_fix_push),
      .lv_ras_fix_pop        (lv_ras_fix_pop),
      .lv_ras_fix_addr       (lv_ras_fix_addr),
      .lv_ras_cmt_restore    (lv_ras_cmt_restore),
      .lv_ras_cmt_valid      (lv_ras_cmt_valid),
      .lv_ras_cmt_push       (lv_ras_cmt_push),
      .lv_ras_cmt_pop        (lv_ras_cmt_pop),
      .lv_ras_cmt_addr       (lv_ras_cmt_addr),
      .lv_l0_wr_valid        (lv_l0_wr_valid),
      .lv_l0_wr_pc           (lv_l0_wr_pc),
      .lv_l0_wr_slot         (lv_l0_wr_slot),
      .lv_l0_wr_taken        (lv_l0_wr_taken),
      .lv_l0_wr_target       (lv_l0_wr_target),
      .lv_btb_upd_valid      (lv_btb_upd_valid),
      .lv_btb_upd_ready      (lv_btb_upd_ready),
      .lv_btb_upd_pc         (lv_btb_upd_pc),
      .lv_btb_upd_slot       (lv_btb_upd_slot),
      .lv_btb_upd_target     (lv_btb_upd_target),
      .lv_btb_upd_meta       (lv_btb_upd_meta),
      .lv_ind_upd_valid      (lv_ind_upd_valid),
      .lv_ind_upd_pc         (lv_ind_upd_pc),
      .lv_ind_upd_path       (lv_ind_upd_path),
      .lv_ind_upd_target     (lv_ind_upd_target),
      .lv_btb_steal_p0       (lv_btb_steal_p0),
      .lv_bpd_taken_p1       (lv_bpd_taken_p1),
      .lv_bpd_taken_p2       (lv_bpd_taken_p2),
      .lv_pred_noshift_p2    (lv_pred_noshift_p2),
      .lv_bpd_meta_p2        (lv_bpd_meta_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
      .lv_bpd_steal_p0       (lv_bpd_steal_p0),
      .lv_hist_shift_p2      (lv_hist_shift_p2),
      .lv_hist_bits_p2       (lv_hist_bits_p2),
      .lv_hist_path_valid_p2 (lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2   (lv_hist_path_tgt_p2),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_hist_cmt_restore   (lv_hist_cmt_restore),
      .lv_hist_cmt_br        (lv_hist_cmt_br),
      .lv_hist_cmt_taken     (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt       (lv_hist_cmt_tgt),
      .lv_bpd_upd_valid      (lv_bpd_upd_valid),
      .lv_bpd_upd_ready      (lv_bpd_upd_ready),
      .lv_bpd_upd_pc         (lv_bpd_upd_pc),
      .lv_bpd_upd_meta       (lv_bpd_upd_meta),
      .lv_bpd_upd_cond       (lv_bpd_upd_cond),
      .lv_bpd_upd_taken      (lv_bpd_upd_taken),
      .lv_bpd_upd_lost       (lv_bpd_upd_lost),
      .lv_fetch_valid_f0     (lv_fetch_valid_f0),
      .lv_fetch_ready_f0     (lv_fetch_ready_f0),
      .lv_fetch_pc_f0        (lv_fetch_pc_f0),
      .lv_fetch_idx_f0       (lv_fetch_idx_f0),
      .lv_pf_valid           (lv_pf_valid),
      .lv_pf_ready           (lv_pf_ready),
      .lv_pf_vaddr           (lv_pf_vaddr),
      .lv_flush_all          (lv_flush_all),
      .lv_flush_mask         (lv_flush_mask),
      .lv_flush_be           (lv_flush_be),
      .lv_flush_ckpt_valid   (lv_flush_ckpt_valid),
      .lv_flush_ckpt         (lv_flush_ckpt),
      .lv_evt_rdr_p2         (lv_evt_rdr_p2),
      .lv_evt_rdr_p1         (lv_evt_rdr_p1),
      .lv_al_take_f1         (lv_al_take_f1),
      .lv_al_idx_f1          (lv_al_idx_f1),
      .lv_fbi_end_f1         (lv_fbi_end_f1),
      .lv_fbi_taken_f1       (lv_fbi_taken_f1),
      .lv_fbi_tslot_f1       (lv_fbi_tslot_f1),
      .lv_fbi_target_f1      (lv_fbi_target_f1),
      .lv_fbi_slot_f1        (lv_fbi_slot_f1),
      .lv_drop_f2            (lv_drop_f2),
      .lv_fix_valid_p2       (lv_fix_valid_p2),
      .lv_fix_end_p2         (lv_fix_end_p2),
      .lv_fix_taken_p2       (lv_fix_taken_p2),
      .lv_fix_target_p2      (lv_fix_target_p2),
      .lv_pd_valid_f2        (lv_pd_valid_f2),
      .lv_pd_idx_f2          (lv_pd_idx_f2),
      .lv_pd_off_f2          (lv_pd_off_f2),
      .lv_pd_rvc_f2          (lv_pd_rvc_f2),
      .lv_pd_cfi_f2          (lv_pd_cfi_f2),
      .lv_pd_target_f2       (lv_pd_target_f2),
      .lv_r2_valid           (lv_r2_valid),
      .lv_r2_ftq_idx         (lv_r2_ftq_idx),
      .lv_r2_blk_end         (lv_r2_blk_end),
      .lv_r2_tq_new          (lv_r2_tq_new),
      .lv_r2_tq_idx          (lv_r2_tq_idx),
      .lv_r2_ckpt_valid      (lv_r2_ckpt_valid),
      .lv_r2_ckpt            (lv_r2_ckpt),
      .lv_r2_pc              (lv_r2_pc),
      .lv_r2_rvc             (lv_r2_rvc),
      .lv_r2_cfi             (lv_r2_cfi),
      .lv_r2_br_slot         (lv_r2_br_slot),
      .lv_r2_pred_taken      (lv_r2_pred_taken),
      .lv_r2_role            (lv_r2_role),
      .lv_tq_head            (lv_tq_head),
      .lv_res_valid          (lv_res_valid),
      .lv_res_ckpt           (lv_res_ckpt),
      .lv_res_tq_idx         (lv_res_tq_idx),
      .lv_res_taken          (lv_res_taken),
      .lv_res_target         (lv_res_target),
      .lv_res_mispredict     (lv_res_mispredict),
      .lv_res_diverged       (lv_res_diverged),
      .lv_ret_valid          (lv_ret_valid),
      .lv_ret_tq_valid       (lv_ret_tq_valid),
      .lv_ret_tq_idx         (lv_ret_tq_idx),
      .lv_ret_blk_end        (lv_ret_blk_end),
      .lv_ret_pc             (lv_ret_pc),
      .lv_ret_rvc            (lv_ret_rvc),
      .lv_ret_cfi            (lv_ret_cfi),
      .lv_ret_br_slot        (lv_ret_br_slot),
      .lv_ret_taken          (lv_ret_taken),
      .lv_ret_target         (lv_ret_target),
      .lv_ret_false_path     (lv_ret_false_path),
      .lv_ret_role           (lv_ret_role),
      .lv_bred_valid         (lv_bred_valid),
      .lv_bred_kind          (lv_bred_kind),
      .lv_bred_target        (lv_bred_target),
      .lv_pred_force_p2      (lv_pred_force_p2),
      .lv_pred_guard_dir_p2  (lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2  (lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2      (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2    (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2     (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2     (lv_pred_jmoved_p2),
      .lv_pred_meta_p2       (lv_pred_meta_p2),
      .lv_blk_live_p1        (lv_blk_live_p1),
      .lv_blk_idx_p1         (lv_blk_idx_p1),
      .lv_blk_live_p2        (lv_blk_live_p2),
      .lv_blk_upd_p2         (lv_blk_upd_p2),
      .lv_blk_final_p2       (lv_blk_final_p2),
      .lv_blk_idx_p2         (lv_blk_idx_p2),
      .lv_blk_slot_p1        (lv_blk_slot_p1),
      .lv_blk_tgts_p1        (lv_blk_tgts_p1),
      .lv_blk_target_p1      (lv_blk_target_p1),
      .lv_blk_taken_p2       (lv_blk_taken_p2),
      .lv_blk_tslot_p2       (lv_blk_tslot_p2),
      .lv_blk_end_p2         (lv_blk_end_p2),
      .lv_pred_trn_valid     (lv_pred_trn_valid),
      .lv_pred_trn_pc        (lv_pred_trn_pc),
      .lv_pred_trn_slot      (lv_pred_trn_slot),
      .lv_pred_trn_cond      (lv_pred_trn_cond),
      .lv_pred_trn_taken     (lv_pred_trn_taken),
      .lv_pred_trn_meta      (lv_pred_trn_meta)
  );

  lv_bpd #(
      .TAGE_NUM(TAGE_NUM)
  ) u_bpd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_bp_valid_p0        (lv_bp_valid_p0),
      .lv_bp_pc_p0           (lv_bp_pc_p0),
      .lv_bp_path_p0         (lv_bp_path_p0),
      .lv_bpd_taken_p1       (lv_bpd_taken_p1),
      .lv_bpd_taken_p2       (lv_bpd_taken_p2),
      .lv_bpd_meta_p2        (lv_bpd_meta_p2),
      .lv_bpd_hist_p2        (lv_bpd_hist_p2),
      .lv_bpd_steal_p0       (lv_bpd_steal_p0),
      .lv_flush_all          (lv_flush_all),
      .lv_hist_shift_p2      (lv_hist_shift_p2),
      .lv_hist_bits_p2       (lv_hist_bits_p2),
      .lv_hist_path_valid_p2 (lv_hist_path_valid_p2),
      .lv_hist_path_tgt_p2   (lv_hist_path_tgt_p2),
      .lv_hist_fix_valid     (lv_hist_fix_valid),
      .lv_hist_fix_state     (lv_hist_fix_state),
      .lv_hist_fix_shift     (lv_hist_fix_shift),
      .lv_hist_fix_bits      (lv_hist_fix_bits),
      .lv_hist_fix_path_valid(lv_hist_fix_path_valid),
      .lv_hist_fix_path_tgt  (lv_hist_fix_path_tgt),
      .lv_hist_cmt_restore   (lv_hist_cmt_restore),
      .lv_hist_cmt_br        (lv_hist_cmt_br),
      .lv_hist_cmt_taken     (lv_hist_cmt_taken),
      .lv_hist_cmt_tgt       (lv_hist_cmt_tgt),
      .lv_bpd_upd_valid      (lv_bpd_upd_valid),
      .lv_bpd_upd_ready      (lv_bpd_upd_ready),
      .lv_bpd_upd_pc         (lv_bpd_upd_pc),
      .lv_bpd_upd_meta       (lv_bpd_upd_meta),
      .lv_bpd_upd_cond       (lv_bpd_upd_cond),
      .lv_bpd_upd_taken      (lv_bpd_upd_taken),
      .lv_bpd_upd_lost       (lv_bpd_upd_lost)
  );

  lv_btb u_btb (
      .clk               (clk),
      .rst_n             (rst_n),
      .lv_bp_valid_p0    (lv_bp_valid_p0),
      .lv_bp_pc_p0       (lv_bp_pc_p0),
      .lv_bp_path_p0     (lv_bp_path_p0),
      .lv_l0_hit_p0      (lv_l0_hit_p0),
      .lv_l0_slot_p0     (lv_l0_slot_p0),
      .lv_l0_taken_p0    (lv_l0_taken_p0),
      .lv_l0_target_p0   (lv_l0_target_p0),
      .lv_btb_hit_p1     (lv_btb_hit_p1),
      .lv_btb_slot_p1    (lv_btb_slot_p1),
      .lv_btb_target_p1  (lv_btb_target_p1),
      .lv_btb_meta_p1    (lv_btb_meta_p1),
      .lv_ras_top_p2     (lv_ras_top_p2),
      .lv_ind_hit_p2     (lv_ind_hit_p2),
      .lv_ind_target_p2  (lv_ind_target_p2),
      .lv_ras_push_p2    (lv_ras_push_p2),
      .lv_ras_pop_p2     (lv_ras_pop_p2),
      .lv_ras_addr_p2    (lv_ras_addr_p2),
      .lv_ras_ckpt_p2    (lv_ras_ckpt_p2),
      .lv_ras_fix_valid  (lv_ras_fix_valid),
      .lv_ras_fix_ckpt   (lv_ras_fix_ckpt),
      .lv_ras_fix_push   (lv_ras_fix_push),
      .lv_ras_fix_pop    (lv_ras_fix_pop),
      .lv_ras_fix_addr   (lv_ras_fix_addr),
      .lv_ras_cmt_restore(lv_ras_cmt_restore),
      .lv_ras_cmt_valid  (lv_ras_cmt_valid),
      .lv_ras_cmt_push   (lv_ras_cmt_push),
      .lv_ras_cmt_pop    (lv_ras_cmt_pop),
      .lv_ras_cmt_addr   (lv_ras_cmt_addr),
      .lv_l0_wr_valid    (lv_l0_wr_valid),
      .lv_l0_wr_pc       (lv_l0_wr_pc),
      .lv_l0_wr_slot     (lv_l0_wr_slot),
      .lv_l0_wr_taken    (lv_l0_wr_taken),
      .lv_l0_wr_target   (lv_l0_wr_target),
      .lv_btb_upd_valid  (lv_btb_upd_valid),
      .lv_btb_upd_ready  (lv_btb_upd_ready),
      .lv_btb_upd_pc     (lv_btb_upd_pc),
      .lv_btb_upd_slot   (lv_btb_upd_slot),
      .lv_btb_upd_target (lv_btb_upd_target),
      .lv_btb_upd_meta   (lv_btb_upd_meta),
      .lv_ind_upd_valid  (lv_ind_upd_valid),
      .lv_ind_upd_pc     (lv_ind_upd_pc),
      .lv_ind_upd_path   (lv_ind_upd_path),
      .lv_ind_upd_target (lv_ind_upd_target),
      .lv_btb_steal_p0   (lv_btb_steal_p0)
  );

  // Every fetch goes to the cache while the micro-op cache is not in the build
  assign lv_ic_fetch_valid_f0 = lv_fetch_valid_f0;
  assign lv_fetch_ready_f0    = lv_ic_fetch_ready_f0;

  lv_icache u_icache (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_fetch_valid_f0   (lv_ic_fetch_valid_f0),
      .lv_fetch_ready_f0   (lv_ic_fetch_ready_f0),
      .lv_fetch_pc_f0      (lv_fetch_pc_f0),
      .lv_fetch_idx_f0     (lv_fetch_idx_f0),
      .lv_pf_valid         (lv_pf_valid),
      .lv_pf_ready         (lv_pf_ready),
      .lv_pf_vaddr         (lv_pf_vaddr),
      .lv_flush_all        (lv_flush_all),
      .lv_flush_mask       (lv_flush_mask),
      .lv_fencei           (lv_bred_valid && (lv_bred_kind == LV_BRK_FENCEI)),
      .lv_tlb_req_valid_f0 (lv_tlb_req_valid_f0),
      .lv_tlb_req_vaddr_f0 (lv_tlb_req_vaddr_f0),
      .lv_tlb_req_pf_f0    (lv_tlb_req_pf_f0),
      .lv_tlb_kill_f1      (lv_tlb_kill_f1),
      .lv_tlb_resp_valid_f1(lv_tlb_resp_valid_f1),
      .lv_tlb_resp_ppn_f1  (lv_tlb_resp_ppn_f1),
      .lv_tlb_resp_flt_f1  (lv_tlb_resp_flt_f1),
      .lv_tlb_resp_miss_f1 (lv_tlb_resp_miss_f1),
      .lv_ic_valid_f1      (lv_ic_valid_f1),
      .lv_ic_ready_f1      (lv_ic_ready_f1),
      .lv_ic_pc_f1         (lv_ic_pc_f1),
      .lv_ic_idx_f1        (lv_ic_idx_f1),
      .lv_ic_data_f1       (lv_ic_data_f1),
      .lv_ic_flt_f1        (lv_ic_flt_f1),
      .lv_ic_flt_hw_f1     (lv_ic_flt_hw_f1),
      .lv_axi_arvalid      (lv_axi_arvalid),
      .lv_axi_arready      (lv_axi_arready),
      .lv_axi_arid         (lv_axi_arid),
      .lv_axi_araddr       (lv_axi_araddr),
      .lv_axi_arlen        (lv_axi_arlen),
      .lv_axi_arsize       (lv_axi_arsize),
      .lv_axi_arburst      (lv_axi_arburst),
      .lv_axi_arprot       (lv_axi_arprot),
      .lv_axi_rvalid       (lv_axi_rvalid),
      .lv_axi_rready       (lv_axi_rready),
      .lv_axi_rid          (lv_axi_rid),
      .lv_axi_rdata        (lv_axi_rdata),
      .lv_axi_rresp        (lv_axi_rresp),
      .lv_axi_rlast        (lv_axi_rlast)
  );

  lv_itlb u_itlb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lv_tlb_req_valid_f0   (lv_tlb_req_valid_f0),
      .lv_tlb_req_vaddr_f0   (lv_tlb_req_vaddr_f0),
      .lv_tlb_req_pf_f0      (lv_tlb_req_pf_f0),
      .lv_tlb_kill_f1        (lv_tlb_kill_f1),
      .lv_tlb_resp_valid_f1  (lv_tlb_resp_valid_f1),
      .lv_tlb_resp_ppn_f1    (lv_tlb_resp_ppn_f1),
      .lv_tlb_resp_flt_f1    (lv_tlb_resp_flt_f1),
      .lv_tlb_resp_miss_f1   (lv_tlb_resp_miss_f1),
      .lv_bred_valid         (lv_bred_valid),
      .lv_bred_kind          (lv_bred_kind),
      .lv_bred_priv          (lv_bred_priv),
      .lv_bred_satp          (lv_bred_satp),
      .lv_bred_sf_vaddr_valid(lv_bred_sf_vaddr_valid),
      .lv_bred_sf_vaddr      (lv_bred_sf_vaddr),
      .lv_bred_sf_asid_valid (lv_bred_sf_asid_valid),
      .lv_bred_sf_asid       (lv_bred_sf_asid),
      .lv_ptw_req_valid      (lv_ptw_req_valid),
      .lv_ptw_req_ready      (lv_ptw_req_ready),
      .lv_ptw_req_vaddr      (lv_ptw_req_vaddr),
      .lv_ptw_req_satp       (lv_ptw_req_satp),
      .lv_ptw_req_priv       (lv_ptw_req_priv),
      .lv_ptw_resp_valid     (lv_ptw_resp_valid),
      .lv_ptw_resp_ppn       (lv_ptw_resp_ppn),
      .lv_ptw_resp_level     (lv_ptw_resp_level),
      .lv_ptw_resp_perm      (lv_ptw_resp_perm),
      .lv_ptw_resp_pf        (lv_ptw_resp_pf),
      .lv_ptw_resp_af        (lv_ptw_resp_af)
  );

  lv_align u_align (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_flush_mask      (lv_flush_mask),
      .lv_ic_valid_f1     (lv_ic_valid_f1),
      .lv_ic_ready_f1     (lv_ic_ready_f1),
      .lv_ic_pc_f1        (lv_ic_pc_f1),
      .lv_ic_idx_f1       (lv_ic_idx_f1),
      .lv_ic_data_f1      (lv_ic_data_f1),
      .lv_ic_flt_f1       (lv_ic_flt_f1),
      .lv_ic_flt_hw_f1    (lv_ic_flt_hw_f1),
      .lv_al_take_f1      (lv_al_take_f1),
      .lv_al_idx_f1       (lv_al_idx_f1),
      .lv_fbi_end_f1      (lv_fbi_end_f1),
      .lv_fbi_taken_f1    (lv_fbi_taken_f1),
      .lv_fbi_tslot_f1    (lv_fbi_tslot_f1),
      .lv_fbi_target_f1   (lv_fbi_target_f1),
      .lv_fbi_slot_f1     (lv_fbi_slot_f1),
      .lv_drop_f2         (lv_drop_f2),
      .lv_fix_valid_p2    (lv_fix_valid_p2),
      .lv_fix_idx_p2      (lv_blk_idx_p2),
      .lv_fix_end_p2      (lv_fix_end_p2),
      .lv_fix_taken_p2    (lv_fix_taken_p2),
      .lv_fix_target_p2   (lv_fix_target_p2),
      .lv_rgn_valid_f1    (lv_rgn_valid_f1),
      .lv_rgn_entry_f1    (lv_rgn_entry_f1),
      .lv_rgn_guard_f1    (lv_rgn_guard_f1),
      .lv_rgn_goff_f1     (lv_rgn_goff_f1),
      .lv_rgn_jumper_f1   (lv_rgn_jumper_f1),
      .lv_rgn_joff_f1     (lv_rgn_joff_f1),
      .lv_rgn_adopt_f1    (lv_rgn_adopt_f1),
      .lv_rgn_adopt_lo_f1 (lv_rgn_adopt_lo_f1),
      .lv_rgn_adopt_hi_f1 (lv_rgn_adopt_hi_f1),
      .lv_rgn_reconv_f1   (lv_rgn_reconv_f1),
      .lv_rgn_target_f1   (lv_rgn_target_f1),
      .lv_rgn_gpc_f1      (lv_rgn_gpc_f1),
      .lv_rgn_type3_f1    (lv_rgn_type3_f1),
      .lv_rgn_grvc_f1     (lv_rgn_grvc_f1),
      .lv_pd_valid_f2     (lv_pd_valid_f2),
      .lv_pd_idx_f2       (lv_pd_idx_f2),
      .lv_pd_off_f2       (lv_pd_off_f2),
      .lv_pd_rvc_f2       (lv_pd_rvc_f2),
      .lv_pd_cfi_f2       (lv_pd_cfi_f2),
      .lv_pd_target_f2    (lv_pd_target_f2),
      .lv_pd_jumper_f2    (lv_pd_jumper_f2),
      .lv_ib_valid        (lv_ib_valid),
      .lv_ib_ready        (lv_ib_ready),
      .lv_ib_pc           (lv_ib_pc),
      .lv_ib_insn         (lv_ib_insn),
      .lv_ib_rvc          (lv_ib_rvc),
      .lv_ib_ftq_idx      (lv_ib_ftq_idx),
      .lv_ib_blk_end      (lv_ib_blk_end),
      .lv_ib_pred_taken   (lv_ib_pred_taken),
      .lv_ib_pred_target  (lv_ib_pred_target),
      .lv_ib_br_slot      (lv_ib_br_slot),
      .lv_ib_flt          (lv_ib_flt),
      .lv_ib_tval         (lv_ib_tval),
      .lv_ib_rgn_valid    (lv_ib_rgn_valid),
      .lv_ib_rgn_entry    (lv_ib_rgn_entry),
      .lv_ib_rgn_guard    (lv_ib_rgn_guard),
      .lv_ib_rgn_jumper   (lv_ib_rgn_jumper),
      .lv_pred_rd_entry_ib(lv_pred_rd_entry_ib)
  );

  lv_pred u_pred (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_ctl_pred_en      (lv_ctl_pred_en),
      .lv_ctl_body_max     (lv_ctl_body_max),
      .lv_thr_allow        (lv_thr_allow),
      .lv_conv_wr_valid    (lv_conv_wr_valid),
      .lv_conv_wr_pc       (lv_conv_wr_pc),
      .lv_conv_wr_type     (lv_conv_wr_type),
      .lv_conv_wr_backward (lv_conv_wr_backward),
      .lv_conv_wr_target   (lv_conv_wr_target),
      .lv_conv_wr_reconv   (lv_conv_wr_reconv),
      .lv_conv_wr_size     (lv_conv_wr_size),
      .lv_pred_new_valid   (lv_pred_new_valid),
      .lv_pred_new_entry   (lv_pred_new_entry),
      .lv_pred_inv_valid   (lv_pred_inv_valid),
      .lv_pred_inv_entry   (lv_pred_inv_entry),
      .lv_pred_flush_avoid (lv_pred_flush_avoid),
      .lv_pred_trn_valid   (lv_pred_trn_valid),
      .lv_pred_trn_pc      (lv_pred_trn_pc),
      .lv_pred_trn_slot    (lv_pred_trn_slot),
      .lv_pred_trn_cond    (lv_pred_trn_cond),
      .lv_pred_trn_taken   (lv_pred_trn_taken),
      .lv_pred_trn_meta    (lv_pred_trn_meta),
      .lv_tq_head          (lv_tq_head),
      .lv_r2_tq_new        (lv_r2_tq_new),
      .lv_r2_tq_idx        (lv_r2_tq_idx),
      .lv_bp_pc_p0         (lv_bp_pc_p0),
      .lv_blk_live_p1      (lv_blk_live_p1),
      .lv_blk_idx_p1       (lv_blk_idx_p1),
      .lv_blk_live_p2      (lv_blk_live_p2),
      .lv_blk_upd_p2       (lv_blk_upd_p2),
      .lv_blk_final_p2     (lv_blk_final_p2),
      .lv_blk_slot_p1      (lv_blk_slot_p1),
      .lv_blk_tgts_p1      (lv_blk_tgts_p1),
      .lv_blk_target_p1    (lv_blk_target_p1),
      .lv_bpd_taken_p2     (lv_bpd_taken_p2),
      .lv_blk_taken_p2     (lv_blk_taken_p2),
      .lv_blk_tslot_p2     (lv_blk_tslot_p2),
      .lv_blk_end_p2       (lv_blk_end_p2),
      .lv_pred_force_p2    (lv_pred_force_p2),
      .lv_pred_guard_dir_p2(lv_pred_guard_dir_p2),
      .lv_pred_guard_tgt_p2(lv_pred_guard_tgt_p2),
      .lv_pred_jcand_p2    (lv_pred_jcand_p2),
      .lv_pred_jtarget_p2  (lv_pred_jtarget_p2),
      .lv_pred_gmoved_p2   (lv_pred_gmoved_p2),
      .lv_pred_jmoved_p2   (lv_pred_jmoved_p2),
      .lv_pred_noshift_p2  (lv_pred_noshift_p2),
      .lv_pred_meta_p2     (lv_pred_meta_p2),
      .lv_flush_all        (lv_flush_all),
      .lv_pd_valid_f2      (lv_pd_valid_f2),
      .lv_pd_idx_f2        (lv_pd_idx_f2),
      .lv_pd_off_f2        (lv_pd_off_f2),
      .lv_pd_rvc_f2        (lv_pd_rvc_f2),
      .lv_pd_jumper_f2     (lv_pd_jumper_f2),
      .lv_al_idx_f1        (lv_al_idx_f1),
      .lv_rgn_valid_f1     (lv_rgn_valid_f1),
      .lv_rgn_entry_f1     (lv_rgn_entry_f1),
      .lv_rgn_guard_f1     (lv_rgn_guard_f1),
      .lv_rgn_goff_f1      (lv_rgn_goff_f1),
      .lv_rgn_jumper_f1    (lv_rgn_jumper_f1),
      .lv_rgn_joff_f1      (lv_rgn_joff_f1),
      .lv_rgn_adopt_f1     (lv_rgn_adopt_f1),
      .lv_rgn_adopt_lo_f1  (lv_rgn_adopt_lo_f1),
      .lv_rgn_adopt_hi_f1  (lv_rgn_adopt_hi_f1),
      .lv_rgn_reconv_f1    (lv_rgn_reconv_f1),
      .lv_rgn_target_f1    (lv_rgn_target_f1),
      .lv_rgn_gpc_f1       (lv_rgn_gpc_f1),
      .lv_rgn_type3_f1     (lv_rgn_type3_f1),
      .lv_rgn_grvc_f1      (lv_rgn_grvc_f1),
      .lv_pred_rd_entry_ib (lv_pred_rd_entry_ib),
      .lv_pred_rd_type_ib  (lv_pred_rd_type_ib),
      .lv_pred_rd_back_ib  (lv_pred_rd_back_ib),
      .lv_pred_rd_target_ib(lv_pred_rd_target_ib),
      .lv_pred_rd_reconv_ib(lv_pred_rd_reconv_ib),
      .lv_dis_valid        (lv_dis_valid),
      .lv_dis_ready        (lv_dis_ready),
      .lv_dis_slot_valid   (lv_dis_slot_valid),
      .lv_dis_pc           (lv_dis_pc),
      .lv_dis_cfi          (lv_dis_cfi),
      .lv_dis_ckpt_valid   (lv_dis_ckpt_valid),
      .lv_dis_ckpt         (lv_dis_ckpt),
      .lv_dis_role         (lv_dis_role),
      .lv_dis_tq_valid     (lv_dis_tq_valid),
      .lv_bred_valid       (lv_bred_valid),
      .lv_res_valid        (lv_res_valid),
      .lv_res_ckpt         (lv_res_ckpt),
      .lv_res_tq_idx       (lv_res_tq_idx),
      .lv_res_mispredict   (lv_res_mispredict),
      .lv_res_diverged     (lv_res_diverged),
      .lv_res_pc           (lv_res_pc),
      .lv_res_cond         (lv_res_cond),
      .lv_res_guard        (lv_res_guard)
  );

  lv_dec u_dec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_flush_all        (lv_flush_all),
      .lv_flush_be         (lv_flush_be),
      .lv_flush_ckpt_valid (lv_flush_ckpt_valid),
      .lv_flush_ckpt       (lv_flush_ckpt),
      .lv_ib_valid         (lv_ib_valid),
      .lv_ib_ready         (lv_ib_ready),
      .lv_ib_pc            (lv_ib_pc),
      .lv_ib_insn          (lv_ib_insn),
      .lv_ib_rvc           (lv_ib_rvc),
      .lv_ib_ftq_idx       (lv_ib_ftq_idx),
      .lv_ib_blk_end       (lv_ib_blk_end),
      .lv_ib_pred_taken    (lv_ib_pred_taken),
      .lv_ib_pred_target   (lv_ib_pred_target),
      .lv_ib_br_slot       (lv_ib_br_slot),
      .lv_ib_flt           (lv_ib_flt),
      .lv_ib_tval          (lv_ib_tval),
      .lv_res_valid        (lv_res_valid),
      .lv_res_ckpt         (lv_res_ckpt),
      .lv_ctl_body_max     (lv_ctl_body_max),
      .lv_ib_rgn_valid     (lv_ib_rgn_valid),
      .lv_ib_rgn_entry     (lv_ib_rgn_entry),
      .lv_ib_rgn_guard     (lv_ib_rgn_guard),
      .lv_ib_rgn_jumper    (lv_ib_rgn_jumper),
      .lv_pred_rd_entry_ib (lv_pred_rd_entry_ib),
      .lv_pred_rd_type_ib  (lv_pred_rd_type_ib),
      .lv_pred_rd_back_ib  (lv_pred_rd_back_ib),
      .lv_pred_rd_target_ib(lv_pred_rd_target_ib),
      .lv_pred_rd_reconv_ib(lv_pred_rd_reconv_ib),
      .lv_dis_valid        (lv_dis_valid),
      .lv_dis_ready        (lv_dis_ready),
      .lv_dis_slot_valid   (lv_dis_slot_valid),
      .lv_dis_role         (lv_dis_role),
      .lv_dis_gtag         (lv_dis_gtag),
      .lv_ret_valid        (lv_ret_valid),
      .lv_ret_role         (lv_ret_role),
      .lv_rgn_valid        (lv_rgn_valid),
      .lv_rgn_ready        (lv_rgn_ready),
      .lv_rgn_gtag         (lv_rgn_gtag),
      .lv_rgn_diverged     (lv_rgn_diverged),
      .lv_evt_stall_ckpt   (lv_evt_stall_ckpt),
      .lv_evt_stall_gtag   (lv_evt_stall_gtag),
      .lv_evt_rgn_open     (lv_evt_rgn_open),
      .lv_de_valid         (lv_de_valid),
      .lv_de_ready         (lv_de_ready),
      .lv_de_pc            (lv_de_pc),
      .lv_de_insn          (lv_de_insn),
      .lv_de_rvc           (lv_de_rvc),
      .lv_de_ftq_idx       (lv_de_ftq_idx),
      .lv_de_blk_end       (lv_de_blk_end),
      .lv_de_pred_taken    (lv_de_pred_taken),
      .lv_de_pred_target   (lv_de_pred_target),
      .lv_de_br_slot       (lv_de_br_slot),
      .lv_de_fu            (lv_de_fu),
      .lv_de_op            (lv_de_op),
      .lv_de_imm           (lv_de_imm),
      .lv_de_use_imm       (lv_de_use_imm),
      .lv_de_src1_valid    (lv_de_src1_valid),
      .lv_de_src1_class    (lv_de_src1_class),
      .lv_de_src1_lreg     (lv_de_src1_lreg),
      .lv_de_src2_valid    (lv_de_src2_valid),
      .lv_de_src2_class    (lv_de_src2_class),
      .lv_de_src2_lreg     (lv_de_src2_lreg),
      .lv_de_src3_valid    (lv_de_src3_valid),
      .lv_de_src3_class    (lv_de_src3_class),
      .lv_de_src3_lreg     (lv_de_src3_lreg),
      .lv_de_dst_valid     (lv_de_dst_valid),
      .lv_de_dst_class     (lv_de_dst_class),
      .lv_de_dst_lreg      (lv_de_dst_lreg),
      .lv_de_cfi           (lv_de_cfi),
      .lv_de_ckpt_valid    (lv_de_ckpt_valid),
      .lv_de_ckpt          (lv_de_ckpt),
      .lv_de_flt           (lv_de_flt),
      .lv_de_tval          (lv_de_tval),
      .lv_de_role          (lv_de_role),
      .lv_de_gtag          (lv_de_gtag),
      .lv_de_path          (lv_de_path)
  );

  lv_ren u_ren (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_flush_be        (lv_flush_be),
      .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
      .lv_flush_ckpt      (lv_flush_ckpt),
      .lv_de_valid        (lv_de_valid),
      .lv_de_ready        (lv_de_ready),
      .lv_de_pc           (lv_de_pc),
      .lv_de_insn         (lv_de_insn),
      .lv_de_rvc          (lv_de_rvc),
      .lv_de_ftq_idx      (lv_de_ftq_idx),
      .lv_de_blk_end      (lv_de_blk_end),
      .lv_de_pred_taken   (lv_de_pred_taken),
      .lv_de_pred_target  (lv_de_pred_target),
      .lv_de_br_slot      (lv_de_br_slot),
      .lv_de_fu           (lv_de_fu),
      .lv_de_op           (lv_de_op),
      .lv_de_imm          (lv_de_imm),
      .lv_de_use_imm      (lv_de_use_imm),
      .lv_de_src1_valid   (lv_de_src1_valid),
      .lv_de_src1_class   (lv_de_src1_class),
      .lv_de_src1_lreg    (lv_de_src1_lreg),
      .lv_de_src2_valid   (lv_de_src2_valid),
      .lv_de_src2_class   (lv_de_src2_class),
      .lv_de_src2_lreg    (lv_de_src2_lreg),
      .lv_de_src3_valid   (lv_de_src3_valid),
      .lv_de_src3_class   (lv_de_src3_class),
      .lv_de_src3_lreg    (lv_de_src3_lreg),
      .lv_de_dst_valid    (lv_de_dst_valid),
      .lv_de_dst_class    (lv_de_dst_class),
      .lv_de_dst_lreg     (lv_de_dst_lreg),
      .lv_de_cfi          (lv_de_cfi),
      .lv_de_ckpt_valid   (lv_de_ckpt_valid),
      .lv_de_ckpt         (lv_de_ckpt),
      .lv_de_flt          (lv_de_flt),
      .lv_de_tval         (lv_de_tval),
      .lv_de_role         (lv_de_role),
      .lv_de_gtag         (lv_de_gtag),
      .lv_de_path         (lv_de_path),
      .lv_r2_valid        (lv_r2_valid),
      .lv_r2_ftq_idx      (lv_r2_ftq_idx),
      .lv_r2_blk_end      (lv_r2_blk_end),
      .lv_r2_tq_new       (lv_r2_tq_new),
      .lv_r2_tq_idx       (lv_r2_tq_idx),
      .lv_r2_ckpt_valid   (lv_r2_ckpt_valid),
      .lv_r2_ckpt         (lv_r2_ckpt),
      .lv_r2_pc           (lv_r2_pc),
      .lv_r2_rvc          (lv_r2_rvc),
      .lv_r2_cfi          (lv_r2_cfi),
      .lv_r2_br_slot      (lv_r2_br_slot),
      .lv_r2_pred_taken   (lv_r2_pred_taken),
      .lv_r2_role         (lv_r2_role),
      .lv_tq_head         (lv_tq_head),
      .lv_ret_valid       (lv_ret_valid),
      .lv_ret_dst_valid   (lv_ret_dst_valid),
      .lv_ret_dst_class   (lv_ret_dst_class),
      .lv_ret_dst_lreg    (lv_ret_dst_lreg),
      .lv_ret_dst_preg    (lv_ret_dst_preg),
      .lv_ret_dst_old     (lv_ret_dst_old),
      .lv_evt_stall_preg  (lv_evt_stall_preg),
      .lv_dis_valid       (lv_dis_valid),
      .lv_dis_ready       (lv_dis_ready),
      .lv_dis_slot_valid  (lv_dis_slot_valid),
      .lv_dis_pc          (lv_dis_pc),
      .lv_dis_insn        (lv_dis_insn),
      .lv_dis_rvc         (lv_dis_rvc),
      .lv_dis_fu          (lv_dis_fu),
      .lv_dis_op          (lv_dis_op),
      .lv_dis_imm         (lv_dis_imm),
      .lv_dis_use_imm     (lv_dis_use_imm),
      .lv_dis_src1_valid  (lv_dis_src1_valid),
      .lv_dis_src1_class  (lv_dis_src1_class),
      .lv_dis_src1_preg   (lv_dis_src1_preg),
      .lv_dis_src2_valid  (lv_dis_src2_valid),
      .lv_dis_src2_class  (lv_dis_src2_class),
      .lv_dis_src2_preg   (lv_dis_src2_preg),
      .lv_dis_src3_valid  (lv_dis_src3_valid),
      .lv_dis_src3_class  (lv_dis_src3_class),
      .lv_dis_src3_preg   (lv_dis_src3_preg),
      .lv_dis_dst_valid   (lv_dis_dst_valid),
      .lv_dis_dst_class   (lv_dis_dst_class),
      .lv_dis_dst_lreg    (lv_dis_dst_lreg),
      .lv_dis_dst_preg    (lv_dis_dst_preg),
      .lv_dis_dst_old     (lv_dis_dst_old),
      .lv_dis_cfi         (lv_dis_cfi),
      .lv_dis_br_slot     (lv_dis_br_slot),
      .lv_dis_pred_taken  (lv_dis_pred_taken),
      .lv_dis_pred_target (lv_dis_pred_target),
      .lv_dis_ckpt_valid  (lv_dis_ckpt_valid),
      .lv_dis_ckpt        (lv_dis_ckpt),
      .lv_dis_tq_valid    (lv_dis_tq_valid),
      .lv_dis_tq_idx      (lv_dis_tq_idx),
      .lv_dis_blk_end     (lv_dis_blk_end),
      .lv_dis_flt         (lv_dis_flt),
      .lv_dis_tval        (lv_dis_tval),
      .lv_dis_role        (lv_dis_role),
      .lv_dis_gtag        (lv_dis_gtag),
      .lv_dis_path        (lv_dis_path)
  );

  // =============================================================================
  // Region status
  // =============================================================================

  lv_conv u_conv (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (lv_flush_all),
      .lv_ctl_learn_win   (lv_ctl_learn_win),
      .lv_crit_cand_valid (lv_crit_cand_valid),
      .lv_crit_cand_pc    (lv_crit_cand_pc),
      .lv_conv_cand_ready (lv_conv_cand_ready),
      .lv_de_valid        (lv_de_valid),
      .lv_de_ready        (lv_de_ready),
      .lv_de_pc           (lv_de_pc),
      .lv_de_rvc          (lv_de_rvc),
      .lv_de_imm          (lv_de_imm),
      .lv_de_fu           (lv_de_fu),
      .lv_de_op           (lv_de_op),
      .lv_de_cfi          (lv_de_cfi),
      .lv_de_pred_taken   (lv_de_pred_taken),
      .lv_de_pred_target  (lv_de_pred_target),
      .lv_de_role         (lv_de_role),
      .lv_conv_done_valid (lv_conv_done_valid),
      .lv_conv_done_pc    (lv_conv_done_pc),
      .lv_conv_done_ok    (lv_conv_done_ok),
      .lv_conv_wr_valid   (lv_conv_wr_valid),
      .lv_conv_wr_pc      (lv_conv_wr_pc),
      .lv_conv_wr_type    (lv_conv_wr_type),
      .lv_conv_wr_backward(lv_conv_wr_backward),
      .lv_conv_wr_target  (lv_conv_wr_target),
      .lv_conv_wr_reconv  (lv_conv_wr_reconv),
      .lv_conv_wr_size    (lv_conv_wr_size)
  );

  // =============================================================================
  // Critical-branch table, throttle and control registers
  // =============================================================================

  wire [  LV_CTL_CRIT_WIN_W-1:0] lv_ctl_crit_win;
  wire [     LV_CTL_EPOCH_W-1:0] lv_ctl_epoch_len;
  wire [ LV_CTL_THR_SHIFT_W-1:0] lv_ctl_thr_shift;
  wire [LV_CTL_THR_PERIOD_W-1:0] lv_ctl_thr_period;


  wire [   LV_CSR_CNT_INC_W-1:0] lv_thr_moves;

  // Flushes avoided by predication
  wire                           lv_evt_flush_avoid = lv_pred_flush_avoid;

  wire [   LV_CSR_EVT_UOP_W-1:0] lv_evt_dispatch;
  wire [   LV_CSR_EVT_UOP_W-1:0] lv_evt_retire;
  wire                           lv_evt_fetch;
  wire                           lv_evt_mis_cond;
  wire                           lv_evt_mis_ind;
  wire                           lv_evt_mis_ret;
  wire                           lv_evt_rdr_be;
  wire                           lv_evt_rdr_res;
  wire                           lv_evt_rdr_pd;
  wire                           lv_evt_flush;
  wire                           lv_evt_ic_miss;
  wire                           lv_evt_ic_pf;
  wire                           lv_evt_itlb_miss;
  wire                           lv_evt_stall_be;
  wire                           lv_evt_rgn_close;
  wire                           lv_evt_rgn_div;
  wire [   LV_CSR_EVT_UOP_W-1:0] lv_evt_false_path;

  // Micro-op cache events and enable, tied off until lv_uopc is in the build
  wire                           lv_evt_uc_hit = 1'b0;
  wire                           lv_evt_uc_miss = 1'b0;
  wire [   LV_CSR_EVT_UOP_W-1:0] lv_evt_uc_blk_cache = {LV_CSR_EVT_UOP_W{1'b0}};
  wire [   LV_CSR_EVT_UOP_W-1:0] lv_evt_uc_blk_fetch = {LV_CSR_EVT_UOP_W{1'b0}};
  wire                           lv_evt_uc_build = 1'b0;
  wire                           lv_evt_uc_drop = 1'b0;
  wire                           lv_evt_uc_inval = 1'b0;
  wire                           lv_unused_uopc_en;

  lv_crit #(
      .CRIT_N(CRIT_N)
  ) u_crit (
      .clk               (clk),
      .rst_n             (rst_n),
      .lv_res_valid      (lv_res_valid),
      .lv_res_mispredict (lv_res_mispredict),
      .lv_res_diverged   (lv_res_diverged),
      .lv_res_oldq       (lv_res_oldq),
      .lv_res_pc         (lv_res_pc),
      .lv_res_cond       (lv_res_cond),
      .lv_res_guard      (lv_res_guard),
      .lv_bred_valid     (lv_bred_valid),
      .lv_ret_valid      (lv_ret_valid),
      .lv_ret_false_path (lv_ret_false_path),
      .lv_ctl_crit_win   (lv_ctl_crit_win),
      .lv_crit_cand_valid(lv_crit_cand_valid),
      .lv_crit_cand_pc   (lv_crit_cand_pc),
      .lv_conv_cand_ready(lv_conv_cand_ready),
      .lv_conv_done_valid(lv_conv_done_valid),
      .lv_conv_done_pc   (lv_conv_done_pc),
      .lv_conv_done_ok   (lv_conv_done_ok)
  );

  lv_thr u_thr (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_ret_valid     (lv_ret_valid),
      .lv_ret_false_path(lv_ret_false_path),
      .lv_pred_new_valid(lv_pred_new_valid),
      .lv_pred_new_entry(lv_pred_new_entry),
      .lv_pred_inv_valid(lv_pred_inv_valid),
      .lv_pred_inv_entry(lv_pred_inv_entry),
      .lv_ctl_epoch_len (lv_ctl_epoch_len),
      .lv_ctl_thr_shift (lv_ctl_thr_shift),
      .lv_ctl_thr_period(lv_ctl_thr_period),
      .lv_thr_allow     (lv_thr_allow),
      .lv_thr_moves     (lv_thr_moves)
  );

  lv_csr_evt u_csr_evt (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_dis_valid     (lv_dis_valid),
      .lv_dis_ready     (lv_dis_ready),
      .lv_dis_slot_valid(lv_dis_slot_valid),
      .lv_dis_ckpt_valid(lv_dis_ckpt_valid),
      .lv_dis_ckpt      (lv_dis_ckpt),
      .lv_dis_cfi       (lv_dis_cfi),
      .lv_res_valid     (lv_res_valid),
      .lv_res_ckpt      (lv_res_ckpt),
      .lv_res_mispredict(lv_res_mispredict),
      .lv_res_diverged  (lv_res_diverged),
      .lv_bred_valid    (lv_bred_valid),
      .lv_pd_valid_f2   (lv_pd_valid_f2),
      .lv_ret_valid     (lv_ret_valid),
      .lv_ret_false_path(lv_ret_false_path),
      .lv_fetch_valid_f0(lv_ic_fetch_valid_f0),
      .lv_fetch_ready_f0(lv_ic_fetch_ready_f0),
      .lv_flush_all     (lv_flush_all),
      .lv_axi_arvalid   (lv_axi_arvalid),
      .lv_axi_arready   (lv_axi_arready),
      .lv_pf_valid      (lv_pf_valid),
      .lv_pf_ready      (lv_pf_ready),
      .lv_ptw_req_valid (lv_ptw_req_valid),
      .lv_ptw_req_ready (lv_ptw_req_ready),
      .lv_rgn_valid     (lv_rgn_valid),
      .lv_rgn_ready     (lv_rgn_ready),
      .lv_rgn_diverged  (lv_rgn_diverged),
      .lv_evt_dispatch  (lv_evt_dispatch),
      .lv_evt_retire    (lv_evt_retire),
      .lv_evt_fetch     (lv_evt_fetch),
      .lv_evt_mis_cond  (lv_evt_mis_cond),
      .lv_evt_mis_ind   (lv_evt_mis_ind),
      .lv_evt_mis_ret   (lv_evt_mis_ret),
      .lv_evt_rdr_be    (lv_evt_rdr_be),
      .lv_evt_rdr_res   (lv_evt_rdr_res),
      .lv_evt_rdr_pd    (lv_evt_rdr_pd),
      .lv_evt_flush     (lv_evt_flush),
      .lv_evt_ic_miss   (lv_evt_ic_miss),
      .lv_evt_ic_pf     (lv_evt_ic_pf),
      .lv_evt_itlb_miss (lv_evt_itlb_miss),
      .lv_evt_stall_be  (lv_evt_stall_be),
      .lv_evt_rgn_close (lv_evt_rgn_close),
      .lv_evt_rgn_div   (lv_evt_rgn_div),
      .lv_evt_false_path(lv_evt_false_path)
  );

  lv_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_csr_req_valid   (lv_csr_req_valid),
      .lv_csr_req_ready   (lv_csr_req_ready),
      .lv_csr_req_addr    (lv_csr_req_addr),
      .lv_csr_req_write   (lv_csr_req_write),
      .lv_csr_req_wdata   (lv_csr_req_wdata),
      .lv_csr_resp_valid  (lv_csr_resp_valid),
      .lv_csr_resp_rdata  (lv_csr_resp_rdata),
      .lv_csr_resp_err    (lv_csr_resp_err),
      .lv_ctl_pred_en     (lv_ctl_pred_en),
      .lv_ctl_body_max    (lv_ctl_body_max),
      .lv_ctl_learn_win   (lv_ctl_learn_win),
      .lv_ctl_crit_win    (lv_ctl_crit_win),
      .lv_ctl_epoch_len   (lv_ctl_epoch_len),
      .lv_ctl_thr_shift   (lv_ctl_thr_shift),
      .lv_ctl_thr_period  (lv_ctl_thr_period),
      .lv_ctl_uopc_en     (lv_unused_uopc_en),
      .lv_evt_dispatch    (lv_evt_dispatch),
      .lv_evt_retire      (lv_evt_retire),
      .lv_evt_fetch       (lv_evt_fetch),
      .lv_evt_mis_cond    (lv_evt_mis_cond),
      .lv_evt_mis_ind     (lv_evt_mis_ind),
      .lv_evt_mis_ret     (lv_evt_mis_ret),
      .lv_evt_rdr_be      (lv_evt_rdr_be),
      .lv_evt_rdr_res     (lv_evt_rdr_res),
      .lv_evt_rdr_pd      (lv_evt_rdr_pd),
      .lv_evt_rdr_p2      (lv_evt_rdr_p2),
      .lv_evt_rdr_p1      (lv_evt_rdr_p1),
      .lv_evt_flush       (lv_evt_flush),
      .lv_evt_ic_miss     (lv_evt_ic_miss),
      .lv_evt_ic_pf       (lv_evt_ic_pf),
      .lv_evt_itlb_miss   (lv_evt_itlb_miss),
      .lv_evt_stall_be    (lv_evt_stall_be),
      .lv_evt_stall_preg  (lv_evt_stall_preg),
      .lv_evt_stall_ckpt  (lv_evt_stall_ckpt),
      .lv_evt_stall_gtag  (lv_evt_stall_gtag),
      .lv_evt_rgn_open    (lv_evt_rgn_open),
      .lv_evt_rgn_close   (lv_evt_rgn_close),
      .lv_evt_rgn_div     (lv_evt_rgn_div),
      .lv_evt_false_path  (lv_evt_false_path),
      .lv_evt_flush_avoid (lv_evt_flush_avoid),
      .lv_evt_thr_move    (lv_thr_moves),
      .lv_evt_uc_hit      (lv_evt_uc_hit),
      .lv_evt_uc_miss     (lv_evt_uc_miss),
      .lv_evt_uc_blk_cache(lv_evt_uc_blk_cache),
      .lv_evt_uc_blk_fetch(lv_evt_uc_blk_fetch),
      .lv_evt_uc_build    (lv_evt_uc_build),
      .lv_evt_uc_drop     (lv_evt_uc_drop),
      .lv_evt_uc_inval    (lv_evt_uc_inval)
  );

endmodule
