// =============================================================================
// lv_copy_chk.sv : registered copies of p2 state across units
// =============================================================================

`default_nettype none

module lv_copy_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lv_live_p2,
    input logic [  5:0] lv_ftq_idx_p2,
    input logic [  5:0] lv_pred_idx_p2,
    input logic [ 63:0] lv_ftq_pc_p2,
    input logic [ 17:0] lv_ftq_slot_p2,
    input logic [127:0] lv_ftq_tgts_p2,
    input logic [ 63:0] lv_ftq_target_p2,
    input logic [ 63:0] lv_pred_pc_p2,
    input logic [ 17:0] lv_pred_slot_p2,
    input logic [127:0] lv_pred_tgts_p2,
    input logic [ 63:0] lv_pred_target_p2,
    input logic         lv_fix_valid_p2,
    input logic         lv_fix_wait
);

  // The predication unit steers the p2 block from its own copy of the block
  // and compares its substituted targets with its copy of the p1 target
  a_pred_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_live_p2 |-> lv_pred_idx_p2 == lv_ftq_idx_p2 && lv_pred_pc_p2 == lv_ftq_pc_p2 && lv_pred_slot_p2 == lv_ftq_slot_p2 &&
      lv_pred_tgts_p2 == lv_ftq_tgts_p2 && lv_pred_target_p2 == lv_ftq_target_p2)
  else
    $error(
        "predication copy of the p2 block differs: PC %h slots %h, FTQ PC %h slots %h",
        $sampled(lv_pred_pc_p2),
        $sampled(lv_pred_slot_p2),
        $sampled(lv_ftq_pc_p2),
        $sampled(lv_ftq_slot_p2)
    );

  // The aligner holds a waiting p2 change by its enables, so no other may arrive
  a_fix_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(lv_fix_valid_p2 && lv_fix_wait))
  else $error("p2 change arrives while the aligner holds a waiting one");

endmodule

bind lv_fe_top lv_copy_chk u_lv_copy_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_live_p2       (u_ftq.u_core.u_front.u_pred.lv_live_p2),
    .lv_ftq_idx_p2    (u_ftq.u_core.u_front.u_pred.lv_idx_p2),
    .lv_pred_idx_p2   (u_pred.u_rgn.lv_idx_p2),
    .lv_ftq_pc_p2     (u_ftq.u_core.u_front.u_pred.lv_pc_p2),
    .lv_ftq_slot_p2   (u_ftq.u_core.u_front.u_pred.lv_q_slot_p2),
    .lv_ftq_tgts_p2   (u_ftq.u_core.u_front.u_pred.lv_tgts_p2),
    .lv_ftq_target_p2 (u_ftq.u_core.u_front.u_pred.lv_q_target_p2),
    .lv_pred_pc_p2    (u_pred.u_rgn.lv_pc_p2),
    .lv_pred_slot_p2  (u_pred.u_rgn.lv_slot_p2),
    .lv_pred_tgts_p2  (u_pred.u_rgn.lv_tgts_p2),
    .lv_pred_target_p2(u_pred.u_rgn.lv_target_p2),
    .lv_fix_valid_p2  (u_align.lv_fix_valid_p2),
    .lv_fix_wait      (u_align.lv_fix_wait)
);

`default_nettype wire
