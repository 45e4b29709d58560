// =============================================================================
// lv_thr_chk.sv : throttle state and verdict checks
// =============================================================================

`default_nettype none

module lv_thr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 95:0] lv_thr_state_q,
    input logic         lv_thr_phase_q,
    input logic [ 31:0] lv_thr_allow
);

  localparam NEUTRAL = 3'd0;
  localparam GOOD = 3'd2;
  localparam BAD = 3'd4;

  genvar e;
  generate
    for (e = 0; e < 32; e = e + 1) begin : g_entry
      wire [2:0] state = lv_thr_state_q[e*3+:3];
      reg  [2:0] state_prev;

      always @(posedge clk) state_prev <= state;

      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) state <= BAD)
      else $error("throttle entry %0d in state %0d", e, state);

      // No step from NEUTRAL reaches a final state. The previous state is held
      // in a register, because Verilator misjudges this check written with |=>
      a_no_final_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(state_prev == NEUTRAL && (state == GOOD || state == BAD)))
      else $error("throttle entry %0d moved from NEUTRAL to a final state", e);

      // Off epochs allow GOOD entries only, on epochs every entry but BAD
      a_allow :
      assert property (@(posedge clk) disable iff (!rst_n)
          lv_thr_allow[e] == (lv_thr_phase_q ? state != BAD : state == GOOD))
      else $error("throttle entry %0d allow %0d in phase %0d, state %0d", e, lv_thr_allow[e], lv_thr_phase_q, state);
    end
  endgenerate

endmodule

bind lv_thr lv_thr_chk u_lv_thr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_thr_state_q (lv_thr_state_q),
    .lv_thr_phase_q (lv_thr_phase_q),
    .lv_thr_allow   (lv_thr_allow)
);

`default_nettype wire
