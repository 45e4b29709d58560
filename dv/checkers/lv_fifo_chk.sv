// =============================================================================
// lv_fifo_chk.sv : occupancy and order of a one-in one-out queue
// =============================================================================

module lv_fifo_chk #(
    parameter string NAME      = "queue",
    parameter int    DEPTH     = 4,
    parameter int    WIDTH     = 8,
    parameter int    CNT_W     = 3,
    parameter int    FULL_WAIT = -1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lv_clear,
    input logic             lv_push,
    input logic [WIDTH-1:0] lv_push_data,
    input logic             lv_pop,
    input logic [WIDTH-1:0] lv_pop_data,
    input logic [CNT_W-1:0] lv_count,
    input logic             lv_full
);

  // =============================================================================
  // Reference queue
  // =============================================================================

  logic [WIDTH-1:0] lv_model_q[$];
  int               lv_held;
  logic [WIDTH-1:0] lv_front;
  int               lv_full_cycles;
  longint unsigned  lv_pushes;
  int               lv_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_model_q.delete();
      lv_held        <= 0;
      lv_front       <= '0;
      lv_full_cycles <= 0;
      lv_pushes      <= 0;
      lv_peak        <= 0;
    end else begin
      if (lv_clear) begin
        lv_model_q.delete();
      end else begin
        if (lv_pop && lv_model_q.size() > 0) void'(lv_model_q.pop_front());
        if (lv_push) begin
          lv_model_q.push_back(lv_push_data);
          lv_pushes <= lv_pushes + 1;
        end
      end
      lv_held  <= lv_model_q.size();
      lv_front <= (lv_model_q.size() > 0) ? lv_model_q[0] : '0;
      if (lv_model_q.size() > lv_peak) lv_peak <= lv_model_q.size();
      lv_full_cycles <= (lv_full && !lv_pop) ? lv_full_cycles + 1 : 0;
    end
  end

  // =============================================================================
  // Properties
  // =============================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_push && !lv_clear |-> !lv_full && lv_held < DEPTH)
  else $error("%s: push with %0d of %0d entries held", NAME, $sampled(lv_held), DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_pop && !lv_clear |-> lv_held > 0)
  else $error("%s: pop from an empty queue", NAME);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_count == CNT_W'(lv_held))
  else $error("%s: holds %0d entries, %0d pushed and not popped", NAME, $sampled(lv_count), $sampled(lv_held));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_pop && !lv_clear && lv_held > 0 |-> lv_pop_data == lv_front)
  else $error("%s: popped %h, oldest pushed %h", NAME, $sampled(lv_pop_data), $sampled(lv_front));

  if (FULL_WAIT >= 0) begin : g_wait
    a_full_drains :
    assert property (@(posedge clk) disable iff (!rst_n) lv_full_cycles <= FULL_WAIT)
    else $error("%s: full without a pop for %0d cycles", NAME, $sampled(lv_full_cycles));
  end

  final $display("lv_fifo_chk %s: %0d pushes, at most %0d held", NAME, lv_pushes, lv_peak);

endmodule
