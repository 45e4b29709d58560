// =============================================================================
// lv_tag_tb.sv : random legal traffic for the guard-tag pool harness
// =============================================================================

module lv_tag_tb;

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_pred.vh"

  localparam TAGS = LV_GTAG_N;
  localparam TAG_W = LV_GTAG_W;
  localparam CKPTS = LV_CKPT_N;
  localparam N = 6;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        leave;
  logic        cut;
  logic [ 2:0] old_cnt;
  logic        old_end;
  logic        old_div;
  logic        guard;
  logic [ 2:0] new_cnt;
  logic        new_end;
  logic        new_div;
  logic        ck_take;
  logic [ 1:0] ck_kind;
  logic [ 2:0] ck_slot;
  logic [ 3:0] ck_idx;
  logic [15:0] ck_drop;
  logic        flush_be;
  logic        flush_ckpt_valid;
  logic [ 3:0] flush_ckpt;
  logic        dis_valid;
  logic        dis_ready;
  logic [ 5:0] dis_slot_valid;
  logic [11:0] dis_role;
  logic [23:0] dis_gtag;
  logic [ 5:0] ret_valid;
  logic [11:0] ret_role;
  logic        rgn_ready;

  int          seed;
  int          cycles;
  int          retire_pct;
  int          ready_pct;
  logic        jam;
  int          allocs;
  int          releases;
  int          truncs;
  int          full_cycles;
  int          statuses;
  int          be_flushes;

  always #5 clk = !clk;

  lv_tag_formal u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .leave           (leave),
      .cut             (cut),
      .old_cnt         (old_cnt),
      .old_end         (old_end),
      .old_div         (old_div),
      .guard           (guard),
      .new_cnt         (new_cnt),
      .new_end         (new_end),
      .new_div         (new_div),
      .ck_take         (ck_take),
      .ck_kind         (ck_kind),
      .ck_slot         (ck_slot),
      .ck_idx          (ck_idx),
      .ck_drop         (ck_drop),
      .flush_be        (flush_be),
      .flush_ckpt_valid(flush_ckpt_valid),
      .flush_ckpt      (flush_ckpt),
      .dis_valid       (dis_valid),
      .dis_ready       (dis_ready),
      .dis_slot_valid  (dis_slot_valid),
      .dis_role        (dis_role),
      .dis_gtag        (dis_gtag),
      .ret_valid       (ret_valid),
      .ret_role        (ret_role),
      .rgn_ready       (rgn_ready)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic idle_group();
    leave   = 1'b0;
    cut     = 1'b0;
    old_cnt = '0;
    old_end = 1'b0;
    old_div = 1'b0;
    guard   = 1'b0;
    new_cnt = '0;
    new_end = 1'b0;
    new_div = 1'b0;
    ck_take = 1'b0;
    ck_kind = '0;
    ck_slot = '0;
    ck_idx  = '0;
  endtask

  task automatic idle();
    idle_group();
    ck_drop          = '0;
    flush_be         = 1'b0;
    flush_ckpt_valid = 1'b0;
    flush_ckpt       = '0;
    dis_valid        = 1'b0;
    dis_ready        = 1'b0;
    dis_slot_valid   = '0;
    dis_role         = '0;
    dis_gtag         = '0;
    ret_valid        = '0;
    ret_role         = '0;
    rgn_ready        = 1'b0;
  endtask

  // Region micro-ops retire in random slots among plain ones
  task automatic drive_retire();
    int want;
    want = ($urandom_range(0, 99) < retire_pct) ? $urandom_range(1, N) : 0;
    for (int count = want; count >= 0; count--) begin
      ret_valid = '0;
      ret_role  = '0;
      for (int placed = 0; placed < count;) begin
        int slot;
        slot = $urandom_range(0, N - 1);
        if (!ret_valid[slot]) begin
          ret_valid[slot] = 1'b1;
          ret_role[slot*2+:2] = 2'($urandom_range(1, 3));
          placed++;
        end
      end
      for (int slot = 0; slot < N; slot++) begin
        if (!ret_valid[slot] && $urandom_range(0, 3) == 0) ret_valid[slot] = 1'b1;
      end
      #1ps;
      if (u_harness.ret_ok) break;
    end
  endtask

  // A flush names a random checkpoint that the rules allow
  task automatic drive_flush();
    int roll;
    int first;
    roll = $urandom_range(0, 999);
    if (jam) begin
      roll = roll * 10;
    end
    if (roll < 2) begin
      flush_be = 1'b1;
    end else if (roll < 60) begin
      first = $urandom_range(0, CKPTS - 1);
      for (int step = 0; step < CKPTS; step++) begin
        flush_ckpt = 4'((first + step) % CKPTS);
        flush_ckpt_valid = 1'b1;
        #1ps;
        if (u_harness.flush_ok) break;
        flush_ckpt_valid = 1'b0;
      end
    end
    #1ps;
  endtask

  task automatic drive_group();
    logic open;
    int   free_ck;
    int   size;

    open = u_harness.open_q;
    size = int'(u_harness.size_q[u_harness.open_slot]);
    if (flush_be || flush_ckpt_valid) return;

    if (open && $urandom_range(0, 99) < 2) begin
      cut = 1'b1;
      #1ps;
      if (!u_harness.group_ok) cut = 1'b0;
      return;
    end
    if ($urandom_range(0, 99) >= 60) return;

    leave = 1'b1;
    guard = ($urandom_range(0, 99) < 35) && !u_harness.tag_full;
    if (open) begin
      old_cnt = 3'($urandom_range(0, guard ? N - 1 : N));
      old_end = guard || ($urandom_range(0, 99) < 20) ||
          (size + int'(old_cnt) >= LV_RGN_UOP_MAX - N);
      old_div = 1'($urandom_range(0, 1));
    end
    if (guard) begin
      new_cnt = 3'($urandom_range(1, N - int'(old_cnt)));
      new_end = ($urandom_range(0, 99) < 25);
      new_div = 1'($urandom_range(0, 1));
    end

    // Checkpoint of the group, the guard's when there is one
    free_ck = -1;
    for (int ck = 0; ck < CKPTS; ck++) begin
      if (!u_harness.ck_live_q[ck] && (free_ck < 0 || $urandom_range(0, 1) == 0)) free_ck = ck;
    end
    if (guard && free_ck < 0) begin
      guard   = 1'b0;
      new_cnt = '0;
      new_end = 1'b0;
      old_end = old_end && (size + int'(old_cnt) >= LV_RGN_UOP_MAX - N);
    end
    if (free_ck >= 0 && (guard || $urandom_range(0, 99) < 40)) begin
      ck_take = 1'b1;
      ck_idx  = 4'(free_ck);
      if (guard) begin
        ck_kind = 2'd2;
      end else if (open && old_cnt != 0 && (!old_end || $urandom_range(0, 1) == 0)) begin
        ck_kind = 2'd1;
        ck_slot = 3'($urandom_range(1, int'(old_cnt)));
      end else if (!open || old_end) begin
        ck_kind = 2'd0;
      end else begin
        ck_take = 1'b0;
      end
    end
    #1ps;
    if (!u_harness.group_ok) idle_group();
  endtask

  // Guards of held regions are dispatched in random groups
  task automatic drive_dispatch();
    int slot;
    dis_valid = 1'b1;
    dis_ready = ($urandom_range(0, 99) < 80);
    for (int lane = 0; lane < N; lane++) begin
      dis_slot_valid[lane] = 1'($urandom_range(0, 1));
      dis_role[lane*2+:2]  = LV_ROLE_BODY;
      dis_gtag[lane*4+:4]  = 4'($urandom_range(0, TAGS - 1));
    end
    for (int lane = 0; lane < N; lane++) begin
      if ($urandom_range(0, 2) == 0) begin
        slot = $urandom_range(0, TAGS - 1);
        dis_role[lane*2+:2] = LV_ROLE_GUARD;
        dis_gtag[lane*4+:4] = 4'(u_harness.tag_q[slot]);
        dis_slot_valid[lane] = 1'b1;
        #1ps;
        if (!u_harness.dis_ok) dis_role[lane*2+:2] = LV_ROLE_BODY;
      end
    end
    #1ps;
    if (!u_harness.dis_ok) dis_valid = 1'b0;
  endtask

  task automatic drive_cycle();
    idle();
    if ($urandom_range(0, 99) < 30) ck_drop[$urandom_range(0, CKPTS-1)] = 1'b1;
    drive_retire();
    drive_flush();
    drive_group();
    drive_dispatch();
    rgn_ready = ($urandom_range(0, 99) < ready_pct);
    #1ps;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  always @(posedge clk) begin
    if (u_harness.live) begin
      if (u_harness.alloc_fire) allocs++;
      if (u_harness.release_now) releases++;
      if (flush_ckpt_valid && !flush_be && u_harness.ck_in_q[u_harness.fc]) truncs++;
      if (flush_be) be_flushes++;
      if (u_harness.tag_full) full_cycles++;
      if (u_harness.stat_fire) statuses++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    idle();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Phases of fast and slow retirement and status backpressure
      if (cycle % 2000 == 0) begin
        jam = ($urandom_range(0, 2) == 0);
        retire_pct = jam ? $urandom_range(0, 3) : $urandom_range(10, 90);
        ready_pct = $urandom_range(0, 100);
      end

      if (cycle == cycles / 2) begin
        rst_n = 1'b0;
        idle();
        @(negedge clk);
        rst_n = 1'b1;
      end

      drive_cycle();
    end

    @(negedge clk);
    $display(
        "lv_tag_tb: seed %0d allocs %0d releases %0d truncations %0d be %0d full %0d statuses %0d",
        seed, allocs, releases, truncs, be_flushes, full_cycles, statuses);
    if (allocs < 1000 || releases < 500 || truncs < 20 || full_cycles < 20 || statuses < 500) begin
      $display("FAIL: traffic too thin");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
