// =============================================================================
// lv_ren_freelist.v : circular free list of one register class
// =============================================================================

module lv_ren_freelist #(
    parameter ENTRIES = 192,
    parameter FIRST   = 32,
    parameter IDX_W   = 8
) (
    clk,
    rst_n,
    lv_pop_preg_r2,
    lv_free_cnt_r2,
    lv_head_plus_r2,
    lv_pop_valid_r2,
    lv_pop_cnt_r2,
    lv_push_valid,
    lv_push_preg,
    lv_restore_be,
    lv_restore_ckpt,
    lv_restore_head
);

  `include "lv_params.vh"

  localparam N = LV_DISP_N;
  localparam PTR_W = IDX_W + 1;
  localparam CNT_W = $clog2(LV_DISP_N + 1);
  localparam STEP_N = 1 << CNT_W;

  input wire clk;
  input wire rst_n;

  // Pop in r2
  output wire [N*LV_PREG_W-1:0] lv_pop_preg_r2;
  output wire [IDX_W:0] lv_free_cnt_r2;
  output wire [STEP_N*PTR_W-1:0] lv_head_plus_r2;
  input wire lv_pop_valid_r2;
  input wire [CNT_W-1:0] lv_pop_cnt_r2;

  // Push from retirement, one slot for each retiring micro-op
  input wire [N-1:0] lv_push_valid;
  input wire [N*LV_PREG_W-1:0] lv_push_preg;

  // Restore
  input wire lv_restore_be;
  input wire lv_restore_ckpt;
  input wire [IDX_W:0] lv_restore_head;

  // Pointer arithmetic, a pointer is a wrap bit over an index below ENTRIES
  function [IDX_W:0] ptr_add;
    input [IDX_W:0] ptr;
    input [CNT_W-1:0] step;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, ptr[IDX_W-1:0]} + {{(IDX_W + 1 - CNT_W) {1'b0}}, step};
      if (sum >= ENTRIES[IDX_W:0]) begin
        ptr_add = {!ptr[IDX_W], sum[IDX_W-1:0] - ENTRIES[IDX_W-1:0]};
      end else begin
        ptr_add = {ptr[IDX_W], sum[IDX_W-1:0]};
      end
    end
  endfunction

  function [IDX_W:0] ptr_diff;
    input [IDX_W:0] later;
    input [IDX_W:0] earlier;
    begin
      if (later[IDX_W] == earlier[IDX_W]) begin
        ptr_diff = {1'b0, later[IDX_W-1:0]} - {1'b0, earlier[IDX_W-1:0]};
      end else begin
        ptr_diff = ENTRIES[IDX_W:0] - {1'b0, earlier[IDX_W-1:0]} + {1'b0, later[IDX_W-1:0]};
      end
    end
  endfunction

  reg     [LV_PREG_W-1:0] lv_list_q    [0:ENTRIES-1];
  reg     [      IDX_W:0] lv_head_q;
  reg     [      IDX_W:0] lv_tail_q;
  reg     [      IDX_W:0] lv_tail_next;
  reg     [      IDX_W:0] lv_head_next;
  wire    [      IDX_W:0] lv_head_plus [ 0:STEP_N-1];
  wire    [      IDX_W:0] lv_tail_plus [ 0:STEP_N-1];
  reg     [LV_PREG_W-1:0] lv_pop_r2    [      0:N-1];
  reg     [      IDX_W:0] lv_push_addr [      0:N-1];
  reg     [    CNT_W-1:0] lv_push_cnt;

  integer                 entry;
  integer                 slot;

  // Successive head and tail positions
  genvar step;
  generate
    for (step = 0; step < STEP_N; step = step + 1) begin : g_plus
      assign lv_head_plus[step] = ptr_add(lv_head_q, step[CNT_W-1:0]);
      assign lv_tail_plus[step] = ptr_add(lv_tail_q, step[CNT_W-1:0]);
      assign lv_head_plus_r2[step*PTR_W+:PTR_W] = lv_head_plus[step];
    end
    for (step = 0; step < N; step = step + 1) begin : g_pop
      assign lv_pop_preg_r2[step*LV_PREG_W+:LV_PREG_W] = lv_pop_r2[step];
    end
  endgenerate

  // Entries at the head, read through a full compare because ENTRIES is not a power of two
  always @* begin
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_pop_r2[slot] = {LV_PREG_W{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (lv_head_plus[slot][IDX_W-1:0] == entry[IDX_W-1:0]) begin
          lv_pop_r2[slot] = lv_list_q[entry];
        end
      end
    end
  end

  // The free count is kept in a register of its own, loaded from the next
  // pointers. It equals the count of the registered pointers, and it keeps
  // the subtract off the r2 stall, which rename reports to the FTQ.
  reg [IDX_W:0] lv_free_q;

  assign lv_free_cnt_r2 = lv_free_q;

  // Retiring slots are packed onto consecutive tail positions
  always @* begin
    lv_push_cnt = {CNT_W{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_push_addr[slot] = lv_tail_plus[lv_push_cnt];
      if (lv_push_valid[slot]) begin
        lv_push_cnt = lv_push_cnt + 1'b1;
      end
    end
    lv_tail_next = lv_tail_plus[lv_push_cnt];
  end

  // The committed head is the tail with the wrap bit inverted, because every
  // retirement pushes one register for the one it commits. It is not stored.
  always @* begin
    lv_head_next = lv_head_q;
    if (lv_restore_be) begin
      lv_head_next = {!lv_tail_q[IDX_W], lv_tail_q[IDX_W-1:0]};
    end else if (lv_restore_ckpt) begin
      lv_head_next = lv_restore_head;
    end else if (lv_pop_valid_r2) begin
      lv_head_next = lv_head_plus[lv_pop_cnt_r2];
    end
  end

  // Pointers, the list starts full
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_q <= {1'b0, {IDX_W{1'b0}}};
      lv_tail_q <= {1'b1, {IDX_W{1'b0}}};
      lv_free_q <= ENTRIES[IDX_W:0];
    end else begin
      lv_head_q <= lv_head_next;
      lv_tail_q <= lv_tail_next;
      lv_free_q <= ptr_diff(lv_tail_next, lv_head_next);
    end
  end

  // Entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        lv_list_q[entry] <= FIRST[LV_PREG_W-1:0] + entry[LV_PREG_W-1:0];
      end
    end else begin
      for (slot = 0; slot < N; slot = slot + 1) begin
        if (lv_push_valid[slot]) begin
          lv_list_q[lv_push_addr[slot][IDX_W-1:0]] <= lv_push_preg[slot*LV_PREG_W+:LV_PREG_W];
        end
      end
    end
  end

endmodule
