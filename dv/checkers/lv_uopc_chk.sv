// =============================================================================
// lv_uopc_chk.sv : micro-op cache queues, ways and sources
// =============================================================================

`default_nettype none

// =============================================================================
// Micro-op queue
// =============================================================================

module lv_uopc_q_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          lv_flush_all,
    input logic [   5:0] lv_head_q,
    input logic [   5:0] lv_tail_q,
    input logic [   5:0] lv_count_q,
    input logic [   5:0] lv_count_v,
    input logic [   5:0] lv_cut_n,
    input logic [  47:0] lv_cut,
    input logic [  47:0] lv_inq,
    input logic [   5:0] lv_wr_n,
    input logic [  15:0] lv_uop_valid_u2,
    input logic [   5:0] lv_uop_idx_u2,
    input logic [1023:0] lv_uop_pc_u2,
    input logic [   5:0] lv_take,
    input logic          lv_bypass,
    input logic [   2:0] lv_cache_run,
    input logic [   5:0] lv_uq_valid,
    input logic          lv_uq_ready,
    input logic [   5:0] lv_uq_seg_end,
    input logic [   5:0] lv_uq_ckpt,
    input logic [  35:0] lv_uq_ftq_idx,
    input logic [ 383:0] lv_uq_pc,
    input logic [   5:0] lv_uq_blk_end
);

  localparam int N = 48;

  // Each queued micro-op is known by its FTQ index and PC
  typedef struct packed {
    logic [5:0]  idx;
    logic [63:0] pc;
  } tag_t;

  tag_t lv_model_q[$];
  int   lv_size;
  logic lv_order;

  assign lv_size = lv_model_q.size();

  // Slots taken from the queue show its head in order
  always_comb begin
    lv_order = 1'b1;
    for (int k = 0; k < 6; k++) begin
      if (lv_uq_valid[k] && !lv_bypass && k < lv_model_q.size()) begin
        if (lv_model_q[k].idx != lv_uq_ftq_idx[k*6+:6] || lv_model_q[k].pc != lv_uq_pc[k*64+:64])
          lv_order = 1'b0;
      end
      if (lv_uq_valid[k] && lv_bypass) begin
        if (lv_uop_idx_u2 != lv_uq_ftq_idx[k*6+:6] || lv_uop_pc_u2[k*64+:64] != lv_uq_pc[k*64+:64])
          lv_order = 1'b0;
      end
    end
  end

  // Cut entries form a suffix of the queue
  logic lv_suffix;
  always_comb begin
    logic seen;
    seen = 1'b0;
    lv_suffix = 1'b1;
    for (int k = 0; k < N; k++) begin
      int e;
      e = (int'(lv_head_q) + k) % N;
      if (k < int'(lv_count_q)) begin
        if (lv_cut[e]) seen = 1'b1;
        else if (seen) lv_suffix = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_model_q.delete();
    end else if (lv_flush_all) begin
      lv_model_q.delete();
    end else begin
      for (int k = 0; k < int'(lv_cut_n); k++)
      if (lv_model_q.size() > 0) void'(lv_model_q.pop_back());
      for (int k = 0; k < int'(lv_wr_n); k++)
      lv_model_q.push_back('{idx: lv_uop_idx_u2, pc: lv_uop_pc_u2[k*64+:64]});
      for (int k = 0; k < int'(lv_take); k++)
      if (lv_model_q.size() > 0) void'(lv_model_q.pop_front());
    end
  end

  // =============================================================================
  // Properties
  // =============================================================================

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lv_count_q <= 6'(N))
  else $error("uopc queue: count %0d", $sampled(lv_count_q));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lv_flush_all |-> 32'(lv_count_v) + 32'(lv_wr_n) <= N)
  else $error("uopc queue: %0d held and %0d written", $sampled(lv_count_v), $sampled(lv_wr_n));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lv_flush_all |-> 32'(lv_take) <= 32'(lv_count_v) + (lv_bypass ? 32'(lv_wr_n) : 0))
  else $error("uopc queue: %0d taken from %0d", $sampled(lv_take), $sampled(lv_count_v));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lv_count_q) == lv_size)
  else $error("uopc queue: count %0d, reference %0d", $sampled(lv_count_q), $sampled(lv_size));

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lv_tail_q) == (32'(lv_head_q) + 32'(lv_count_q)) % N)
  else
    $error(
        "uopc queue: tail %0d, head %0d, count %0d",
        $sampled(
            lv_tail_q
        ),
        $sampled(
            lv_head_q
        ),
        $sampled(
            lv_count_q
        )
    );

  a_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(lv_inq) == 32'(lv_count_q))
  else
    $error(
        "uopc queue: %0d entries marked, count %0d",
        $countones(
            $sampled(lv_inq)
        ),
        $sampled(
            lv_count_q
        )
    );

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) lv_order)
  else $error("uopc queue: group out of order with the written micro-ops");

  a_cut_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) lv_suffix)
  else $error("uopc queue: a dropped entry lies before a kept one");

  a_write_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lv_uop_valid_u2 + 16'd1) & lv_uop_valid_u2) == '0)
  else $error("uopc queue: u2 micro-ops %b are not a prefix", $sampled(lv_uop_valid_u2));

  a_group_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((lv_uq_valid + 6'd1) & lv_uq_valid) == '0)
  else $error("uopc queue: group %b is not contiguous from slot 0", $sampled(lv_uq_valid));

  a_group_avail :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_bypass |-> 32'($countones(
      lv_uq_valid
  )) <= 32'(lv_count_v))
  else
    $error(
        "uopc queue: group of %0d from %0d entries",
        $countones(
            $sampled(lv_uq_valid)
        ),
        $sampled(
            lv_count_v
        )
    );

  a_group_segments :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lv_uq_valid & lv_uq_seg_end
  ) <= 32'(lv_cache_run))
  else $error("uopc queue: group passes the cache run of %0d", $sampled(lv_cache_run));

  a_group_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(lv_uq_valid & lv_uq_ckpt) <= 1)
  else
    $error(
        "uopc queue: group with %0d checkpoints", $countones($sampled(lv_uq_valid & lv_uq_ckpt))
    );

  a_block_end_segment :
  assert property (@(posedge clk) disable iff (!rst_n) (lv_uq_blk_end & ~lv_uq_seg_end & lv_uq_valid) == '0)
  else $error("uopc queue: block end without segment end");

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lv_take) == (lv_uq_ready ? $countones(
      lv_uq_valid
  ) : 0))
  else $error("uopc queue: took %0d of the group", $sampled(lv_take));

  // Within the group the FTQ index changes only after a segment end
  logic lv_idx_order;
  always_comb begin
    lv_idx_order = 1'b1;
    for (int k = 1; k < 6; k++) begin
      if (lv_uq_valid[k] && !lv_uq_seg_end[k-1] &&
          lv_uq_ftq_idx[k*6+:6] != lv_uq_ftq_idx[(k-1)*6+:6])
        lv_idx_order = 1'b0;
    end
  end

  a_group_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) lv_idx_order)
  else $error("uopc queue: FTQ index changes inside a segment");

endmodule

bind lv_uopc_q lv_uopc_q_chk u_lv_uopc_q_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_flush_all   (lv_flush_all),
    .lv_head_q      (lv_head_q),
    .lv_tail_q      (lv_tail_q),
    .lv_count_q     (lv_count_q),
    .lv_count_v     (lv_count_v),
    .lv_cut_n       (lv_cut_n),
    .lv_cut         (lv_cut),
    .lv_inq         (lv_inq),
    .lv_wr_n        (lv_wr_n),
    .lv_uop_valid_u2(lv_uop_valid_u2),
    .lv_uop_idx_u2  (lv_uop_idx_u2),
    .lv_uop_pc_u2   (lv_uop_pc_u2),
    .lv_take        (lv_take),
    .lv_bypass      (lv_bypass),
    .lv_cache_run   (lv_cache_run),
    .lv_uq_valid    (lv_uq_valid),
    .lv_uq_ready    (lv_uq_ready),
    .lv_uq_seg_end  (lv_uq_seg_end),
    .lv_uq_ckpt     (lv_uq_ckpt),
    .lv_uq_ftq_idx  (lv_uq_ftq_idx),
    .lv_uq_pc       (lv_uq_pc),
    .lv_uq_blk_end  (lv_uq_blk_end)
);

// =============================================================================
// Order FIFO
// =============================================================================

module lv_uopc_ord_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lv_flush_all,
    input logic [4:0] lv_count_q,
    input logic [4:0] lv_keep,
    input logic       lv_push,
    input logic       lv_push_path_f0,
    input logic [5:0] lv_push_idx_f0,
    input logic       lv_ord_room,
    input logic [4:0] lv_pop,
    input logic       lv_uo_src,
    input logic [2:0] lv_uo_fetch_run,
    input logic [2:0] lv_ord_cache_run
);

  localparam int N = 16;

  logic [6:0] lv_model_q[$];
  int         lv_size;
  logic [6:0] lv_front;

  assign lv_size = lv_model_q.size();
  always_comb lv_front = (lv_model_q.size() > 0) ? lv_model_q[0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_model_q.delete();
    end else if (lv_flush_all) begin
      lv_model_q.delete();
    end else begin
      while (lv_model_q.size() > int'(lv_keep)) void'(lv_model_q.pop_back());
      for (int k = 0; k < int'(lv_pop); k++)
      if (lv_model_q.size() > 0) void'(lv_model_q.pop_front());
      if (lv_push) lv_model_q.push_back({lv_push_idx_f0, lv_push_path_f0});
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lv_count_q <= 5'(N))
  else $error("uopc order: count %0d", $sampled(lv_count_q));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) lv_push |-> lv_ord_room)
  else $error("uopc order: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_flush_all |-> lv_pop <= lv_keep)
  else $error("uopc order: %0d popped from %0d entries", $sampled(lv_pop), $sampled(lv_keep));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lv_count_q) == lv_size)
  else $error("uopc order: count %0d, reference %0d", $sampled(lv_count_q), $sampled(lv_size));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) lv_size > 0 |-> lv_uo_src == lv_front[0])
  else
    $error("uopc order: head path %0d, reference %0d", $sampled(lv_uo_src), $sampled(lv_front[0]));

  a_runs_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lv_uo_fetch_run != 3'd0 && lv_ord_cache_run != 3'd0 && lv_size > 0))
  else
    $error(
        "uopc order: fetch run %0d and cache run %0d at once",
        $sampled(
            lv_uo_fetch_run
        ),
        $sampled(
            lv_ord_cache_run
        )
    );

endmodule

bind lv_uopc_ord lv_uopc_ord_chk u_lv_uopc_ord_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lv_flush_all    (lv_flush_all),
    .lv_count_q      (lv_count_q),
    .lv_keep         (lv_keep),
    .lv_push         (lv_push),
    .lv_push_path_f0 (lv_push_path_f0),
    .lv_push_idx_f0  (lv_push_idx_f0),
    .lv_ord_room     (lv_ord_room),
    .lv_pop          (lv_pop),
    .lv_uo_src       (lv_uo_src),
    .lv_uo_fetch_run (lv_uo_fetch_run),
    .lv_ord_cache_run(lv_ord_cache_run)
);

// =============================================================================
// Build queue
// =============================================================================

module lv_uopc_bld_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lv_flush_bq,
    input logic [1:0] lv_wr_state,
    input logic [1:0] lv_bq_count,
    input logic [1:0] lv_push_n,
    input logic       lv_pop,
    input logic       lv_bw_req,
    input logic       lv_bw_go,
    input logic       lv_htwo
);

  localparam logic [1:0] WR_IDLE = 2'd0;
  localparam logic [1:0] WR_SELECT = 2'd1;
  localparam logic [1:0] WR_PART1 = 2'd2;
  localparam logic [1:0] WR_PART0 = 2'd3;

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lv_bq_count <= 2'd2)
  else $error("uopc build queue: count %0d", $sampled(lv_bq_count));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(lv_bq_count) + 3'(lv_push_n) <= 3'd2 + 3'(lv_pop))
  else
    $error(
        "uopc build queue: %0d pushed with %0d held", $sampled(lv_push_n), $sampled(lv_bq_count)
    );

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) lv_pop |-> lv_bq_count != 2'd0)
  else $error("uopc build queue: pop while empty");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (lv_wr_state == WR_IDLE) == (lv_bq_count == 2'd0))
  else
    $error(
        "uopc build queue: state %0d with %0d entries", $sampled(lv_wr_state), $sampled(lv_bq_count)
    );

  // Count after the pushes and the pop of the last cycle
  logic [1:0] lv_expect_q;
  always_ff @(posedge clk) lv_expect_q <= lv_bq_count + lv_push_n - 2'(lv_pop);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      lv_flush_bq
  ) |-> lv_bq_count == lv_expect_q)
  else
    $error(
        "uopc build queue: count %0d, expected %0d", $sampled(lv_bq_count), $sampled(lv_expect_q)
    );

  a_write_in_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_bw_go |-> lv_bw_req && (lv_wr_state == WR_PART0 || lv_wr_state == WR_PART1))
  else $error("uopc build queue: line write in state %0d", $sampled(lv_wr_state));

  a_part1_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_wr_state == WR_SELECT && lv_htwo && !lv_pop && !lv_flush_bq |=> lv_wr_state == WR_PART1)
  else $error("uopc build queue: a two-line block does not write part 1 first");

  a_part1_then_part0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_wr_state == WR_PART1 && lv_bw_go && !lv_flush_bq |=> lv_wr_state == WR_PART0)
  else $error("uopc build queue: part 1 written and part 0 not next");

endmodule

bind lv_uopc_bld lv_uopc_bld_chk u_lv_uopc_bld_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lv_flush_bq(lv_flush_bq),
    .lv_wr_state(lv_wr_state),
    .lv_bq_count(lv_bq_count),
    .lv_push_n  (lv_push_n),
    .lv_pop     (lv_pop),
    .lv_bw_req  (lv_bw_req),
    .lv_bw_go   (lv_bw_go),
    .lv_htwo    (lv_htwo)
);

// =============================================================================
// Ways and sources
// =============================================================================

module lv_uopc_top_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lv_hit_acc,
    input logic [4:0] lv_look_set,
    input logic [2:0] lv_look_way0,
    input logic [2:0] lv_look_way1,
    input logic       lv_look_two,
    input logic       lv_bw_go,
    input logic [4:0] lv_tw_set,
    input logic [2:0] lv_tw_way,
    input logic       lv_u1_read,
    input logic       lv_fetch_ready_f0,
    input logic       lv_uc_hit_f0,
    input logic       lv_ic_fetch_valid_f0,
    input logic       lv_ic_fetch_ready_f0,
    input logic [5:0] lv_uq_valid,
    input logic       lv_uo_src
);

  a_hit_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_hit_acc && lv_bw_go && lv_tw_set == lv_look_set |->
          lv_look_way0 != lv_tw_way && !(lv_look_two && lv_look_way1 == lv_tw_way))
  else
    $error(
        "uopc: hit on set %0d uses way %0d that the build writes",
        $sampled(
            lv_look_set
        ),
        $sampled(
            lv_tw_way
        )
    );

  a_two_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_hit_acc && lv_look_two |-> lv_look_way0 != lv_look_way1)
  else $error("uopc: part 0 and part 1 in one way");

  a_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) lv_bw_go |-> !lv_u1_read)
  else $error("uopc: line write in a u1 read cycle");

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(lv_uc_hit_f0 && lv_ic_fetch_valid_f0))
  else $error("uopc: fetch sent to both paths");

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_fetch_ready_f0 == (lv_uc_hit_f0 || (lv_ic_fetch_valid_f0 && lv_ic_fetch_ready_f0)))
  else $error("uopc: fetch ready without an accepting path");

  a_group_source :
  assert property (@(posedge clk) disable iff (!rst_n) lv_uq_valid != '0 |-> lv_uo_src == 1'b1)
  else $error("uopc: cache group offered while the order FIFO head is on the fetch path");

  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !lv_fetch_ready_f0 && !lv_ic_fetch_valid_f0 && !lv_uc_hit_f0 && lv_uq_valid == '0)
  else $error("uopc: output active in reset");

endmodule

bind lv_uopc lv_uopc_top_chk u_lv_uopc_top_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lv_hit_acc          (lv_hit_acc),
    .lv_look_set         (lv_look_set),
    .lv_look_way0        (lv_look_way0),
    .lv_look_way1        (lv_look_way1),
    .lv_look_two         (lv_look_two),
    .lv_bw_go            (lv_bw_go),
    .lv_tw_set           (lv_tw_set),
    .lv_tw_way           (lv_tw_way),
    .lv_u1_read          (lv_u1_read),
    .lv_fetch_ready_f0   (lv_fetch_ready_f0),
    .lv_uc_hit_f0        (lv_uc_hit_f0),
    .lv_ic_fetch_valid_f0(lv_ic_fetch_valid_f0),
    .lv_ic_fetch_ready_f0(lv_ic_fetch_ready_f0),
    .lv_uq_valid         (lv_uq_valid),
    .lv_uo_src           (lv_uo_src)
);

`default_nettype wire
