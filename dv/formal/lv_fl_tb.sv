// =============================================================================
// lv_fl_tb.sv : random legal traffic for the free-list harness
// =============================================================================

module lv_fl_tb;

  localparam ENTRIES = 6;
  localparam IDX_W = 3;
  localparam FIRST = 2;
  localparam TOTAL = FIRST + ENTRIES;
  localparam ORD_W = IDX_W + 2;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic [    7:0] track;
  logic           pop_valid;
  logic [    2:0] pop_cnt;
  logic [    5:0] push_valid;
  logic [   47:0] push_preg;
  logic           restore_be;
  logic           restore_ckpt;
  logic [IDX_W:0] restore_head;

  int             seed;
  int             cycles;
  int             pops_seen;
  int             restores_seen;
  int             flight[$];
  int             arch[$];

  always #5 clk = !clk;

  lv_fl_formal #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .FIRST  (FIRST)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .track       (track),
      .pop_valid   (pop_valid),
      .pop_cnt     (pop_cnt),
      .push_valid  (push_valid),
      .push_preg   (push_preg),
      .restore_be  (restore_be),
      .restore_ckpt(restore_ckpt),
      .restore_head(restore_head)
  );

  // ===========================================================================
  // Reference machine
  // ===========================================================================

  function automatic logic [IDX_W:0] ptr_of(input int position);
    return (position >= ENTRIES) ? {1'b1, IDX_W'(position - ENTRIES)} : {1'b0, IDX_W'(position)};
  endfunction

  task automatic start_state();
    flight.delete();
    arch.delete();
    for (int preg = 0; preg < FIRST; preg++) arch.push_back(preg);
  endtask

  task automatic idle();
    pop_valid    = 1'b0;
    pop_cnt      = 3'd0;
    push_valid   = 6'd0;
    push_preg    = 48'd0;
    restore_be   = 1'b0;
    restore_ckpt = 1'b0;
    restore_head = '0;
  endtask

  // One cycle of retirement, restore and rename, driven after the falling edge
  task automatic drive_cycle();
    int roll;
    int retire;
    int slot;
    int keep;
    int pick;
    int old_preg;
    int free_cnt;
    int commit;

    idle();
    roll = $urandom_range(0, 99);
    restore_be = (roll < 2);
    restore_ckpt = (roll >= 2 && roll < 7);

    // Retirement frees each old mapping in slot order
    retire = 0;
    if (!restore_be && flight.size() > 0) begin
      retire = $urandom_range(0, (flight.size() < 6) ? flight.size() : 6);
    end
    slot = 0;
    for (int count = 0; count < retire; count++) begin
      while ((6 - slot) > (retire - count) && $urandom_range(0, 2) == 0) slot++;
      pick = $urandom_range(0, arch.size() - 1);
      old_preg = arch[pick];
      arch.delete(pick);
      arch.push_back(flight.pop_front());
      push_valid[slot] = 1'b1;
      push_preg[slot*8+:8] = old_preg[7:0];
      slot++;
    end

    commit = (int'(u_harness.commit_q) + retire) % (2 * ENTRIES);
    if (restore_be) begin
      flight.delete();
    end else if (restore_ckpt) begin
      keep = $urandom_range(0, flight.size());
      while (flight.size() > keep) void'(flight.pop_back());
      restore_head = ptr_of((commit + keep) % (2 * ENTRIES));
    end else begin
      free_cnt = ENTRIES - int'(u_harness.flight_q);
      pop_valid = ($urandom_range(0, 3) != 0);
      pop_cnt = 3'($urandom_range(0, (free_cnt < 6) ? free_cnt : 6));
      if (pop_valid) begin
        for (int index = 0; index < pop_cnt; index++) begin
          flight.push_back(int'(u_harness.pop_preg[index*8+:8]));
        end
      end
    end
    if (restore_be || restore_ckpt) restores_seen++;
    if (pop_valid) pops_seen += pop_cnt;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    track = 8'(seed % TOTAL);
    idle();
    start_state();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Reset under traffic half-way through
      if (cycle == cycles / 2) begin
        rst_n = 1'b0;
        idle();
        start_state();
        @(negedge clk);
        rst_n = 1'b1;
      end

      drive_cycle();
    end

    @(negedge clk);
    $display("lv_fl_tb: seed %0d track %0d pops %0d restores %0d", seed, track, pops_seen,
             restores_seen);
    $display("PASS");
    $finish;
  end

endmodule

bind lv_fl_formal lv_fl_chk #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .ORD_W  (IDX_W + 2)
) u_fl_chk (
    .clk        (clk),
    .live       (live),
    .track      (track_q),
    .state      (state_q),
    .pos        (pos_q),
    .head       (head_q),
    .commit     (commit_q),
    .flight     (flight_q),
    .rtl_head   (rtl_head),
    .rtl_free   (rtl_free),
    .tail_index (5'(u_dut.lv_tail_q[IDX_W-1:0])),
    .head_index (5'(u_dut.lv_head_q[IDX_W-1:0])),
    .restored_be(restored_be_q),
    .pop_fire   (pop_fire),
    .pop_cnt    (pop_cnt),
    .pop_preg   (pop_preg),
    .list       (list_all),
    .ring_index (ring_index_all),
    .ring_track (ring_track_all)
);
