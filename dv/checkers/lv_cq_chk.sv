// =============================================================================
// lv_cq_chk.sv : FTQ copy queue order and the copy write
// =============================================================================

`default_nettype none

module lv_cq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_flush_all,
    input logic        lv_bred_valid,
    input logic [ 5:0] lv_r2_valid,
    input logic [ 5:0] lv_r2_tq_new,
    input logic [35:0] lv_r2_tq_idx,
    input logic [41:0] lv_push_ptr,
    input logic        lv_cq_pop,
    input logic [ 6:0] lv_copy_ptr,
    input logic [ 5:0] lv_pop_tq,
    input logic [ 6:0] lv_cq_wr_q,
    input logic [ 6:0] lv_cq_rd_q,
    input logic        lv_cp_write,
    input logic [ 5:0] lv_cp_tq,
    input logic [ 6:0] lv_ftq_head,
    input logic        lv_keep_valid,
    input logic [ 6:0] lv_keep_ptr
);

  localparam int CQ_N   = 64;
  localparam int DISP_N = 6;
  localparam int FTQ_N  = 48;

  // Entries from a to b, both FTQ pointers with their wrap bit
  function automatic int ftq_dist(logic [6:0] a, logic [6:0] b);
    return (a[6] == b[6]) ? int'(b[5:0]) - int'(a[5:0]) : int'(b[5:0]) + FTQ_N - int'(a[5:0]);
  endfunction

  typedef struct packed {
    logic [6:0] ptr;
    logic [5:0] tq;
  } pair_t;

  // =============================================================================
  // Reference queue
  // =============================================================================

  pair_t lv_model_q[$];
  int    lv_held_q;
  pair_t lv_front_q;
  int    lv_peak_q;
  int    lv_pushes;
  logic  lv_popped_q;
  logic  [5:0] lv_popped_tq_q;
  logic  lv_flushed_q;
  logic  [6:0] lv_keep_q;

  always_comb begin
    lv_pushes = 0;
    for (int slot = 0; slot < DISP_N; slot++) lv_pushes += int'(lv_r2_valid[slot] && lv_r2_tq_new[slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_model_q.delete();
      lv_held_q      <= 0;
      lv_front_q     <= '0;
      lv_peak_q      <= 0;
      lv_popped_q    <= 1'b0;
      lv_popped_tq_q <= '0;
      lv_flushed_q   <= 1'b1;
      lv_keep_q      <= '0;
    end else begin
      lv_popped_q    <= lv_cq_pop && !lv_bred_valid;
      lv_popped_tq_q <= lv_pop_tq;
      lv_flushed_q   <= lv_flush_all;
      lv_keep_q      <= (lv_model_q.size() > 0) ? lv_model_q[0].ptr : lv_ftq_head;
      if (lv_flush_all) begin
        lv_model_q.delete();
      end else begin
        if (lv_cq_pop && lv_model_q.size() > 0) void'(lv_model_q.pop_front());
        for (int slot = 0; slot < DISP_N; slot++)
          if (lv_r2_valid[slot] && lv_r2_tq_new[slot])
            lv_model_q.push_back('{ptr: lv_push_ptr[slot*7+:7], tq: lv_r2_tq_idx[slot*6+:6]});
      end
      lv_held_q  <= lv_model_q.size();
      lv_front_q <= (lv_model_q.size() > 0) ? lv_model_q[0] : '0;
      if (lv_model_q.size() > lv_peak_q) lv_peak_q <= lv_model_q.size();
    end
  end

  // =============================================================================
  // Properties
  // =============================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lv_flush_all |-> lv_held_q - int'(lv_cq_pop) + lv_pushes <= CQ_N)
  else $error("copy queue: %0d pushed with %0d held", $sampled(lv_pushes), $sampled(lv_held_q));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(7'(lv_cq_wr_q - lv_cq_rd_q)) == lv_held_q)
  else $error("copy queue: holds %0d pairs, %0d pushed and not popped", $sampled(7'(lv_cq_wr_q - lv_cq_rd_q)),
              $sampled(lv_held_q));

  // One pair is popped in every cycle that holds one, outside a full flush
  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_cq_pop == (lv_held_q > 0 && !lv_flush_all))
  else $error("copy queue: pop %b with %0d pairs held", $sampled(lv_cq_pop), $sampled(lv_held_q));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_cq_pop && lv_held_q > 0 |-> {lv_copy_ptr, lv_pop_tq} == lv_front_q)
  else $error("copy queue: popped FTQ %h entry %0d, oldest pushed FTQ %h entry %0d", $sampled(lv_copy_ptr),
              $sampled(lv_pop_tq), $sampled(lv_front_q.ptr), $sampled(lv_front_q.tq));

  // The training-queue write follows its pop by one cycle
  a_copy_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_cp_write == (lv_popped_q && !lv_bred_valid) && (!lv_cp_write || lv_cp_tq == lv_popped_tq_q))
  else $error("copy queue: training-queue write %b of entry %0d, pop of entry %0d", $sampled(lv_cp_write),
              $sampled(lv_cp_tq), $sampled(lv_popped_tq_q));

  // The keep pointer is the oldest pending copy, or the head, of the cycle
  // before, and never lies past a pending copy or the head
  a_keep_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_keep_valid == !lv_flushed_q && (!lv_keep_valid || lv_keep_ptr == lv_keep_q))
  else $error("copy queue: keep pointer %b %h, expected %b %h", $sampled(lv_keep_valid), $sampled(lv_keep_ptr),
              !$sampled(lv_flushed_q), $sampled(lv_keep_q));

  a_keep_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_keep_valid ? (ftq_dist(lv_keep_ptr, lv_ftq_head) >= 0 && ftq_dist(lv_keep_ptr, lv_ftq_head) <= FTQ_N &&
                       (lv_held_q == 0 || (ftq_dist(lv_keep_ptr, lv_front_q.ptr) >= 0 &&
                                           ftq_dist(lv_keep_ptr, lv_front_q.ptr) <= ftq_dist(lv_keep_ptr, lv_ftq_head))))
                    : lv_held_q == 0)
  else $error("copy queue: keep pointer %h past the oldest copy %h or the head %h", $sampled(lv_keep_ptr),
              $sampled(lv_front_q.ptr), $sampled(lv_ftq_head));

  final $display("lv_cq_chk: at most %0d copies queued", lv_peak_q);

endmodule

bind lv_ftq_cq lv_cq_chk u_lv_cq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lv_flush_all (lv_flush_all),
    .lv_bred_valid(lv_bred_valid),
    .lv_r2_valid  (lv_r2_valid),
    .lv_r2_tq_new (lv_r2_tq_new),
    .lv_r2_tq_idx (lv_r2_tq_idx),
    .lv_push_ptr  ({
        lv_cq_push_ptr[5],
        lv_cq_push_ptr[4],
        lv_cq_push_ptr[3],
        lv_cq_push_ptr[2],
        lv_cq_push_ptr[1],
        lv_cq_push_ptr[0]
    }),
    .lv_cq_pop    (lv_cq_pop),
    .lv_copy_ptr  (lv_cq_front),
    .lv_pop_tq    (lv_cq_tq_q[lv_cq_rd_idx]),
    .lv_cq_wr_q   (lv_cq_wr_q),
    .lv_cq_rd_q   (lv_cq_rd_q),
    .lv_cp_write  (lv_cp_write),
    .lv_cp_tq     (lv_cp_tq),
    .lv_ftq_head  (lv_ftq_head),
    .lv_keep_valid(lv_copy_busy),
    .lv_keep_ptr  (lv_copy_ptr)
);

`default_nettype wire
