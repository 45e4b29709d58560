// =============================================================================
// lv_ftq_chk.sv : FTQ pointer-order properties as concurrent assertions
// =============================================================================

module lv_ftq_chk #(
    parameter ENTRIES = 48,
    parameter IDX_W   = 6,
    parameter ORD_W   = 8
) (
    input logic clk,
    input logic live,

    // Pointer positions and accounting of the formal checker
    input logic [ORD_W-1:0] head_pos,
    input logic [ORD_W-1:0] tail_pos,
    input logic [ORD_W-1:0] fetch_pos,
    input logic [ORD_W-1:0] prefetch_pos,
    input logic [ORD_W-1:0] keep_pos,
    input logic [ORD_W-1:0] fetched,
    input logic [ORD_W-1:0] head_prev,
    input logic [ORD_W-1:0] tail_prev,
    input logic             issue_prev,
    input logic             redirect_prev,
    input logic [ORD_W-1:0] release_prev,
    input logic [IDX_W:0]   head,
    input logic [IDX_W:0]   tail,
    input logic [IDX_W:0]   fetch,
    input logic [IDX_W:0]   prefetch,
    input logic [IDX_W:0]   keep,
    input logic [ORD_W-1:0] keep_prev,
    input logic             room,
    input logic             copy_busy,
    input logic [IDX_W:0]   copy_ptr,
    input logic             sent_p2,
    input logic             sent_q,
    input logic [IDX_W:0]   part_tail,

    // Events
    input logic               probe,
    input logic               issue_p0,
    input logic [        2:0] release_cnt,
    input logic [        5:0] r2_valid,
    input logic [        5:0] r2_blk_end,
    input logic [6*IDX_W-1:0] r2_idx,
    input logic               pd_valid,
    input logic [  IDX_W-1:0] pd_idx,
    input logic               part_valid,
    input logic               part_self,
    input logic [  IDX_W-1:0] part_idx,
    input logic               live_p1,
    input logic [  IDX_W-1:0] idx_p1,
    input logic               live_p2,
    input logic [  IDX_W-1:0] idx_p2
);

  localparam SPAN = 2 * ENTRIES;

  function automatic logic [ORD_W-1:0] span_of(input logic [ORD_W-1:0] from, input logic [ORD_W-1:0] to);
    return (to >= from) ? to - from : to + SPAN[ORD_W-1:0] - from;
  endfunction

  function automatic logic [ORD_W-1:0] step_of(input logic [ORD_W-1:0] from, input logic [ORD_W-1:0] step);
    logic [ORD_W-1:0] sum;
    sum = from + step;
    return (sum >= SPAN) ? sum - SPAN[ORD_W-1:0] : sum;
  endfunction

  function automatic logic [ORD_W-1:0] pos_of(input logic [IDX_W:0] ptr);
    return ptr[IDX_W] ? ORD_W'(ptr[IDX_W-1:0]) + ENTRIES[ORD_W-1:0] : ORD_W'(ptr[IDX_W-1:0]);
  endfunction

  function automatic logic [ORD_W-1:0] offset_of(input logic [IDX_W-1:0] index,
                                                 input logic [IDX_W-1:0] base);
    return (index >= base) ? ORD_W'(index) - ORD_W'(base) :
        ORD_W'(index) + ENTRIES[ORD_W-1:0] - ORD_W'(base);
  endfunction

  // Block ends in the slots older than a slot
  function automatic logic [ORD_W-1:0] block_of(input logic [5:0] ends, input int slot);
    logic [ORD_W-1:0] count;
    count = '0;
    for (int older = 0; older < slot; older++) count += ORD_W'(ends[older]);
    return count;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!live);

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  r_ftq_release : assert property (ORD_W'(release_cnt) <= fetched);
  r_ftq_pd : assert property (pd_valid |-> pd_idx < ENTRIES && offset_of(pd_idx, head[IDX_W-1:0]) < fetched);
  r_ftq_part : assert property (part_valid |-> ORD_W'(release_cnt) <= offset_of(part_idx, head[IDX_W-1:0]));
  r_ftq_p1 : assert property (live_p1 |-> ORD_W'(release_cnt) <= offset_of(idx_p1, head[IDX_W-1:0]));
  r_ftq_p2 : assert property (live_p2 |-> ORD_W'(release_cnt) <= offset_of(idx_p2, head[IDX_W-1:0]));

  for (genvar slot = 0; slot < 6; slot++) begin : g_r2
    r_ftq_r2 : assert property (r2_valid[slot] |->
        r2_idx[slot*IDX_W+:IDX_W] < ENTRIES &&
        offset_of(r2_idx[slot*IDX_W+:IDX_W], head[IDX_W-1:0]) == block_of(r2_valid & r2_blk_end, slot) &&
        block_of(r2_valid & r2_blk_end, slot) < fetched);
  end

  // ===========================================================================
  // Pointer-module inputs
  // ===========================================================================

  r_ftq_room : assert property (issue_p0 |-> room);
  r_ftq_copy : assert property (copy_busy |-> copy_ptr[IDX_W-1:0] < ENTRIES &&
      span_of(keep_prev, pos_of(copy_ptr)) <= span_of(keep_prev, head_pos));
  r_ftq_part_tail : assert property (part_valid |-> part_idx < ENTRIES && part_tail[IDX_W-1:0] < ENTRIES &&
      offset_of(part_idx, head[IDX_W-1:0]) < span_of(head_pos, tail_pos) &&
      pos_of(part_tail) == step_of(step_of(head_pos, offset_of(part_idx, head[IDX_W-1:0])), 1));
  r_ftq_self : assert property (part_self |-> part_valid && part_idx == idx_p2 && sent_p2 &&
      offset_of(idx_p2, head[IDX_W-1:0]) + 2 >= span_of(head_pos, tail_pos));
  r_ftq_sent : assert property (live_p2 |-> sent_q == sent_p2);

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_ftq_range : assert property (head[IDX_W-1:0] < ENTRIES && tail[IDX_W-1:0] < ENTRIES &&
      fetch[IDX_W-1:0] < ENTRIES && prefetch[IDX_W-1:0] < ENTRIES && keep[IDX_W-1:0] < ENTRIES);
  a_ftq_occupancy : assert property (span_of(keep_pos, tail_pos) <= ENTRIES &&
      span_of(keep_pos, head_pos) <= span_of(keep_pos, tail_pos));
  a_ftq_fetch_tail : assert property (span_of(head_pos, fetch_pos) <= span_of(head_pos, tail_pos));
  a_ftq_prefetch : assert property (probe |->
      span_of(head_pos, fetch_pos) < span_of(head_pos, prefetch_pos) &&
      span_of(head_pos, prefetch_pos) < span_of(head_pos, tail_pos));
  a_ftq_fetched : assert property (fetched == span_of(head_pos, fetch_pos));
  a_ftq_full : assert property (span_of(keep_pos, tail_pos) == ENTRIES |-> !issue_p0);
  a_ftq_alloc : assert property (!redirect_prev |-> tail_pos == step_of(tail_prev, ORD_W'(issue_prev)));
  a_ftq_squash : assert property (redirect_prev |->
      span_of(head_prev, tail_pos) <= span_of(head_prev, tail_prev));
  a_ftq_release : assert property (!redirect_prev |-> head_pos == step_of(head_prev, release_prev));

  c_ftq_full : cover property (span_of(keep_pos, tail_pos) == ENTRIES);
  c_ftq_part : cover property (part_valid && fetched > 1);

endmodule
