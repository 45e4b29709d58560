// =============================================================================
// lv_tlm_mon.sv : port and observation-point sampler for the model
// =============================================================================

module lv_tlm_mon #(
    parameter int BPD_MODE = 0,
    parameter int TAGE_NUM = 8
) (
    input logic clk,
    input logic rst_n,

    // Dispatch and region status
    input logic            lv_dis_valid,
    input logic            lv_dis_ready,
    input logic [     5:0] lv_dis_slot_valid,
    input logic [6*64-1:0] lv_dis_pc,
    input logic [6*32-1:0] lv_dis_insn,
    input logic [     5:0] lv_dis_rvc,
    input logic [ 6*4-1:0] lv_dis_fu,
    input logic [ 6*3-1:0] lv_dis_cfi,
    input logic [ 6*2-1:0] lv_dis_br_slot,
    input logic [     5:0] lv_dis_ckpt_valid,
    input logic [ 6*4-1:0] lv_dis_ckpt,
    input logic [     5:0] lv_dis_tq_valid,
    input logic [ 6*6-1:0] lv_dis_tq_idx,
    input logic [     5:0] lv_dis_blk_end,
    input logic [ 6*2-1:0] lv_dis_role,
    input logic [ 6*4-1:0] lv_dis_gtag,
    input logic [     5:0] lv_dis_path,
    input logic            lv_rgn_valid,
    input logic            lv_rgn_ready,
    input logic [     3:0] lv_rgn_gtag,
    input logic            lv_rgn_diverged,

    // Resolution
    input logic [     1:0] lv_res_valid,
    input logic [ 2*4-1:0] lv_res_ckpt,
    input logic [ 2*6-1:0] lv_res_tq_idx,
    input logic [     1:0] lv_res_taken,
    input logic [2*64-1:0] lv_res_target,
    input logic [     1:0] lv_res_mispredict,
    input logic [     1:0] lv_res_diverged,
    input logic [     1:0] lv_res_oldq,

    // Retirement
    input logic [     5:0] lv_ret_valid,
    input logic [     5:0] lv_ret_tq_valid,
    input logic [ 6*6-1:0] lv_ret_tq_idx,
    input logic [     5:0] lv_ret_blk_end,
    input logic [6*64-1:0] lv_ret_pc,
    input logic [     5:0] lv_ret_rvc,
    input logic [ 6*3-1:0] lv_ret_cfi,
    input logic [ 6*2-1:0] lv_ret_br_slot,
    input logic [     5:0] lv_ret_taken,
    input logic [6*64-1:0] lv_ret_target,
    input logic [     5:0] lv_ret_false_path,
    input logic [ 6*2-1:0] lv_ret_role,

    // Back-end redirect and control registers
    input logic        lv_bred_valid,
    input logic [ 2:0] lv_bred_kind,
    input logic [63:0] lv_bred_target,
    input logic        lv_csr_req_valid,
    input logic        lv_csr_req_ready,
    input logic [11:0] lv_csr_req_addr,
    input logic        lv_csr_req_write,
    input logic [63:0] lv_csr_req_wdata,

    // Direction predictor ports
    input logic         bpd_p0_valid,
    input logic [ 63:0] bpd_p0_pc,
    input logic [  1:0] bpd_taken_p1,
    input logic [  1:0] bpd_taken_p2,
    input logic [255:0] bpd_meta_p2,
    input logic [318:0] bpd_hist_p2,
    input logic         bpd_steal_p0,
    input logic         bpd_upd_valid,
    input logic         bpd_upd_ready,
    input logic [ 63:0] bpd_upd_pc,
    input logic [255:0] bpd_upd_meta,
    input logic [  1:0] bpd_upd_cond,
    input logic [  1:0] bpd_upd_taken,
    input logic         bpd_upd_lost,

    // Direction predictor observation point
    input logic             obs_bim_we,
    input logic [     11:0] obs_bim_set,
    input logic [      3:0] obs_bim_data,
    input logic [     15:0] obs_tage_we,
    input logic [     79:0] obs_tage_set,
    input logic [    239:0] obs_tage_data,
    input logic [      7:0] obs_u_we,
    input logic [     15:0] obs_u_data,
    input logic             obs_sweep,
    input logic [      3:0] obs_use_alt,
    input logic [     15:0] obs_lfsr,
    input logic [     31:0] obs_loop_valid,
    input logic [32*14-1:0] obs_loop_tag,
    input logic [     31:0] obs_loop_slot,
    input logic [     31:0] obs_loop_dir,
    input logic [32*10-1:0] obs_loop_trip,
    input logic [32*10-1:0] obs_loop_spec,
    input logic [32*10-1:0] obs_loop_cmt,
    input logic [ 32*2-1:0] obs_loop_conf,
    input logic [ 32*3-1:0] obs_loop_age,
    input logic [     31:0] obs_loop_sync,
    input logic [     31:0] obs_loop_gen,

    // Repair and restore inputs of the predictor
    input logic        obs_fix_valid,
    input logic [27:0] obs_fix_loop,
    input logic [ 1:0] obs_fix_shift,
    input logic [ 2:0] obs_fix_bits,
    input logic        obs_cmt_restore
);

  import "DPI-C" function void lv_tlm_attach(
    input int bpd_mode,
    input int tage_num
  );

  import "DPI-C" function void lv_tlm_dis(
    input bit            valid,
    input bit            ready,
    input bit [     5:0] slot_valid,
    input bit [6*64-1:0] pc,
    input bit [6*32-1:0] insn,
    input bit [     5:0] rvc,
    input bit [ 6*4-1:0] fu,
    input bit [ 6*3-1:0] cfi,
    input bit [ 6*2-1:0] br_slot,
    input bit [     5:0] ckpt_valid,
    input bit [ 6*4-1:0] ckpt,
    input bit [     5:0] tq_valid,
    input bit [ 6*6-1:0] tq_idx,
    input bit [     5:0] blk_end,
    input bit [ 6*2-1:0] role,
    input bit [ 6*4-1:0] gtag,
    input bit [     5:0] path
  );

  import "DPI-C" function void lv_tlm_res(
    input bit [     1:0] valid,
    input bit [ 2*4-1:0] ckpt,
    input bit [ 2*6-1:0] tq_idx,
    input bit [     1:0] taken,
    input bit [2*64-1:0] target,
    input bit [     1:0] mispredict,
    input bit [     1:0] diverged,
    input bit [     1:0] oldq
  );

  import "DPI-C" function void lv_tlm_ret(
    input bit [     5:0] valid,
    input bit [     5:0] tq_valid,
    input bit [ 6*6-1:0] tq_idx,
    input bit [     5:0] blk_end,
    input bit [6*64-1:0] pc,
    input bit [     5:0] rvc,
    input bit [ 6*3-1:0] cfi,
    input bit [ 6*2-1:0] br_slot,
    input bit [     5:0] taken,
    input bit [6*64-1:0] target,
    input bit [     5:0] false_path,
    input bit [ 6*2-1:0] role
  );

  import "DPI-C" function void lv_tlm_misc(
    input bit     rst_n,
    input bit     bred_valid,
    input int     bred_kind,
    input longint bred_target,
    input bit     rgn_valid,
    input bit     rgn_ready,
    input int     rgn_gtag,
    input bit     rgn_diverged,
    input bit     csr_valid,
    input bit     csr_ready,
    input int     csr_addr,
    input bit     csr_write,
    input longint csr_wdata
  );

  import "DPI-C" function void lv_tlm_bpd(
    input bit             p0_valid,
    input longint         p0_pc,
    input int             taken_p1,
    input int             taken_p2,
    input bit     [255:0] meta_p2,
    input bit     [318:0] hist_p2,
    input bit             steal,
    input bit             upd_valid,
    input bit             upd_ready,
    input longint         upd_pc,
    input bit     [255:0] upd_meta,
    input int             upd_cond,
    input int             upd_taken,
    input bit             upd_lost
  );

  import "DPI-C" function void lv_tlm_bpd_obs(
    input bit             bim_we,
    input int             bim_set,
    input int             bim_data,
    input int             tage_we,
    input bit [     79:0] tage_set,
    input bit [    239:0] tage_data,
    input int             u_we,
    input int             u_data,
    input bit             sweep,
    input int             use_alt,
    input int             lfsr,
    input bit [     31:0] loop_valid,
    input bit [32*14-1:0] loop_tag,
    input bit [     31:0] loop_slot,
    input bit [     31:0] loop_dir,
    input bit [32*10-1:0] loop_trip,
    input bit [32*10-1:0] loop_spec,
    input bit [32*10-1:0] loop_cmt,
    input bit [ 32*2-1:0] loop_conf,
    input bit [ 32*3-1:0] loop_age,
    input bit [     31:0] loop_sync,
    input bit [     31:0] loop_gen
  );

  import "DPI-C" function void lv_tlm_bpd_fix(
    input bit fix_valid,
    input int fix_loop,
    input int fix_shift,
    input int fix_bits,
    input bit cmt_restore
  );

  import "DPI-C" function void lv_tlm_step();

  initial lv_tlm_attach(BPD_MODE, TAGE_NUM);

  // Values of the cycle that ends, read before the edge updates any flop
  always @(posedge clk) begin
    lv_tlm_dis(lv_dis_valid, lv_dis_ready, lv_dis_slot_valid, lv_dis_pc, lv_dis_insn, lv_dis_rvc,
               lv_dis_fu, lv_dis_cfi, lv_dis_br_slot, lv_dis_ckpt_valid, lv_dis_ckpt,
               lv_dis_tq_valid, lv_dis_tq_idx, lv_dis_blk_end, lv_dis_role, lv_dis_gtag,
               lv_dis_path);
    lv_tlm_res(lv_res_valid, lv_res_ckpt, lv_res_tq_idx, lv_res_taken, lv_res_target,
               lv_res_mispredict, lv_res_diverged, lv_res_oldq);
    lv_tlm_ret(lv_ret_valid, lv_ret_tq_valid, lv_ret_tq_idx, lv_ret_blk_end, lv_ret_pc, lv_ret_rvc,
               lv_ret_cfi, lv_ret_br_slot, lv_ret_taken, lv_ret_target, lv_ret_false_path,
               lv_ret_role);
    lv_tlm_misc(rst_n, lv_bred_valid, int'(lv_bred_kind), lv_bred_target, lv_rgn_valid,
                lv_rgn_ready, int'(lv_rgn_gtag), lv_rgn_diverged, lv_csr_req_valid,
                lv_csr_req_ready, int'(lv_csr_req_addr), lv_csr_req_write, lv_csr_req_wdata);
    lv_tlm_bpd(bpd_p0_valid, bpd_p0_pc, int'(bpd_taken_p1), int'(bpd_taken_p2), bpd_meta_p2,
               bpd_hist_p2, bpd_steal_p0, bpd_upd_valid, bpd_upd_ready, bpd_upd_pc, bpd_upd_meta,
               int'(bpd_upd_cond), int'(bpd_upd_taken), bpd_upd_lost);
    if (BPD_MODE != 0)
      lv_tlm_bpd_obs(obs_bim_we, int'(obs_bim_set), int'(obs_bim_data), int'(obs_tage_we),
                     obs_tage_set, obs_tage_data, int'(obs_u_we), int'(obs_u_data), obs_sweep,
                     int'(obs_use_alt), int'(obs_lfsr), obs_loop_valid, obs_loop_tag, obs_loop_slot,
                     obs_loop_dir, obs_loop_trip, obs_loop_spec, obs_loop_cmt, obs_loop_conf,
                     obs_loop_age, obs_loop_sync, obs_loop_gen);
    if (BPD_MODE != 0)
      lv_tlm_bpd_fix(obs_fix_valid, int'(obs_fix_loop), int'(obs_fix_shift), int'(obs_fix_bits),
                     obs_cmt_restore);
  end

  // Every bound module samples at the rising edge, and the model steps once
  // all of them have
  always @(negedge clk) lv_tlm_step();

endmodule
