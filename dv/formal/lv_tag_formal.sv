// =============================================================================
// lv_tag_formal.sv : guard-tag pool harness with region accounting
// =============================================================================

module lv_tag_formal (
    input logic clk,
    input logic rst_n,

    // Group leaving de, or a limit cut
    input logic        leave,
    input logic        cut,
    input logic [ 2:0] old_cnt,
    input logic        old_end,
    input logic        old_div,
    input logic        guard,
    input logic [ 2:0] new_cnt,
    input logic        new_end,
    input logic        new_div,
    input logic        ck_take,
    input logic [ 1:0] ck_kind,
    input logic [ 2:0] ck_slot,
    input logic [ 3:0] ck_idx,
    input logic [15:0] ck_drop,

    // Flush
    input logic       flush_be,
    input logic       flush_ckpt_valid,
    input logic [3:0] flush_ckpt,

    // Dispatch, retirement and status
    input logic        dis_valid,
    input logic        dis_ready,
    input logic [ 5:0] dis_slot_valid,
    input logic [11:0] dis_role,
    input logic [23:0] dis_gtag,
    input logic [ 5:0] ret_valid,
    input logic [11:0] ret_role,
    input logic        rgn_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAGS = LV_GTAG_N;
  localparam TAG_W = LV_GTAG_W;
  localparam CKPTS = LV_CKPT_N;
  localparam CK_W = LV_CKPT_IDX_W;
  localparam CNT_W = LV_RGN_SIZE_W;
  localparam SEQ_W = TAG_W + 2;
  localparam N = 6;
  localparam WAIT_MAX = 2;

  localparam [1:0] CK_NONE = 2'd0;
  localparam [1:0] CK_OLD = 2'd1;
  localparam [1:0] CK_GUARD = 2'd2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic               flush_all;
  logic [        1:0] end_valid;
  logic [2*TAG_W-1:0] end_tag;
  logic [2*CNT_W-1:0] end_size;
  logic               ck_in;
  cnt_t               ck_pos;
  logic               tag_full;
  logic [  TAG_W-1:0] tag_next;
  logic               rgn_valid;
  logic [  TAG_W-1:0] rgn_gtag;
  logic               rgn_diverged;

  assign flush_all = flush_be || flush_ckpt_valid;

  lv_dec_tag u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_flush_all       (flush_all),
      .lv_flush_be        (flush_be),
      .lv_flush_ckpt_valid(flush_ckpt_valid),
      .lv_flush_ckpt      (flush_ckpt[CK_W-1:0]),
      .lv_leave_de        (leave),
      .lv_cut_de          (cut),
      .lv_alloc_de        (guard),
      .lv_end_valid_de    (end_valid),
      .lv_end_tag_de      (end_tag),
      .lv_end_div_de      ({new_div, old_div}),
      .lv_end_size_de     (end_size),
      .lv_ck_take_de      (ck_take),
      .lv_ck_idx_de       (ck_idx[CK_W-1:0]),
      .lv_ck_in_de        (ck_in),
      .lv_ck_pos_de       (ck_pos),
      .lv_tag_full        (tag_full),
      .lv_tag_next        (tag_next),
      .lv_dis_valid       (dis_valid),
      .lv_dis_ready       (dis_ready),
      .lv_dis_slot_valid  (dis_slot_valid),
      .lv_dis_role        (dis_role),
      .lv_dis_gtag        (dis_gtag[N*TAG_W-1:0]),
      .lv_ret_valid       (ret_valid),
      .lv_ret_role        (ret_role),
      .lv_rgn_valid       (rgn_valid),
      .lv_rgn_ready       (rgn_ready),
      .lv_rgn_gtag        (rgn_gtag),
      .lv_rgn_diverged    (rgn_diverged)
  );

  // ===========================================================================
  // Region accounting
  // ===========================================================================

  // Regions are numbered in allocation order. Record s lives in slot s mod
  // TAGS, with the tag the pool gave it, its micro-ops so far (the final size
  // once ended) and its retired micro-ops.
  logic started_q = 1'b0;
  seq_t front_q;
  seq_t back_q;
  logic open_q;
  logic [TAG_W-1:0] tag_q[TAGS];
  cnt_t size_q[TAGS];
  cnt_t gone_q[TAGS];
  logic [TAGS-1:0] ended_q;
  logic [TAGS-1:0] disp_q;
  logic [TAGS-1:0] sent_q;
  logic [3:0] wait_q;

  // Checkpoint records: boundary (regions before it are older), whether the
  // micro-op is in a region, and its position there. A resolution without a
  // flush drops a record (ck_drop).
  logic [CKPTS-1:0] ck_live_q;
  logic [CKPTS-1:0] ck_fresh_q;
  logic [CKPTS-1:0] ck_in_q;
  seq_t ck_seq_q[CKPTS];
  cnt_t ck_pos_q[CKPTS];

  logic live;
  seq_t count;
  seq_t open_seq;
  logic [TAG_W-1:0] open_slot;
  logic [TAG_W-1:0] front_slot;

  assign live = started_q && rst_n;
  assign count = back_q - front_q;
  assign open_seq = back_q - seq_t'(1);
  assign open_slot = open_seq[TAG_W-1:0];
  assign front_slot = front_q[TAG_W-1:0];

  function automatic logic [TAG_W-1:0] slot_of(input seq_t seq);
    return seq[TAG_W-1:0];
  endfunction

  // Region slot is live
  function automatic logic held(input seq_t front, input seq_t back, input int slot);
    seq_t offset;
    offset = seq_t'(slot) - seq_t'(front[TAG_W-1:0]);
    offset = {{(SEQ_W - TAG_W) {1'b0}}, offset[TAG_W-1:0]};
    return offset < back - front;
  endfunction

  // De outputs built from the group
  assign end_valid = {leave && guard && new_end, (leave && open_q && old_end) || (cut && open_q)};
  assign end_tag = {tag_next, tag_q[open_slot]};
  assign end_size = {
    cnt_t'(new_cnt), cut ? size_q[open_slot] : size_q[open_slot] + cnt_t'(old_cnt)
  };
  assign ck_in = (ck_kind != CK_NONE);
  assign ck_pos = (ck_kind == CK_GUARD) ? cnt_t'(1) : size_q[open_slot] + cnt_t'(ck_slot);

  // Retirement, oldest region first
  logic [2:0] ret_cnt;
  cnt_t take[TAGS];
  logic ret_ok;
  logic [TAGS-1:0] done;

  always_comb begin
    ret_cnt = '0;
    for (int slot = 0; slot < N; slot++) begin
      if (ret_valid[slot] && ret_role[slot*2+:2] != LV_ROLE_NONE) ret_cnt = ret_cnt + 1'b1;
    end
  end

  always_comb begin
    logic [3:0] rest;
    logic blocked;
    logic [TAG_W-1:0] slot;
    cnt_t avail;
    rest = 4'(ret_cnt);
    blocked = 1'b0;
    ret_ok = 1'b1;
    for (int tag = 0; tag < TAGS; tag++) take[tag] = '0;
    for (int offset = 0; offset < TAGS; offset++) begin
      slot = front_slot + TAG_W'(offset);
      if (seq_t'(offset) < count && !blocked) begin
        avail = size_q[slot] - gone_q[slot];
        take[slot] = (cnt_t'(rest) < avail) ? cnt_t'(rest) : avail;
        if (take[slot] != 0 && !sent_q[slot]) ret_ok = 1'b0;
        rest = rest - 4'(take[slot]);
        if (!ended_q[slot] || gone_q[slot] + take[slot] != size_q[slot]) blocked = 1'b1;
      end
    end
    if (rest != 0) ret_ok = 1'b0;
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_done
    assign done[tag] = ended_q[tag] && gone_q[tag] == size_q[tag];
  end

  // Release seen in the pool
  logic release_now;
  assign release_now = u_dut.lv_release && !flush_be;

  // Flush to a checkpoint
  logic [CK_W-1:0] fc;
  seq_t flush_back;
  seq_t flush_keep;
  logic [TAG_W-1:0] flush_slot;
  logic flush_ok;

  assign fc = flush_ckpt[CK_W-1:0];
  assign flush_back = ck_seq_q[fc];
  assign flush_keep = flush_back - front_q;
  assign flush_slot = slot_of(flush_back - seq_t'(1));

  always_comb begin
    logic [TAG_W-1:0] slot;
    flush_ok = ck_live_q[fc] && !ck_fresh_q[fc] && flush_keep <= count;
    if (ck_in_q[fc]) begin
      flush_ok = flush_ok && flush_keep != 0 && ended_q[flush_slot] && sent_q[flush_slot] &&
          ck_pos_q[fc] <= size_q[flush_slot] && gone_q[flush_slot] + take[flush_slot] < ck_pos_q[fc];
    end else begin
      flush_ok = flush_ok && (!open_q || flush_keep < count);
      for (int offset = 0; offset < TAGS; offset++) begin
        slot = front_slot + TAG_W'(offset);
        if (seq_t'(offset) >= flush_keep && seq_t'(offset) < count &&
            gone_q[slot] + take[slot] != 0) begin
          flush_ok = 1'b0;
        end
      end
    end
  end

  // Dispatch of guards
  logic [TAGS-1:0] dis_hit;
  logic [TAGS-1:0] dis_slot;
  logic dis_ok;

  always_comb begin
    logic [TAG_W-1:0] tag;
    dis_hit = '0;
    dis_ok  = 1'b1;
    for (int slot = 0; slot < N; slot++) begin
      tag = dis_gtag[slot*TAG_W+:TAG_W];
      if (dis_slot_valid[slot] && dis_role[slot*2+:2] == LV_ROLE_GUARD) begin
        if (dis_hit[tag]) dis_ok = 1'b0;
        dis_hit[tag] = 1'b1;
      end
    end
    dis_slot = '0;
    for (int slot = 0; slot < TAGS; slot++) begin
      if (held(front_q, back_q, slot) && dis_hit[tag_q[slot]]) begin
        dis_slot[slot] = 1'b1;
        if (disp_q[slot]) dis_ok = 1'b0;
      end
    end
    if ($countones(dis_slot) != $countones(dis_hit)) dis_ok = 1'b0;
  end

  logic dis_fire;
  logic stat_fire;
  logic [TAG_W-1:0] stat_slot;
  logic stat_first;

  assign dis_fire  = dis_valid && dis_ready && !flush_all;
  assign stat_fire = rgn_valid && rgn_ready && !flush_all;

  // The reported region is the oldest one whose status has not been sent
  always_comb begin
    logic [TAG_W-1:0] slot;
    logic found;
    stat_slot = '0;
    found = 1'b0;
    for (int offset = 0; offset < TAGS; offset++) begin
      slot = front_slot + TAG_W'(offset);
      if (seq_t'(offset) < count && !sent_q[slot] && !found) begin
        stat_slot = slot;
        found = 1'b1;
      end
    end
    stat_first = found && tag_q[stat_slot] == rgn_gtag && ended_q[stat_slot] && disp_q[stat_slot];
  end

  // Group legality
  logic group_ok;
  always_comb begin
    group_ok = 1'b1;
    if (leave) begin
      if (flush_all || cut) group_ok = 1'b0;
      if (int'(old_cnt) + int'(new_cnt) > N) group_ok = 1'b0;
      if (!open_q && (old_cnt != 0 || old_end)) group_ok = 1'b0;
      if (open_q && guard && !old_end) group_ok = 1'b0;
      if (guard && (tag_full || new_cnt == 0)) group_ok = 1'b0;
      if (!guard && (new_cnt != 0 || new_end)) group_ok = 1'b0;
      if (open_q && int'(size_q[open_slot]) + int'(old_cnt) > LV_RGN_UOP_MAX) group_ok = 1'b0;
    end else begin
      if (guard || ck_take) group_ok = 1'b0;
    end
    if (cut && !open_q) group_ok = 1'b0;
    if (ck_take) begin
      if (ck_live_q[ck_idx[CK_W-1:0]] || ck_idx >= CKPTS) group_ok = 1'b0;
      if (ck_kind == CK_GUARD && !guard) group_ok = 1'b0;
      if (ck_kind != CK_GUARD && guard) group_ok = 1'b0;
      if (ck_kind == CK_OLD && (ck_slot == 0 || ck_slot > old_cnt)) group_ok = 1'b0;
      if (ck_kind == CK_NONE && open_q && !old_end) group_ok = 1'b0;
      if (ck_kind == 2'd3) group_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Accounting update
  // ===========================================================================

  seq_t front_next;
  seq_t back_next;

  always_comb begin
    front_next = flush_be ? back_q : (release_now ? front_q + seq_t'(1) : front_q);
    if (flush_be) begin
      back_next = back_q;
    end else if (flush_ckpt_valid) begin
      back_next = flush_back;
    end else if (leave && guard) begin
      back_next = back_q + seq_t'(1);
    end else begin
      back_next = back_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q  <= 1'b1;
      front_q    <= '0;
      back_q     <= '0;
      open_q     <= 1'b0;
      ended_q    <= '0;
      disp_q     <= '0;
      sent_q     <= '0;
      wait_q     <= '0;
      ck_live_q  <= '0;
      ck_fresh_q <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_q[tag]  <= '0;
        size_q[tag] <= '0;
        gone_q[tag] <= '0;
      end
    end else begin
      front_q <= front_next;
      back_q  <= back_next;

      for (int tag = 0; tag < TAGS; tag++) gone_q[tag] <= gone_q[tag] + take[tag];

      if (count != 0 && done[front_slot] && !release_now && !flush_be) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end

      if (flush_all) begin
        open_q <= 1'b0;
        if (!flush_be && ck_in_q[fc]) size_q[flush_slot] <= ck_pos_q[fc];
      end else begin
        if (leave && open_q) begin
          size_q[open_slot] <= size_q[open_slot] + cnt_t'(old_cnt);
          if (old_end) ended_q[open_slot] <= 1'b1;
        end
        if (cut) begin
          ended_q[open_slot] <= 1'b1;
          open_q <= 1'b0;
        end else if (leave && guard) begin
          tag_q[slot_of(back_q)] <= tag_next;
          size_q[slot_of(back_q)] <= cnt_t'(new_cnt);
          gone_q[slot_of(back_q)] <= '0;
          ended_q[slot_of(back_q)] <= new_end;
          disp_q[slot_of(back_q)] <= 1'b0;
          sent_q[slot_of(back_q)] <= 1'b0;
          open_q <= !new_end;
        end else if (leave && old_end) begin
          open_q <= 1'b0;
        end
        if (dis_fire) begin
          for (int slot = 0; slot < TAGS; slot++) begin
            if (dis_slot[slot]) disp_q[slot] <= 1'b1;
          end
        end
        if (stat_fire) sent_q[stat_slot] <= 1'b1;
      end

      // Checkpoints
      ck_fresh_q <= '0;
      for (int ck = 0; ck < CKPTS; ck++) begin
        if (flush_be) begin
          ck_live_q[ck] <= 1'b0;
        end else if (flush_ckpt_valid && (ck == fc ||
            ck_seq_q[ck] - front_q > flush_keep ||
            (ck_seq_q[ck] == flush_back && ck_in_q[fc] && (!ck_in_q[ck] || ck_pos_q[ck] > ck_pos_q[fc])))) begin
          ck_live_q[ck] <= 1'b0;
        end else if (ck_take && ck_idx == ck) begin
          ck_live_q[ck]  <= 1'b1;
          ck_fresh_q[ck] <= 1'b1;
          ck_in_q[ck]    <= ck_in;
          ck_pos_q[ck]   <= ck_pos;
          ck_seq_q[ck]   <= (ck_kind == CK_GUARD) ? back_q + seq_t'(1) : back_q;
        end else if (ck_drop[ck]) begin
          ck_live_q[ck] <= 1'b0;
        end else if (ck_in_q[ck] ? (ck_seq_q[ck] - front_next == 0 ||
                                   ck_seq_q[ck] - front_next > back_next - front_next)
                                : (ck_seq_q[ck] - front_next > back_next - front_next)) begin
          ck_live_q[ck] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Pool state seen in the design
  // ===========================================================================

  logic [ TAG_W:0] rtl_head;
  logic [ TAG_W:0] rtl_tail;
  logic [ TAG_W:0] rtl_held;
  logic [TAGS-1:0] rtl_own;
  logic [TAGS-1:0] model_own;

  assign rtl_head = u_dut.lv_head_q;
  assign rtl_tail = u_dut.lv_tail_q;
  assign rtl_held = rtl_tail - rtl_head;

  always_comb begin
    logic [TAG_W-1:0] offset;
    for (int tag = 0; tag < TAGS; tag++) begin
      offset = TAG_W'(tag) - rtl_head[TAG_W-1:0];
      rtl_own[tag] = {1'b0, offset} < rtl_held;
    end
    model_own = '0;
    for (int slot = 0; slot < TAGS; slot++) begin
      if (held(front_q, back_q, slot)) model_own[tag_q[slot]] = 1'b1;
    end
  end

  logic alloc_fire;
  logic front_live;

  assign alloc_fire = leave && guard;
  assign front_live = count != 0;

`ifdef FORMAL

  // ===========================================================================
  // Interface rules
  // ===========================================================================

  always_comb begin
    if (live) begin
      assume (group_ok);
      assume (ret_ok);
      assume (!flush_ckpt_valid || flush_be || flush_ok);
      assume (!flush_ckpt_valid || flush_ckpt < CKPTS);
      assume (!dis_fire || dis_ok);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      a_tag_alloc : assert (!alloc_fire || !model_own[tag_next]);
      a_tag_owned : assert (rtl_held <= TAGS && rtl_own == model_own);
      a_tag_release :
      assert (!release_now || (front_live && tag_q[front_slot] == rtl_head[TAG_W-1:0] &&
          done[front_slot]));
      a_tag_prompt :
      assert (!(front_live && done[front_slot] && !release_now) || wait_q < WAIT_MAX);
      a_tag_status : assert (!stat_fire || stat_first);
      a_tag_model : assert (count <= TAGS && (!open_q || (count != 0 && !ended_q[open_slot])));
    end
  end

  // ===========================================================================
  // Helper invariants for the induction
  // ===========================================================================

  // Each held position of the pool against its accounting record
  logic [TAG_W:0] rtl_stat;
  logic [TAG_W:0] sent_cnt;
  logic [9:0] gone_sum;

  assign rtl_stat = u_dut.lv_stat_q - rtl_head;

  always_comb begin
    gone_sum = '0;
    for (int offset = 0; offset < TAGS; offset++) begin
      if (seq_t'(offset) < count) gone_sum = gone_sum + 10'(gone_q[front_slot+TAG_W'(offset)]);
    end
  end

  for (genvar offset = 0; offset < TAGS; offset++) begin : g_help
    wire [TAG_W-1:0] slot = front_slot + TAG_W'(offset);
    wire [TAG_W-1:0] tag = rtl_head[TAG_W-1:0] + TAG_W'(offset);
    wire held_here = seq_t'(offset) < count;
    wire youngest = seq_t'(offset) == count - seq_t'(1);
    wire pend0 = u_dut.lv_end_valid_q[0] && u_dut.lv_end_tag_q[0+:TAG_W] == tag;
    wire pend1 = u_dut.lv_end_valid_q[1] && u_dut.lv_end_tag_q[TAG_W+:TAG_W] == tag;
    wire rtl_ended = u_dut.lv_tag_ended[tag];
    wire [CNT_W-1:0] pend_size = pend1 ? u_dut.lv_end_size_q[CNT_W+:CNT_W] : u_dut.lv_end_size_q[0+:CNT_W];
    wire older_done;

    if (offset == 0) begin : g_first
      assign older_done = 1'b1;
    end else begin : g_next
      assign older_done = g_help[offset-1].older_done && done[g_help[offset-1].slot];
    end

    always_comb begin
      if (live && held_here) begin
        h_tag_slot : assert (tag_q[slot] == tag);
        h_tag_end :
        assert ((rtl_ended || pend0 || pend1) == ended_q[slot] && !(pend0 && pend1) &&
            !(rtl_ended && (pend0 || pend1)));
        h_tag_size :
        assert ((!rtl_ended || u_dut.lv_tag_size[tag] == size_q[slot]) &&
            (!(pend0 || pend1) || pend_size == size_q[slot]));
        h_tag_open : assert (ended_q[slot] || (open_q && youngest));
        h_tag_sent :
        assert (sent_q[slot] == ({1'b0, TAG_W'(offset)} < rtl_stat) &&
            (!sent_q[slot] || (rtl_ended && disp_q[slot])));
        h_tag_disp : assert (disp_q[slot] == u_dut.lv_tag_disp[tag]);
        h_tag_gone :
        assert (gone_q[slot] <= size_q[slot] && size_q[slot] != 0 &&
            size_q[slot] <= LV_RGN_UOP_MAX && (gone_q[slot] == 0 || (sent_q[slot] && older_done)));
      end
    end
  end

  // Offset of a tag from the pool head
  function automatic seq_t tag_offset(input logic [TAG_W-1:0] tag);
    logic [TAG_W-1:0] offset;
    offset = tag - rtl_head[TAG_W-1:0];
    return seq_t'(offset);
  endfunction

  // A pending end event belongs to a region that a flush of a settled
  // checkpoint either removes or may not reach
  function automatic logic pend_ok(input int ck, input int event_slot);
    seq_t keep;
    seq_t at;
    keep = ck_seq_q[ck] - front_q;
    at   = tag_offset(u_dut.lv_end_tag_q[event_slot*TAG_W+:TAG_W]);
    return !u_dut.lv_end_valid_q[event_slot] || keep <= at || (ck_in_q[ck] && keep == at + seq_t'(1));
  endfunction

  for (genvar ck = 0; ck < CKPTS; ck++) begin : g_help_ck
    wire [TAG_W:0] rtl_keep = u_dut.lv_ck_tail_q[ck] - rtl_head;
    wire seq_t keep = ck_seq_q[ck] - front_q;

    always_comb begin
      if (live && ck_live_q[ck]) begin
        h_tag_ck :
        assert (rtl_keep == keep[TAG_W:0] && keep <= count &&
            u_dut.lv_ck_in_q[ck] == ck_in_q[ck] &&
            (!ck_in_q[ck] || (u_dut.lv_ck_pos_q[ck] == ck_pos_q[ck] && keep != 0 &&
            ck_pos_q[ck] != 0 && ck_pos_q[ck] <= size_q[slot_of(
            ck_seq_q[ck]-seq_t'(1)
        )])));
        h_tag_ck_open : assert (!open_q || keep < count || (ck_in_q[ck] && keep == count));
        h_tag_pend : assert (ck_fresh_q[ck] || (pend_ok(ck, 0) && pend_ok(ck, 1)));
      end
    end
  end

  always_comb begin
    if (live) begin
      h_tag_count : assert (rtl_held == count[TAG_W:0] && rtl_stat <= rtl_held);
      h_tag_retired : assert (u_dut.lv_retired_q + 10'(u_dut.lv_ret_cnt_q) == gone_sum);
      h_tag_events :
      assert ((!u_dut.lv_end_valid_q[0] || tag_offset(
          u_dut.lv_end_tag_q[0+:TAG_W]
      ) < count) && (!u_dut.lv_end_valid_q[1] || tag_offset(
          u_dut.lv_end_tag_q[TAG_W+:TAG_W]
      ) < count));
      h_tag_wait :
      assert (wait_q <= 1 && (wait_q == 0 ||
          (u_dut.lv_tag_ended[rtl_head[TAG_W-1:0]] && u_dut.lv_retired_q >= 10'(size_q[front_slot]))));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_tag_full : cover (tag_full && release_now);
      c_tag_trunc : cover (flush_ckpt_valid && !flush_be && ck_in_q[fc] && count > 1);
      c_tag_reuse : cover (alloc_fire && count == TAGS - 1 && rtl_head[TAG_W]);
      c_tag_two : cover (release_now && done[slot_of(front_q+seq_t'(1))] && count > 1);
    end
  end

`else

  // Concurrent form of the same rules and properties for the simulator
  lv_tag_chk #(
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_tag_chk (
      .clk             (clk),
      .live            (live),
      .group_ok        (group_ok),
      .ret_ok          (ret_ok),
      .flush_ckpt_valid(flush_ckpt_valid),
      .flush_be        (flush_be),
      .flush_ok        (flush_ok),
      .dis_fire        (dis_fire),
      .dis_ok          (dis_ok),
      .alloc_fire      (alloc_fire),
      .tag_next        (tag_next),
      .model_own       (model_own),
      .rtl_own         (rtl_own),
      .rtl_held        (rtl_held),
      .release_now     (release_now),
      .front_live      (front_live),
      .front_tag_match (tag_q[front_slot] == rtl_head[TAG_W-1:0]),
      .front_done      (done[front_slot]),
      .wait_cnt        (wait_q),
      .stat_fire       (stat_fire),
      .stat_first      (stat_first),
      .tag_full        (tag_full)
  );

`endif

endmodule
