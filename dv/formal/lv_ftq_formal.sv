// =============================================================================
// lv_ftq_formal.sv : FTQ pointer-order proof checker
// =============================================================================

module lv_ftq_formal #(
    parameter ENTRIES = 6,
    parameter IDX_W   = 3,
    parameter INNER   = 0
) (
    input logic clk,
    input logic rst_n,

    // Pointers
    input logic [    IDX_W:0] head,
    input logic [    IDX_W:0] tail,
    input logic [    IDX_W:0] fetch,
    input logic [    IDX_W:0] prefetch,
    input logic               probe,
    input logic [    IDX_W:0] keep,
    input logic               room,
    input logic               copy_busy,
    input logic [    IDX_W:0] copy_ptr,
    input logic               sent_p2,
    input logic               sent_q,
    input logic [    IDX_W:0] part_tail,
    input logic [  IDX_W-1:0] part_idx,
    input logic               live_p1,
    input logic [  IDX_W-1:0] idx_p1,
    input logic               live_p2,
    input logic [  IDX_W-1:0] idx_p2,

    // Events
    input logic               issue_p0,
    input logic               fetch_valid,
    input logic               fetch_ready,
    input logic [        2:0] release_cnt,
    input logic [        5:0] r2_valid,
    input logic [        5:0] r2_blk_end,
    input logic [6*IDX_W-1:0] r2_idx,
    input logic               flush_all,
    input logic               part_valid,
    input logic               part_self,
    input logic               pd_valid,
    input logic [  IDX_W-1:0] pd_idx
);

  localparam SPAN = 2 * ENTRIES;
  localparam ORD_W = IDX_W + 2;

  typedef logic [ORD_W-1:0] ord_t;

  // ===========================================================================
  // Position arithmetic
  // ===========================================================================

  function automatic ord_t ord_of(input logic [IDX_W:0] ptr);
    ord_t index;
    index = ord_t'(ptr[IDX_W-1:0]);
    return ptr[IDX_W] ? index + ord_t'(ENTRIES) : index;
  endfunction

  function automatic ord_t ord_add(input ord_t from, input ord_t step);
    ord_t sum;
    sum = from + step;
    return (sum >= ord_t'(SPAN)) ? sum - ord_t'(SPAN) : sum;
  endfunction

  function automatic ord_t ord_dist(input ord_t from, input ord_t to);
    return (to >= from) ? to - from : to + ord_t'(SPAN) - from;
  endfunction

  function automatic ord_t offset_of(input logic [IDX_W-1:0] index,
                                     input logic [IDX_W-1:0] base);
    return (index >= base) ? ord_t'(index) - ord_t'(base) :
        ord_t'(index) + ord_t'(ENTRIES) - ord_t'(base);
  endfunction

  // ===========================================================================
  // Fetched-entry accounting
  // ===========================================================================

  ord_t head_pos;
  ord_t tail_pos;
  ord_t fetch_pos;
  ord_t prefetch_pos;
  ord_t keep_pos;
  ord_t kept;
  ord_t pd_offset;
  ord_t fetched_step;
  ord_t fetched_q;
  ord_t head_prev_q;
  ord_t tail_prev_q;
  logic issue_prev_q;
  logic redirect_prev_q;
  ord_t release_prev_q;
  ord_t keep_prev_q;
  logic started_q = 1'b0;
  logic live;
  logic handshake;

  assign live = started_q && rst_n;
  assign head_pos = ord_of(head);
  assign tail_pos = ord_of(tail);
  assign fetch_pos = ord_of(fetch);
  assign prefetch_pos = ord_of(prefetch);
  assign keep_pos = ord_of(keep);
  assign handshake = fetch_valid && fetch_ready;
  assign pd_offset = offset_of(pd_idx, head[IDX_W-1:0]);

  // Block of each renamed slot, counted from the head
  ord_t r2_block[6];
  always_comb begin
    r2_block[0] = '0;
    for (int slot = 1; slot < 6; slot++) begin
      r2_block[slot] = r2_block[slot-1] + ord_t'(r2_valid[slot-1] && r2_blk_end[slot-1]);
    end
  end

  // A partial flush keeps the fetched entries up to the redirecting one, and a
  // refetch from p2 gives back the redirecting entry's own fetch too
  assign kept = ord_dist(head_pos, ord_of(part_tail));
  assign fetched_step = fetched_q + ord_t'(handshake);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q       <= 1'b1;
      fetched_q       <= '0;
      head_prev_q     <= '0;
      tail_prev_q     <= '0;
      issue_prev_q    <= 1'b0;
      redirect_prev_q <= 1'b1;
      release_prev_q  <= '0;
      keep_prev_q     <= '0;
    end else begin
      if (flush_all) begin
        fetched_q <= '0;
      end else if (part_valid && part_self) begin
        fetched_q <= kept - ord_t'(1) - ord_t'(release_cnt);
      end else if (part_valid && fetched_step > kept) begin
        fetched_q <= kept - ord_t'(release_cnt);
      end else begin
        fetched_q <= fetched_step - ord_t'(release_cnt);
      end
      head_prev_q     <= head_pos;
      tail_prev_q     <= tail_pos;
      issue_prev_q    <= issue_p0;
      redirect_prev_q <= flush_all || part_valid;
      release_prev_q  <= flush_all ? '0 : ord_t'(release_cnt);
      keep_prev_q     <= keep_pos;
    end
  end

`ifdef FORMAL

  // ===========================================================================
  // Interface rules
  // ===========================================================================

  // Rename reports fetched blocks in order from the head, and predecode
  // redirects only a fetched entry that is still held. A redirecting entry is
  // still ahead of rename, so rename releases only older entries in that cycle,
  // and likewise for the blocks in p1 and p2.
  always_comb begin
    if (live) begin
      assume (ord_t'(release_cnt) <= fetched_q);
      assume (!pd_valid || (pd_idx < ENTRIES && pd_offset < fetched_q));
      assume (!part_valid || ord_t'(release_cnt) <= offset_of(part_idx, head[IDX_W-1:0]));
      assume (!live_p1 || ord_t'(release_cnt) <= offset_of(idx_p1, head[IDX_W-1:0]));
      assume (!live_p2 || ord_t'(release_cnt) <= offset_of(idx_p2, head[IDX_W-1:0]));
      for (int slot = 0; slot < 6; slot++) begin
        assume (!r2_valid[slot] || (r2_block[slot] < fetched_q && r2_idx[slot*IDX_W+:IDX_W] < ENTRIES &&
            offset_of(r2_idx[slot*IDX_W+:IDX_W], head[IDX_W-1:0]) == r2_block[slot]));
      end
    end
  end

  // ===========================================================================
  // Pointer-module inputs
  // ===========================================================================

  // Inputs that the rest of the FTQ gives the pointer module. They are assumed
  // when the pointer module is proved alone (INNER = 1) and asserted on the
  // whole unit.
  logic rule_room;
  logic rule_copy;
  logic rule_part;
  logic rule_self;

  assign rule_room = !issue_p0 || room;
  assign rule_copy = !copy_busy || (copy_ptr[IDX_W-1:0] < ENTRIES &&
      ord_dist(keep_prev_q, ord_of(copy_ptr)) <= ord_dist(keep_prev_q, head_pos));
  assign rule_part = !part_valid || (part_idx < ENTRIES && part_tail[IDX_W-1:0] < ENTRIES &&
      offset_of(part_idx, head[IDX_W-1:0]) < ord_dist(head_pos, tail_pos) &&
      ord_of(part_tail) == ord_add(ord_add(head_pos, offset_of(part_idx, head[IDX_W-1:0])), ord_t'(1)));
  assign rule_self = !part_self || (part_valid && part_idx == idx_p2 && sent_p2 &&
      offset_of(idx_p2, head[IDX_W-1:0]) + ord_t'(2) >= ord_dist(head_pos, tail_pos));

  if (INNER) begin : g_inner_assume
    always_comb begin
      if (live) begin
        assume (rule_room);
        assume (rule_copy);
        assume (rule_part);
        assume (rule_self);
      end
    end
  end else begin : g_inner_assert
    always_comb begin
      if (live) begin
        r_ftq_room : assert (rule_room);
        r_ftq_copy : assert (rule_copy);
        r_ftq_part_tail : assert (rule_part);
        r_ftq_self : assert (rule_self);
        r_ftq_sent : assert (!live_p2 || sent_q == sent_p2);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      a_ftq_range : assert (head[IDX_W-1:0] < ENTRIES && tail[IDX_W-1:0] < ENTRIES &&
          fetch[IDX_W-1:0] < ENTRIES && prefetch[IDX_W-1:0] < ENTRIES &&
          keep[IDX_W-1:0] < ENTRIES);
      a_ftq_occupancy : assert (ord_dist(keep_pos, tail_pos) <= ord_t'(ENTRIES) &&
          ord_dist(keep_pos, head_pos) <= ord_dist(keep_pos, tail_pos));
      a_ftq_fetch_tail : assert (ord_dist(head_pos, fetch_pos) <= ord_dist(head_pos, tail_pos));
      a_ftq_prefetch : assert (!probe || (ord_dist(head_pos, fetch_pos) < ord_dist(head_pos, prefetch_pos) &&
          ord_dist(head_pos, prefetch_pos) < ord_dist(head_pos, tail_pos)));
      a_ftq_fetched : assert (fetched_q == ord_dist(head_pos, fetch_pos));
      a_ftq_full : assert (!(ord_dist(keep_pos, tail_pos) == ord_t'(ENTRIES) && issue_p0));
      a_ftq_alloc : assert (redirect_prev_q ||
          tail_pos == ord_add(tail_prev_q, ord_t'(issue_prev_q)));
      a_ftq_squash : assert (!redirect_prev_q ||
          ord_dist(head_prev_q, tail_pos) <= ord_dist(head_prev_q, tail_prev_q));
      a_ftq_release : assert (redirect_prev_q || head_pos == ord_add(head_prev_q, release_prev_q));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_ftq_full : cover (ord_dist(keep_pos, tail_pos) == ord_t'(ENTRIES));
      c_ftq_wrap : cover (head[IDX_W] && fetched_q != 0);
      c_ftq_part : cover (part_valid && fetched_q > 1);
      c_ftq_self : cover (part_self && ord_dist(keep_pos, tail_pos) == ord_t'(ENTRIES));
    end
  end

`else

  // Concurrent form of the same properties for the simulator
  lv_ftq_chk #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .ORD_W  (IDX_W + 2)
  ) u_ftq_chk (
      .clk          (clk),
      .live         (live),
      .head_pos     (head_pos),
      .tail_pos     (tail_pos),
      .fetch_pos    (fetch_pos),
      .prefetch_pos (prefetch_pos),
      .keep_pos     (keep_pos),
      .fetched      (fetched_q),
      .head_prev    (head_prev_q),
      .tail_prev    (tail_prev_q),
      .issue_prev   (issue_prev_q),
      .redirect_prev(redirect_prev_q),
      .release_prev (release_prev_q),
      .head         (head),
      .tail         (tail),
      .fetch        (fetch),
      .prefetch     (prefetch),
      .keep         (keep),
      .keep_prev    (keep_prev_q),
      .room         (room),
      .copy_busy    (copy_busy),
      .copy_ptr     (copy_ptr),
      .sent_p2      (sent_p2),
      .sent_q       (sent_q),
      .part_tail    (part_tail),
      .probe        (probe),
      .issue_p0     (issue_p0),
      .release_cnt  (release_cnt),
      .r2_valid     (r2_valid),
      .r2_blk_end   (r2_blk_end),
      .r2_idx       (r2_idx),
      .pd_valid     (pd_valid),
      .pd_idx       (pd_idx),
      .part_valid   (part_valid),
      .part_self    (part_self),
      .part_idx     (part_idx),
      .live_p1      (live_p1),
      .idx_p1       (idx_p1),
      .live_p2      (live_p2),
      .idx_p2       (idx_p2)
  );

`endif

endmodule
