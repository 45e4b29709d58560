// =============================================================================
// lv_tlm_thr.sv : throttle observation for the model
// =============================================================================

`default_nettype none

module lv_tlm_thr_obs (
    input logic            clk,
    input logic            lv_pred_new_valid,
    input logic [     4:0] lv_pred_new_entry,
    input logic            lv_pred_inv_valid,
    input logic [     4:0] lv_pred_inv_entry,
    input logic [     2:0] lv_ctl_epoch_len,
    input logic [     2:0] lv_ctl_thr_shift,
    input logic [     3:0] lv_ctl_thr_period,
    input logic [    31:0] lv_thr_allow,
    input logic [     5:0] lv_thr_moves,
    input logic [32*3-1:0] lv_thr_state_q,
    input logic [32*4-1:0] lv_thr_inv_q,
    input logic            lv_thr_phase_q,
    input logic [     2:0] lv_thr_code_q,
    input logic [    16:0] lv_thr_inst_q,
    input logic [     3:0] lv_thr_pre_q,
    input logic [     2:0] lv_thr_ret_q,
    input logic            lv_thr_end,
    input logic [    17:0] lv_thr_cyc_q,
    input logic [    17:0] lv_thr_off_q,
    input logic [    17:0] lv_thr_on_q,
    input logic [    17:0] lv_thr_margin_q,
    input logic            lv_thr_go_q,
    input logic [    14:0] lv_thr_pairs_q,
    input logic            lv_thr_cmp_q,
    input logic            lv_thr_bad_q,
    input logic            lv_thr_good_q,
    input logic            lv_thr_reset_q
);

  import "DPI-C" function void lv_tlm_thr_attach();

  import "DPI-C" function void lv_tlm_thr(
    input bit            new_valid,
    input int            new_entry,
    input bit            inv_valid,
    input int            inv_entry,
    input int            ctl_epoch,
    input int            ctl_shift,
    input int            ctl_period,
    input int            allow,
    input int            moves,
    input bit [32*3-1:0] state,
    input bit [32*4-1:0] inv,
    input bit            phase,
    input int            code,
    input int            inst,
    input int            pre,
    input int            ret,
    input bit            epoch_end,
    input int            cyc,
    input int            off,
    input int            on,
    input int            margin,
    input bit            go,
    input int            pairs,
    input bit            cmp,
    input bit            bad,
    input bit            good,
    input bit            pair_reset
  );

  initial lv_tlm_thr_attach();

  always @(posedge clk)
    lv_tlm_thr(
        lv_pred_new_valid,
        int'(lv_pred_new_entry),
        lv_pred_inv_valid,
        int'(lv_pred_inv_entry),
        int'(lv_ctl_epoch_len),
        int'(lv_ctl_thr_shift),
        int'(lv_ctl_thr_period),
        int'(lv_thr_allow),
        int'(lv_thr_moves),
        lv_thr_state_q,
        lv_thr_inv_q,
        lv_thr_phase_q,
        int'(lv_thr_code_q),
        int'(lv_thr_inst_q),
        int'(lv_thr_pre_q),
        int'(lv_thr_ret_q),
        lv_thr_end,
        int'(lv_thr_cyc_q),
        int'(lv_thr_off_q),
        int'(lv_thr_on_q),
        int'(lv_thr_margin_q),
        lv_thr_go_q,
        int'(lv_thr_pairs_q),
        lv_thr_cmp_q,
        lv_thr_bad_q,
        lv_thr_good_q,
        lv_thr_reset_q);

endmodule

bind lv_fe_top lv_tlm_thr_obs u_lv_tlm_thr_obs (
    .clk              (clk),
    .lv_pred_new_valid(u_thr.lv_pred_new_valid),
    .lv_pred_new_entry(u_thr.lv_pred_new_entry),
    .lv_pred_inv_valid(u_thr.lv_pred_inv_valid),
    .lv_pred_inv_entry(u_thr.lv_pred_inv_entry),
    .lv_ctl_epoch_len (u_thr.lv_ctl_epoch_len),
    .lv_ctl_thr_shift (u_thr.lv_ctl_thr_shift),
    .lv_ctl_thr_period(u_thr.lv_ctl_thr_period),
    .lv_thr_allow     (u_thr.lv_thr_allow),
    .lv_thr_moves     (u_thr.lv_thr_moves),
    .lv_thr_state_q   (u_thr.lv_thr_state_q),
    .lv_thr_inv_q     (u_thr.lv_thr_inv_q),
    .lv_thr_phase_q   (u_thr.lv_thr_phase_q),
    .lv_thr_code_q    (u_thr.lv_thr_code_q),
    .lv_thr_inst_q    (u_thr.lv_thr_inst_q),
    .lv_thr_pre_q     (u_thr.lv_thr_pre_q),
    .lv_thr_ret_q     (u_thr.lv_thr_ret_q),
    .lv_thr_end       (u_thr.lv_thr_end),
    .lv_thr_cyc_q     (u_thr.lv_thr_cyc_q),
    .lv_thr_off_q     (u_thr.lv_thr_off_q),
    .lv_thr_on_q      (u_thr.lv_thr_on_q),
    .lv_thr_margin_q  (u_thr.lv_thr_margin_q),
    .lv_thr_go_q      (u_thr.lv_thr_go_q),
    .lv_thr_pairs_q   (u_thr.lv_thr_pairs_q),
    .lv_thr_cmp_q     (u_thr.lv_thr_cmp_q),
    .lv_thr_bad_q     (u_thr.lv_thr_bad_q),
    .lv_thr_good_q    (u_thr.lv_thr_good_q),
    .lv_thr_reset_q   (u_thr.lv_thr_reset_q)
);

`default_nettype wire
