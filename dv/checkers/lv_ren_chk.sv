// =============================================================================
// lv_ren_chk.sv : rename register ownership and dispatch checks
// =============================================================================

`default_nettype none

module lv_ren_chk #(
    parameter OUT_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic lv_flush_all,

    // Decode to rename
    input logic [5:0] lv_de_valid,
    input logic       lv_de_ready,
    input logic [5:0] lv_de_ckpt_valid,

    // Maps and free lists
    input logic [255:0] lv_int_map,
    input logic [255:0] lv_int_ret_map,
    input logic [255:0] lv_fp_map,
    input logic [255:0] lv_fp_ret_map,
    input logic [  7:0] lv_int_list        [192],
    input logic [  7:0] lv_fp_list         [160],
    input logic [  8:0] lv_int_head,
    input logic [  8:0] lv_int_tail,
    input logic [  8:0] lv_fp_head,
    input logic [  8:0] lv_fp_tail,
    input logic [  8:0] lv_int_free,
    input logic [  8:0] lv_fp_free,
    input logic         lv_restore_be,
    input logic         lv_restore_ckpt,
    input logic [  8:0] lv_restore_int_head,
    input logic [  8:0] lv_restore_fp_head,

    // Retirement
    input logic [5:0] lv_ret_valid,
    input logic [5:0] lv_ret_dst_valid,

    // Training-queue room in r2
    input logic [5:0] lv_tq_valid,
    input logic [6:0] lv_tq_tail,
    input logic [6:0] lv_tq_head,
    input logic [5:0] lv_tq_fits,

    // Dispatch
    input logic             lv_dis_valid,
    input logic             lv_dis_ready,
    input logic [      5:0] lv_dis_slot_valid,
    input logic [     17:0] lv_dis_cfi,
    input logic [      5:0] lv_dis_ckpt_valid,
    input logic [      5:0] lv_dis_dst_valid,
    input logic [      5:0] lv_dis_dst_class,
    input logic [     47:0] lv_dis_dst_preg,
    input logic [OUT_W-1:0] lv_dis_bundle
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam INT_FL_N = LV_PREG_INT_N - 32;
  localparam FP_FL_N = LV_PREG_FP_N - 32;

  // ===========================================================================
  // Pointer helpers
  // ===========================================================================

  function automatic int unsigned ptr_count(input logic [8:0] later, input logic [8:0] earlier,
                                            input int unsigned entries);
    if (later[8] == earlier[8]) begin
      return int'(later[7:0]) - int'(earlier[7:0]);
    end
    return entries - int'(earlier[7:0]) + int'(later[7:0]);
  endfunction

  // Position of an entry index inside the region that starts at a pointer
  function automatic int unsigned ptr_offset(input int unsigned index, input logic [7:0] start,
                                             input int unsigned entries);
    return (index + entries - int'(start)) % entries;
  endfunction

  // ===========================================================================
  // Register ownership
  // ===========================================================================

  // Every physical register sits exactly once in the retirement map or in the
  // list array, because the committed region of the list is the whole array.
  // The speculative map holds distinct registers, none of them in the free region.
  logic lv_int_owned_ok;
  logic lv_fp_owned_ok;
  logic lv_int_spec_ok;
  logic lv_fp_spec_ok;
  logic lv_ptr_ok;

  always_comb begin
    int unsigned count[LV_PREG_INT_N];
    int unsigned fp_count[LV_PREG_FP_N];
    int unsigned int_free;
    int unsigned fp_free;
    bit seen[LV_PREG_INT_N];
    bit fp_seen[LV_PREG_FP_N];
    int unsigned preg;

    foreach (count[i]) count[i] = 0;
    foreach (fp_count[i]) fp_count[i] = 0;
    for (int lreg = 1; lreg < 32; lreg++) count[lv_int_ret_map[lreg*8+:8]]++;
    for (int lreg = 0; lreg < 32; lreg++) fp_count[lv_fp_ret_map[lreg*8+:8]]++;
    for (int e = 0; e < INT_FL_N; e++) count[lv_int_list[e]]++;
    for (int e = 0; e < FP_FL_N; e++) fp_count[lv_fp_list[e]]++;

    lv_int_owned_ok = (count[0] == 0);
    for (int i = 1; i < LV_PREG_INT_N; i++) lv_int_owned_ok &= (count[i] == 1);
    lv_fp_owned_ok = 1'b1;
    for (int i = 0; i < LV_PREG_FP_N; i++) lv_fp_owned_ok &= (fp_count[i] == 1);

    int_free = ptr_count(lv_int_tail, lv_int_head, INT_FL_N);
    fp_free  = ptr_count(lv_fp_tail, lv_fp_head, FP_FL_N);

    foreach (seen[i]) seen[i] = 1'b0;
    foreach (fp_seen[i]) fp_seen[i] = 1'b0;
    for (int e = 0; e < INT_FL_N; e++) begin
      if (int_free <= INT_FL_N && ptr_offset(e, lv_int_head[7:0], INT_FL_N) < int_free) begin
        seen[lv_int_list[e]] = 1'b1;
      end
    end
    for (int e = 0; e < FP_FL_N; e++) begin
      if (fp_free <= FP_FL_N && ptr_offset(e, lv_fp_head[7:0], FP_FL_N) < fp_free) begin
        fp_seen[lv_fp_list[e]] = 1'b1;
      end
    end

    lv_int_spec_ok = (lv_int_map[7:0] == 8'd0);
    for (int lreg = 1; lreg < 32; lreg++) begin
      preg = int'(lv_int_map[lreg*8+:8]);
      lv_int_spec_ok &= (preg != 0) && (preg < LV_PREG_INT_N) && !seen[preg];
      if (preg < LV_PREG_INT_N) seen[preg] = 1'b1;
    end
    lv_fp_spec_ok = 1'b1;
    for (int lreg = 0; lreg < 32; lreg++) begin
      preg = int'(lv_fp_map[lreg*8+:8]);
      lv_fp_spec_ok &= (preg < LV_PREG_FP_N) && !fp_seen[preg];
      if (preg < LV_PREG_FP_N) fp_seen[preg] = 1'b1;
    end

    lv_ptr_ok = (lv_int_head[7:0] < INT_FL_N) && (lv_int_tail[7:0] < INT_FL_N) &&
        (lv_fp_head[7:0] < FP_FL_N) && (lv_fp_tail[7:0] < FP_FL_N) &&
        (int_free <= INT_FL_N) && (fp_free <= FP_FL_N);
  end

  a_int_owned :
  assert property (@(posedge clk) disable iff (!rst_n) lv_int_owned_ok)
  else $error("integer register lost or duplicated");

  a_fp_owned :
  assert property (@(posedge clk) disable iff (!rst_n) lv_fp_owned_ok)
  else $error("FP register lost or duplicated");

  a_int_spec :
  assert property (@(posedge clk) disable iff (!rst_n) lv_int_spec_ok)
  else $error("integer map duplicates a register or maps a free one");

  a_fp_spec :
  assert property (@(posedge clk) disable iff (!rst_n) lv_fp_spec_ok)
  else $error("FP map duplicates a register or maps a free one");

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) lv_ptr_ok)
  else $error("free-list pointer out of range");

  // The registered free counts equal the distance of the registered pointers
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(lv_int_free) == ptr_count(lv_int_tail, lv_int_head, 192) &&
      int'(lv_fp_free) == ptr_count(lv_fp_tail, lv_fp_head, 160))
  else $error("free count %0d/%0d, pointers give %0d/%0d", $sampled(lv_int_free), $sampled(lv_fp_free),
              ptr_count($sampled(lv_int_tail), $sampled(lv_int_head), 192),
              ptr_count($sampled(lv_fp_tail), $sampled(lv_fp_head), 160));

  // The room bits kept from the cycle before match the tail and head of the
  // cycle whenever r2 holds a group
  logic [5:0] lv_tq_room_fits;

  always_comb begin
    for (int count = 0; count < 6; count++) begin
      lv_tq_room_fits[count] = count < 64 - int'(7'(lv_tq_tail - lv_tq_head));
    end
  end

  a_tq_room :
  assert property (@(posedge clk) disable iff (!rst_n) |lv_tq_valid |-> lv_tq_fits == lv_tq_room_fits)
  else $error("training-queue room %b, tail %0d and head %0d give %b", $sampled(lv_tq_fits),
              $sampled(lv_tq_tail), $sampled(lv_tq_head), $sampled(lv_tq_room_fits));

  // A restored head lies between the committed head and the current head
  logic [8:0] lv_int_cmt_head;
  logic [8:0] lv_fp_cmt_head;

  assign lv_int_cmt_head = {!lv_int_tail[8], lv_int_tail[7:0]};
  assign lv_fp_cmt_head  = {!lv_fp_tail[8], lv_fp_tail[7:0]};

  a_restore_head :
  assert property (@(posedge clk) disable iff (!rst_n) lv_restore_ckpt |-> (ptr_count(
      lv_restore_int_head, lv_int_cmt_head, INT_FL_N
  ) <= ptr_count(
      lv_int_head, lv_int_cmt_head, INT_FL_N
  )) && (ptr_count(
      lv_restore_fp_head, lv_fp_cmt_head, FP_FL_N
  ) <= ptr_count(
      lv_fp_head, lv_fp_cmt_head, FP_FL_N
  )))
  else $error("checkpoint head outside the in-flight region");

  // The back-end restore copies the registered retirement state
  a_no_retire_in_restore :
  assert property (@(posedge clk) disable iff (!rst_n) lv_restore_be |->
      !(|(lv_ret_valid & lv_ret_dst_valid)))
  else $error("retirement in the cycle after a back-end redirect");

  // ===========================================================================
  // Dispatch port
  // ===========================================================================

  a_dis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_dis_valid && !lv_dis_ready && !lv_flush_all |=>
      lv_dis_valid && $stable(
      lv_dis_bundle
  ))
  else $error("dispatch group changed before its transfer");

  a_dis_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) lv_dis_valid |->
      (lv_dis_slot_valid != 6'd0) && ((lv_dis_slot_valid & (lv_dis_slot_valid + 6'd1)) == 6'd0))
  else $error("dispatch slots not contiguous from slot 0");

  a_dis_one_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n) lv_dis_valid |-> $onehot0(
      lv_dis_ckpt_valid & lv_dis_slot_valid
  ))
  else $error("more than one checkpoint in a dispatch group");

  a_de_one_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lv_de_valid & lv_de_ckpt_valid))
  else $error("more than one checkpoint in a decoded group");

  // Checkpoints belong to conditional branches and JALR forms only
  logic lv_ckpt_type_ok;
  always_comb begin
    lv_ckpt_type_ok = 1'b1;
    for (int slot = 0; slot < LV_DISP_N; slot++) begin
      if (lv_dis_slot_valid[slot] && lv_dis_ckpt_valid[slot]) begin
        lv_ckpt_type_ok &= lv_dis_cfi[slot*3+:3] inside {LV_CFI_BR, LV_CFI_JALR, LV_CFI_ICALL,
                                                         LV_CFI_RET, LV_CFI_SWAP};
      end
    end
  end

  a_ckpt_type :
  assert property (@(posedge clk) disable iff (!rst_n) lv_dis_valid |-> lv_ckpt_type_ok)
  else $error("checkpoint on a micro-op that cannot mispredict");

  // A new destination is never integer register 0 and never out of range
  logic lv_dst_range_ok;
  always_comb begin
    lv_dst_range_ok = 1'b1;
    for (int slot = 0; slot < LV_DISP_N; slot++) begin
      if (lv_dis_slot_valid[slot] && lv_dis_dst_valid[slot]) begin
        if (lv_dis_dst_class[slot]) begin
          lv_dst_range_ok &= lv_dis_dst_preg[slot*8+:8] < LV_PREG_FP_N;
        end else begin
          lv_dst_range_ok &= (lv_dis_dst_preg[slot*8+:8] != 0) &&
              (lv_dis_dst_preg[slot*8+:8] < LV_PREG_INT_N);
        end
      end
    end
  end

  a_dst_range :
  assert property (@(posedge clk) disable iff (!rst_n) lv_dis_valid |-> lv_dst_range_ok)
  else $error("new destination out of range");

  // Decode handshake: a group offered and not taken stays offered
  a_de_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lv_de_valid != 6'd0) && !lv_de_ready && !lv_flush_all |=> (lv_de_valid != 6'd0))
  else $error("decoded group withdrawn without a flush");

endmodule

bind lv_ren lv_ren_chk #(
    .OUT_W(OUT_W)
) u_lv_ren_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_all       (lv_flush_all),
    .lv_de_valid        (lv_de_valid),
    .lv_de_ready        (lv_de_ready),
    .lv_de_ckpt_valid   (lv_de_ckpt_valid),
    .lv_int_map         (u_map.u_int_rat.lv_map_q),
    .lv_int_ret_map     (u_map.u_int_rat.lv_ret_map_q),
    .lv_fp_map          (u_map.u_fp_rat.lv_map_q),
    .lv_fp_ret_map      (u_map.u_fp_rat.lv_ret_map_q),
    .lv_int_list        (u_map.u_int_fl.lv_list_q),
    .lv_fp_list         (u_map.u_fp_fl.lv_list_q),
    .lv_int_head        (u_map.u_int_fl.lv_head_q),
    .lv_int_tail        (u_map.u_int_fl.lv_tail_q),
    .lv_fp_head         (u_map.u_fp_fl.lv_head_q),
    .lv_fp_tail         (u_map.u_fp_fl.lv_tail_q),
    .lv_int_free        (u_map.u_int_fl.lv_free_q),
    .lv_fp_free         (u_map.u_fp_fl.lv_free_q),
    .lv_restore_be      (lv_restore_be),
    .lv_ret_valid       (lv_ret_valid),
    .lv_ret_dst_valid   (lv_ret_dst_valid),
    .lv_tq_valid        (u_tq.lv_valid_r2),
    .lv_tq_tail         (u_tq.lv_tail_q),
    .lv_tq_head         (lv_tq_head),
    .lv_tq_fits         (u_tq.lv_fits_r2),
    .lv_restore_ckpt    (lv_restore_ckpt),
    .lv_restore_int_head(u_map.lv_restore_int_head),
    .lv_restore_fp_head (u_map.lv_restore_fp_head),
    .lv_dis_valid       (lv_dis_valid),
    .lv_dis_ready       (lv_dis_ready),
    .lv_dis_slot_valid  (lv_dis_slot_valid),
    .lv_dis_cfi         (lv_dis_cfi),
    .lv_dis_ckpt_valid  (lv_dis_ckpt_valid),
    .lv_dis_dst_valid   (lv_dis_dst_valid),
    .lv_dis_dst_class   (lv_dis_dst_class),
    .lv_dis_dst_preg    (lv_dis_dst_preg),
    .lv_dis_bundle      (u_out.lv_head_data_q)
);

`default_nettype wire
