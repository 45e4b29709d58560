// =============================================================================
// lv_tlm_conv.sv : learner observation for the model
// =============================================================================

`default_nettype none

// Bound into lv_fe_top, so u_conv resolves upwards to the lv_conv instance
module lv_tlm_conv_obs (
    input logic clk
);

  import "DPI-C" function void lv_tlm_conv_attach();

  import "DPI-C" function void lv_tlm_conv(
    input bit                flush,
    input int                ctl_win,
    input bit                cand_valid,
    input longint            cand_pc,
    input bit                cand_ready,
    input int                de_valid,
    input bit                de_ready,
    input bit     [6*64-1:0] de_pc,
    input int                de_rvc,
    input bit     [6*32-1:0] de_imm,
    input int                de_fu,
    input bit     [ 6*6-1:0] de_op,
    input int                de_cfi,
    input int                de_pred_taken,
    input bit     [6*64-1:0] de_pred_target,
    input int                de_role,
    input bit                done_valid,
    input longint            done_pc,
    input bit                done_ok,
    input bit                wr_valid,
    input longint            wr_pc,
    input int                wr_type,
    input bit                wr_backward,
    input longint            wr_target,
    input longint            wr_reconv,
    input int                wr_size,
    input int                stage,
    input bit                watch,
    input int                pos,
    input longint            cand,
    input longint            target,
    input longint            reconv,
    input int                part,
    input int                win,
    input int                life
  );

  initial lv_tlm_conv_attach();

  always @(posedge clk)
    lv_tlm_conv(
        u_conv.lv_flush_all,
        int'(u_conv.lv_ctl_learn_win),
        u_conv.lv_crit_cand_valid,
        u_conv.lv_crit_cand_pc,
        u_conv.lv_conv_cand_ready,
        int'(u_conv.lv_de_valid),
        u_conv.lv_de_ready,
        u_conv.lv_de_pc,
        int'(u_conv.lv_de_rvc),
        u_conv.lv_de_imm,
        int'(u_conv.lv_de_fu),
        u_conv.lv_de_op,
        int'(u_conv.lv_de_cfi),
        int'(u_conv.lv_de_pred_taken),
        u_conv.lv_de_pred_target,
        int'(u_conv.lv_de_role),
        u_conv.lv_conv_done_valid,
        u_conv.lv_conv_done_pc,
        u_conv.lv_conv_done_ok,
        u_conv.lv_conv_wr_valid,
        u_conv.lv_conv_wr_pc,
        int'(u_conv.lv_conv_wr_type),
        u_conv.lv_conv_wr_backward,
        u_conv.lv_conv_wr_target,
        u_conv.lv_conv_wr_reconv,
        int'(u_conv.lv_conv_wr_size),
        int'(u_conv.lv_stage_q),
        u_conv.lv_watch_q,
        int'(u_conv.lv_pos_q),
        u_conv.lv_cand_pc_q,
        u_conv.lv_target_q,
        u_conv.lv_reconv_q,
        int'(u_conv.lv_part_q),
        int'(u_conv.lv_win_q),
        int'(u_conv.lv_life_q));

endmodule

bind lv_fe_top lv_tlm_conv_obs u_lv_tlm_conv_obs (.clk(clk));

`default_nettype wire
