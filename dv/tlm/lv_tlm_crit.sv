// =============================================================================
// lv_tlm_crit.sv : critical-table observation for the model
// =============================================================================

`default_nettype none

module lv_tlm_crit_obs #(
    parameter int CRIT_N = 128
) (
    input logic                      clk,
    input logic                      lv_conv_cand_ready,
    input logic                      lv_conv_done_valid,
    input logic [              63:0] lv_conv_done_pc,
    input logic                      lv_conv_done_ok,
    input logic                      lv_crit_cand_valid,
    input logic [              63:0] lv_crit_cand_pc,
    input logic [               4:0] lv_ctl_crit_win,
    input logic [        CRIT_N-1:0] lv_crit_valid_q,
    input logic [     CRIT_N*12-1:0] lv_crit_tag_q,
    input logic [      CRIT_N*2-1:0] lv_crit_util_q,
    input logic [      CRIT_N*4-1:0] lv_crit_miss_q,
    input logic                      lv_crit_cnt_q,
    input logic [              63:0] lv_crit_pc_q,
    input logic                      lv_crit_hold_valid_q,
    input logic                      lv_crit_hold_sent_q,
    input logic [$clog2(CRIT_N)-1:0] lv_crit_hold_idx_q,
    input logic [              63:0] lv_crit_hold_pc_q,
    input logic [              20:0] lv_crit_win_q,
    input logic                      lv_crit_clear
);

  import "DPI-C" function void lv_tlm_crit_attach(input int entries);

  import "DPI-C" function void lv_tlm_crit(
    input bit                  cand_ready,
    input bit                  done_valid,
    input longint              done_pc,
    input bit                  done_ok,
    input bit                  cand_valid,
    input longint              cand_pc,
    input int                  ctl_win,
    input bit     [     255:0] valid,
    input bit     [256*12-1:0] tag,
    input bit     [ 256*2-1:0] util,
    input bit     [ 256*4-1:0] miss,
    input bit                  cnt,
    input longint              pc,
    input bit                  hold_valid,
    input bit                  hold_sent,
    input int                  hold_idx,
    input longint              hold_pc,
    input int                  win,
    input bit                  clear
  );

  initial lv_tlm_crit_attach(CRIT_N);

  always @(posedge clk)
    lv_tlm_crit(
        lv_conv_cand_ready,
        lv_conv_done_valid,
        lv_conv_done_pc,
        lv_conv_done_ok,
        lv_crit_cand_valid,
        lv_crit_cand_pc,
        int'(lv_ctl_crit_win),
        256'(lv_crit_valid_q),
        (256 * 12)'(lv_crit_tag_q),
        (256 * 2)'(lv_crit_util_q),
        (256 * 4)'(lv_crit_miss_q),
        lv_crit_cnt_q,
        lv_crit_pc_q,
        lv_crit_hold_valid_q,
        lv_crit_hold_sent_q,
        int'(lv_crit_hold_idx_q),
        lv_crit_hold_pc_q,
        int'(lv_crit_win_q),
        lv_crit_clear);

endmodule

// Parameters of a bind resolve in lv_fe_top, so the model follows the build
bind lv_fe_top lv_tlm_crit_obs #(
    .CRIT_N(CRIT_N)
) u_lv_tlm_crit_obs (
    .clk                 (clk),
    .lv_conv_cand_ready  (u_crit.lv_conv_cand_ready),
    .lv_conv_done_valid  (u_crit.lv_conv_done_valid),
    .lv_conv_done_pc     (u_crit.lv_conv_done_pc),
    .lv_conv_done_ok     (u_crit.lv_conv_done_ok),
    .lv_crit_cand_valid  (u_crit.lv_crit_cand_valid),
    .lv_crit_cand_pc     (u_crit.lv_crit_cand_pc),
    .lv_ctl_crit_win     (u_crit.lv_ctl_crit_win),
    .lv_crit_valid_q     (u_crit.lv_crit_valid_q),
    .lv_crit_tag_q       (u_crit.lv_crit_tag_q),
    .lv_crit_util_q      (u_crit.lv_crit_util_q),
    .lv_crit_miss_q      (u_crit.lv_crit_miss_q),
    .lv_crit_cnt_q       (u_crit.lv_crit_cnt_q),
    .lv_crit_pc_q        (u_crit.lv_crit_pc_q),
    .lv_crit_hold_valid_q(u_crit.lv_crit_hold_valid_q),
    .lv_crit_hold_sent_q (u_crit.lv_crit_hold_sent_q),
    .lv_crit_hold_idx_q  (u_crit.lv_crit_hold_idx_q),
    .lv_crit_hold_pc_q   (u_crit.lv_crit_hold_pc_q),
    .lv_crit_win_q       (u_crit.lv_crit_win_q),
    .lv_crit_clear       (u_crit.lv_crit_clear)
);

`default_nettype wire
