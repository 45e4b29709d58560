// =============================================================================
// lv_tag_chk.sv : guard-tag pool properties as concurrent assertions
// =============================================================================

module lv_tag_chk #(
    parameter TAGS  = 16,
    parameter TAG_W = 4
) (
    input logic clk,
    input logic live,

    // Interface rules
    input logic group_ok,
    input logic ret_ok,
    input logic flush_ckpt_valid,
    input logic flush_be,
    input logic flush_ok,
    input logic dis_fire,
    input logic dis_ok,

    // Pool against the accounting
    input logic             alloc_fire,
    input logic [TAG_W-1:0] tag_next,
    input logic [ TAGS-1:0] model_own,
    input logic [ TAGS-1:0] rtl_own,
    input logic [  TAG_W:0] rtl_held,
    input logic             release_now,
    input logic             front_live,
    input logic             front_tag_match,
    input logic             front_done,
    input logic [      3:0] wait_cnt,
    input logic             stat_fire,
    input logic             stat_first,
    input logic             tag_full
);

  localparam WAIT_MAX = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!live);

  // Environment rules
  r_tag_group :
  assert property (group_ok);
  r_tag_retire :
  assert property (ret_ok);
  r_tag_flush :
  assert property (flush_ckpt_valid && !flush_be |-> flush_ok);
  r_tag_dispatch :
  assert property (dis_fire |-> dis_ok);

  // Ownership, release and status order
  a_tag_alloc :
  assert property (alloc_fire |-> !model_own[tag_next]);
  a_tag_owned :
  assert property (rtl_held <= TAGS && rtl_own == model_own);
  a_tag_release :
  assert property (release_now |-> front_live && front_tag_match && front_done);
  a_tag_prompt :
  assert property (front_live && front_done && !release_now |-> wait_cnt < WAIT_MAX);
  a_tag_status :
  assert property (stat_fire |-> stat_first);

  c_tag_full :
  cover property (tag_full && release_now);

endmodule
