// =============================================================================
// lv_ib_chk.sv : instruction buffer order and occupancy
// =============================================================================

`default_nettype none

module lv_ib_chk (
    input logic           clk,
    input logic           rst_n,
    input logic           lv_flush_all,
    input logic           lv_drop_ib,
    input logic           lv_fix_ib,
    input logic [   15:0] lv_fix_kept_ib,
    input logic           lv_fix_taken_ib,
    input logic [   15:0] lv_wr_valid_f2,
    input logic [   15:0] lv_wr_order_f2,
    input logic [ 1023:0] lv_wr_pc_f2,
    input logic [  511:0] lv_wr_insn_f2,
    input logic [   15:0] lv_wr_rvc_f2,
    input logic [   95:0] lv_wr_ftq_idx_f2,
    input logic [   15:0] lv_wr_blk_end_f2,
    input logic [   15:0] lv_wr_pred_taken_f2,
    input logic [   31:0] lv_wr_br_slot_f2,
    input logic [   31:0] lv_wr_flt_f2,
    input logic [  127:0] lv_wr_rgn_f2,
    input logic [    5:0] lv_ib_valid,
    input logic           lv_ib_ready,
    input logic [  383:0] lv_ib_pc,
    input logic [  191:0] lv_ib_insn,
    input logic [    5:0] lv_ib_rvc,
    input logic [   35:0] lv_ib_ftq_idx,
    input logic [    5:0] lv_ib_blk_end,
    input logic [    5:0] lv_ib_pred_taken,
    input logic [   11:0] lv_ib_br_slot,
    input logic [   11:0] lv_ib_flt,
    input logic [   47:0] lv_ib_rgn,
    input logic [    5:0] lv_count_ib
);

  localparam int IB_N   = 48;
  localparam int DISP_N = 6;
  localparam int WR_N   = 16;

  typedef struct packed {
    logic [63:0] pc;
    logic [31:0] insn;
    logic        rvc;
    logic [5:0]  ftq_idx;
    logic        blk_end;
    logic        pred_taken;
    logic [1:0]  br_slot;
    logic [1:0]  flt;
    logic [7:0]  rgn;
  } entry_t;

  function automatic entry_t written(input int index);
    written.pc         = lv_wr_pc_f2[index*64+:64];
    written.insn       = lv_wr_insn_f2[index*32+:32];
    written.rvc        = lv_wr_rvc_f2[index];
    written.ftq_idx    = lv_wr_ftq_idx_f2[index*6+:6];
    written.blk_end    = lv_wr_blk_end_f2[index];
    written.pred_taken = lv_wr_pred_taken_f2[index];
    written.br_slot    = lv_wr_br_slot_f2[index*2+:2];
    written.flt        = lv_wr_flt_f2[index*2+:2];
    written.rgn        = lv_wr_rgn_f2[index*8+:8];
  endfunction

  function automatic entry_t offered(input int slot);
    offered.pc         = lv_ib_pc[slot*64+:64];
    offered.insn       = lv_ib_insn[slot*32+:32];
    offered.rvc        = lv_ib_rvc[slot];
    offered.ftq_idx    = lv_ib_ftq_idx[slot*6+:6];
    offered.blk_end    = lv_ib_blk_end[slot];
    offered.pred_taken = lv_ib_pred_taken[slot];
    offered.br_slot    = lv_ib_br_slot[slot*2+:2];
    offered.flt        = lv_ib_flt[slot*2+:2];
    offered.rgn        = lv_ib_rgn[slot*8+:8];
  endfunction

  // =============================================================================
  // Reference queue
  // =============================================================================

  // The shadows hold the queue after the last edge, so the properties compare
  // them with the group of the current cycle
  entry_t lv_model_q[$];
  entry_t lv_head_q  [DISP_N];
  int     lv_held_q;
  int     lv_last_q;
  int     lv_peak_q;

  int     lv_visible;
  logic [DISP_N-1:0] lv_match;
  int     lv_written;
  int     lv_taken;
  logic   lv_prefix;
  int     lv_kept;
  int     lv_fix_pos;
  entry_t lv_expect[DISP_N];

  // A p2 change cuts the block written in the last cycle to its kept
  // instructions and gives the last kept one the new direction, unless it
  // faulted, and the group offered in that cycle already sees the change
  assign lv_kept    = $countones(lv_fix_kept_ib);
  assign lv_fix_pos = lv_held_q - lv_last_q + lv_kept - 1;
  assign lv_visible = lv_held_q - (lv_drop_ib ? lv_last_q : lv_fix_ib ? lv_last_q - lv_kept : 0);
  assign lv_taken   = lv_ib_ready ? $countones(lv_ib_valid) : 0;
  assign lv_written = $countones(lv_wr_valid_f2);

  always_comb
    for (int k = 0; k < DISP_N; k++) begin
      lv_expect[k] = lv_head_q[k];
      if (lv_fix_ib && k == lv_fix_pos && lv_head_q[k].flt == '0) begin
        lv_expect[k].blk_end    = 1'b1;
        lv_expect[k].pred_taken = lv_fix_taken_ib;
      end
      lv_match[k] = offered(k) == lv_expect[k];
    end

  // Written instructions are the first ones of the order vector
  always_comb begin
    logic gap;
    gap       = 1'b0;
    lv_prefix = (lv_wr_valid_f2 & ~lv_wr_order_f2) == '0;
    for (int i = 0; i < WR_N; i++) begin
      if (lv_wr_order_f2[i] && !lv_wr_valid_f2[i]) gap = 1'b1;
      if (lv_wr_valid_f2[i] && gap) lv_prefix = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_model_q.delete();
      lv_held_q <= 0;
      lv_last_q <= 0;
      lv_peak_q <= 0;
      for (int k = 0; k < DISP_N; k++) lv_head_q[k] <= '0;
    end else begin
      int pushed;
      pushed = 0;
      if (lv_flush_all) begin
        lv_model_q.delete();
      end else begin
        if (lv_drop_ib)
          for (int n = 0; n < lv_last_q && lv_model_q.size() > 0; n++)
            void'(lv_model_q.pop_back());
        if (lv_fix_ib) begin
          for (int n = 0; n < lv_last_q - lv_kept && lv_model_q.size() > 0; n++)
            void'(lv_model_q.pop_back());
          if (lv_model_q.size() > 0 && lv_model_q[$].flt == '0) begin
            lv_model_q[$].blk_end    = 1'b1;
            lv_model_q[$].pred_taken = lv_fix_taken_ib;
          end
        end
        for (int n = 0; n < lv_taken && lv_model_q.size() > 0; n++) void'(lv_model_q.pop_front());
        if (!lv_drop_ib && !lv_fix_ib)
          for (int i = 0; i < WR_N; i++)
            if (lv_wr_valid_f2[i]) begin
              lv_model_q.push_back(written(i));
              pushed++;
            end
      end
      lv_last_q <= pushed;
      lv_held_q <= lv_model_q.size();
      if (lv_model_q.size() > lv_peak_q) lv_peak_q <= lv_model_q.size();
      for (int k = 0; k < DISP_N; k++)
        lv_head_q[k] <= (k < lv_model_q.size()) ? lv_model_q[k] : '0;
    end
  end

  // =============================================================================
  // Write side
  // =============================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lv_flush_all && !lv_drop_ib && !lv_fix_ib |-> lv_visible - lv_taken + lv_written <= IB_N)
  else $error("instruction buffer: %0d written with %0d held and %0d read", $sampled(lv_written),
              $sampled(lv_visible), $sampled(lv_taken));

  a_write_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) lv_prefix)
  else $error("instruction buffer: written %b is not the start of the cut %b", $sampled(lv_wr_valid_f2),
              $sampled(lv_wr_order_f2));

  // f2 is empty in the cycle of a withdrawal
  a_drop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lv_drop_ib |-> lv_wr_valid_f2 == '0)
  else $error("instruction buffer: block written in the cycle of a withdrawal");

  // A change applies to the block of the last write only, and keeps part of it
  a_fix_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_fix_ib |-> !lv_drop_ib && lv_wr_valid_f2 == '0 && lv_kept > 0 && lv_kept <= lv_last_q)
  else $error("instruction buffer: change keeps %0d of the %0d instructions last written",
              $sampled(lv_kept), $sampled(lv_last_q));

  // =============================================================================
  // Read side
  // =============================================================================

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lv_drop_ib |-> int'(lv_count_ib) == lv_held_q)
  else $error("instruction buffer: count %0d, %0d written and not read", $sampled(lv_count_ib), $sampled(lv_held_q));

  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_ib_valid[0] == (lv_visible > 0) && $countones(lv_ib_valid) <= lv_visible)
  else $error("instruction buffer: group %b with %0d instructions readable", $sampled(lv_ib_valid), $sampled(lv_visible));

  for (genvar slot = 0; slot < DISP_N; slot++) begin : g_slot
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lv_ib_valid[slot] |-> lv_match[slot])
    else $error("instruction buffer: slot %0d offers PC %h word %h, expected PC %h word %h", slot,
                $sampled(lv_ib_pc[slot*64+:64]), $sampled(lv_ib_insn[slot*32+:32]), $sampled(lv_expect[slot].pc),
                $sampled(lv_expect[slot].insn));
  end

  final $display("lv_ib_chk: at most %0d instructions held", lv_peak_q);

endmodule

bind lv_align_ib lv_ib_chk u_lv_ib_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_all       (lv_flush_all),
    .lv_drop_ib         (lv_drop_ib),
    .lv_fix_ib          (lv_fix_ib),
    .lv_fix_kept_ib     (lv_fix_kept_ib),
    .lv_fix_taken_ib    (lv_fix_taken_ib),
    .lv_wr_valid_f2     (lv_wr_valid_f2),
    .lv_wr_order_f2     (lv_wr_order_f2),
    .lv_wr_pc_f2        (lv_wr_pc_f2),
    .lv_wr_insn_f2      (lv_wr_insn_f2),
    .lv_wr_rvc_f2       (lv_wr_rvc_f2),
    .lv_wr_ftq_idx_f2   (lv_wr_ftq_idx_f2),
    .lv_wr_blk_end_f2   (lv_wr_blk_end_f2),
    .lv_wr_pred_taken_f2(lv_wr_pred_taken_f2),
    .lv_wr_br_slot_f2   (lv_wr_br_slot_f2),
    .lv_wr_flt_f2       (lv_wr_flt_f2),
    .lv_wr_rgn_f2       (lv_wr_rgn_f2),
    .lv_ib_valid        (lv_ib_valid),
    .lv_ib_ready        (lv_ib_ready),
    .lv_ib_pc           (lv_ib_pc),
    .lv_ib_insn         (lv_ib_insn),
    .lv_ib_rvc          (lv_ib_rvc),
    .lv_ib_ftq_idx      (lv_ib_ftq_idx),
    .lv_ib_blk_end      (lv_ib_blk_end),
    .lv_ib_pred_taken   (lv_ib_pred_taken),
    .lv_ib_br_slot      (lv_ib_br_slot),
    .lv_ib_flt          (lv_ib_flt),
    .lv_ib_rgn          (lv_ib_rgn),
    .lv_count_ib        (lv_count_ib)
);

`default_nettype wire
