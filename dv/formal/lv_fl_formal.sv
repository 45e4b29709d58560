// =============================================================================
// lv_fl_formal.sv : free-list proof harness with reference accounting
// =============================================================================

module lv_fl_formal #(
    parameter ENTRIES = 6,
    parameter IDX_W   = 3,
    parameter FIRST   = 2
) (
    input logic clk,
    input logic rst_n,

    // Tracked register, taken in reset
    input logic [7:0] track,

    // Pop, push and restore
    input logic           pop_valid,
    input logic [    2:0] pop_cnt,
    input logic [    5:0] push_valid,
    input logic [   47:0] push_preg,
    input logic           restore_be,
    input logic           restore_ckpt,
    input logic [IDX_W:0] restore_head
);

  localparam SPAN = 2 * ENTRIES;
  localparam ORD_W = IDX_W + 2;
  localparam TOTAL = FIRST + ENTRIES;
  localparam PTR_W = IDX_W + 1;
  localparam N = 6;

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] FLIGHT = 2'd1;
  localparam [1:0] ARCH = 2'd2;

  typedef logic [ORD_W-1:0] ord_t;

  // ===========================================================================
  // Position arithmetic
  // ===========================================================================

  // A position is the pointer as one number from 0 to 2*ENTRIES-1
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

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic [       47:0] pop_preg;
  logic [    IDX_W:0] free_cnt;
  logic [8*PTR_W-1:0] head_plus;

  lv_ren_freelist #(
      .ENTRIES(ENTRIES),
      .FIRST  (FIRST),
      .IDX_W  (IDX_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_pop_preg_r2 (pop_preg),
      .lv_free_cnt_r2 (free_cnt),
      .lv_head_plus_r2(head_plus),
      .lv_pop_valid_r2(pop_valid),
      .lv_pop_cnt_r2  (pop_cnt),
      .lv_push_valid  (push_valid),
      .lv_push_preg   (push_preg),
      .lv_restore_be  (restore_be),
      .lv_restore_ckpt(restore_ckpt),
      .lv_restore_head(restore_head)
  );

  // ===========================================================================
  // Reference accounting
  // ===========================================================================

  logic         started_q = 1'b0;
  logic [  7:0] track_q;
  ord_t         commit_q;
  ord_t         head_q;
  ord_t         flight_q;
  logic [  1:0] state_q;
  ord_t         pos_q;
  logic         restored_be_q;
  logic         handed_q;

  ord_t         rtl_head;
  ord_t         rtl_free;
  ord_t         push_cnt;
  ord_t         rank      [N];
  logic [N-1:0] push_track;
  ord_t         track_rank;
  ord_t         commit_next;
  ord_t         back_head;
  ord_t         squashed;
  logic         live;
  logic         pop_fire;
  logic         retire_hit;
  logic         squash_hit;
  logic         pop_hit;

  assign live = started_q && rst_n;
  assign rtl_head = ord_of(head_plus[PTR_W-1:0]);
  assign rtl_free = ord_t'(free_cnt);
  assign pop_fire = pop_valid && !restore_be && !restore_ckpt;
  assign back_head = ord_of(restore_head);

  // Push ranks
  always_comb begin
    push_cnt   = '0;
    track_rank = '0;
    for (int slot = 0; slot < N; slot++) begin
      rank[slot] = push_cnt;
      push_track[slot] = push_valid[slot] && (push_preg[slot*8+:8] == track_q);
      if (push_track[slot]) track_rank = push_cnt;
      if (push_valid[slot]) push_cnt = push_cnt + 1'b1;
    end
  end

  assign commit_next = ord_add(commit_q, push_cnt);
  assign squashed = restore_be ? flight_q : ord_dist(back_head, head_q);
  assign retire_hit = (state_q == FLIGHT) && (ord_dist(commit_q, pos_q) < push_cnt);
  assign squash_hit = (state_q == FLIGHT) && (restore_be ||
      (restore_ckpt && (ord_dist(back_head, pos_q) < ord_dist(back_head, head_q))));
  assign pop_hit = pop_fire && (state_q == FREE) && (ord_dist(head_q, pos_q) < ord_t'(pop_cnt));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q     <= 1'b1;
      track_q       <= track;
      commit_q      <= '0;
      head_q        <= '0;
      flight_q      <= '0;
      restored_be_q <= 1'b0;
      handed_q      <= 1'b0;
      state_q       <= (track < FIRST) ? ARCH : FREE;
      pos_q         <= (track < FIRST) ? '0 : ord_t'(track - FIRST);
    end else begin
      commit_q      <= commit_next;
      restored_be_q <= restore_be;
      handed_q      <= handed_q || pop_hit;

      if (restore_be) begin
        head_q   <= commit_q;
        flight_q <= '0;
      end else if (restore_ckpt) begin
        head_q   <= back_head;
        flight_q <= flight_q - push_cnt - squashed;
      end else if (pop_valid) begin
        head_q   <= ord_add(head_q, ord_t'(pop_cnt));
        flight_q <= flight_q - push_cnt + ord_t'(pop_cnt);
      end else begin
        flight_q <= flight_q - push_cnt;
      end

      // Tracked register
      if (|push_track) begin
        state_q <= FREE;
        pos_q   <= ord_add(ord_add(commit_q, ord_t'(ENTRIES)), track_rank);
      end else if (retire_hit) begin
        state_q <= ARCH;
      end else if (squash_hit) begin
        state_q <= FREE;
      end else if (pop_hit) begin
        state_q <= FLIGHT;
      end
    end
  end

  // Array entries along the ring from the committed head
  logic [ENTRIES*8-1:0] list_all;
  logic [ENTRIES*ORD_W-1:0] ring_index_all;
  logic [ENTRIES-1:0] ring_track_all;

  for (genvar offset = 0; offset < ENTRIES; offset++) begin : g_list
    ord_t ring_pos;
    assign ring_pos = ord_add(commit_q, ord_t'(offset));
    assign ring_index_all[offset*ORD_W+:ORD_W] = (ring_pos >= ord_t'(ENTRIES)) ?
        ring_pos - ord_t'(ENTRIES) : ring_pos;
    assign ring_track_all[offset] = (state_q != ARCH) && (pos_q == ring_pos);
    assign list_all[offset*8+:8] = u_dut.lv_list_q[offset];
  end

`ifdef FORMAL

  // ===========================================================================
  // Interface rules
  // ===========================================================================

  always_comb begin
    if (live) begin
      assume (track_q < TOTAL);
      assume (!(restore_be && restore_ckpt));
      assume (!pop_valid || (!restore_be && !restore_ckpt));
      assume (!pop_valid || (pop_cnt <= N && ord_t'(pop_cnt) <= ord_t'(ENTRIES) - flight_q));
      assume (!restore_be || push_valid == '0);
      assume (push_cnt <= flight_q);
      assume (!restore_ckpt || (restore_head[IDX_W-1:0] < ENTRIES &&
          ord_dist(commit_next, back_head) <= ord_dist(commit_next, head_q)));
      assume ($countones(push_track) <= 1);
      for (int slot = 0; slot < N; slot++) begin
        assume (!push_track[slot] || state_q == ARCH ||
            (state_q == FLIGHT && ord_dist(commit_q, pos_q) < rank[slot]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar slot = 0; slot < N; slot++) begin : g_pop
    wire popped = pop_fire && (slot < pop_cnt);
    wire at_track = (state_q == FREE) && (pos_q == ord_add(head_q, ord_t'(slot)));

    always_comb begin
      if (live) begin
        a_fl_unique : assert (!(popped && pop_preg[slot*8+:8] == track_q) || at_track);
        a_fl_kept : assert (!(popped && at_track) || pop_preg[slot*8+:8] == track_q);
      end
    end
  end

  for (genvar offset = 0; offset < ENTRIES; offset++) begin : g_ring
    wire [7:0] entry = list_all[ring_index_all[offset*ORD_W+:IDX_W]*8+:8];

    always_comb begin
      if (live) begin
        a_fl_slot : assert ((entry == track_q) == ring_track_all[offset]);
      end
    end
  end

  always_comb begin
    if (live) begin
      a_fl_model : assert (head_q < SPAN && commit_q < SPAN && (state_q == ARCH || pos_q < SPAN) &&
          flight_q <= ENTRIES && flight_q == ord_dist(commit_q, head_q) &&
          (state_q != FREE || ord_dist(head_q, pos_q) < ord_t'(ENTRIES) - flight_q) &&
          (state_q != FLIGHT || ord_dist(commit_q, pos_q) < flight_q) && state_q != 2'd3);
    end
  end

  always_comb begin
    if (live) begin
      a_fl_count : assert (rtl_free + flight_q == ord_t'(ENTRIES));
      a_fl_bound : assert (rtl_free <= ord_t'(ENTRIES) && u_dut.lv_head_q[IDX_W-1:0] < ENTRIES &&
          u_dut.lv_tail_q[IDX_W-1:0] < ENTRIES);
      a_fl_order : assert (rtl_head == head_q);
      a_fl_commit : assert (ord_add(rtl_head, rtl_free) == ord_add(commit_q, ord_t'(ENTRIES)));
      a_fl_restore : assert (!restored_be_q || rtl_free == ord_t'(ENTRIES));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_fl_empty : cover (rtl_free == 0);
      c_fl_reuse : cover (pop_hit && handed_q);
      c_fl_squash : cover (squash_hit && restore_ckpt);
      c_fl_pop_n : cover (pop_fire && pop_cnt == N);
      c_fl_push_n : cover (push_cnt == N);
    end
  end

`endif

endmodule
