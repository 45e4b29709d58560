// =============================================================================
// lv_ras_chk.sv : committed and restored return stack against a model
// =============================================================================

`default_nettype none

module lv_ras_chk (
    input logic clk,
    input logic rst_n,

    // Retirement
    input logic [     5:0] lv_ret_valid,
    input logic [6*64-1:0] lv_ret_pc,
    input logic [     5:0] lv_ret_rvc,
    input logic [ 6*3-1:0] lv_ret_cfi,
    input logic [     5:0] lv_ret_false_path,

    // Back-end redirect
    input logic lv_bred_valid,

    // Repair and the p2 block
    input logic lv_ras_fix_valid,
    input logic lv_ras_fix_push,
    input logic lv_live_p2,

    // Observed stacks, entry e at bit 64 e
    input logic [      4:0] lv_cmt_ptr,
    input logic [32*64-1:0] lv_cmt_stack,
    input logic [      4:0] lv_spec_ptr,
    input logic [32*64-1:0] lv_spec_stack
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [      4:0] lv_ref_ptr_q;
  logic [32*64-1:0] lv_ref_stack_q;
  longint           lv_cycle_q;

  // Back-end restore, checked in cycle 2
  bit               lv_bred_wait_q;
  bit               lv_bred_due_q;
  logic [      4:0] lv_bred_ptr_q;
  logic [32*64-1:0] lv_bred_stack_q;
  int unsigned      lv_bred_checks_q;
  int unsigned      lv_ops_q;

  // Every true-path call, return and swap retires into the model in slot
  // order. A swap pops, then pushes the address after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ref_ptr_q     <= '0;
      lv_ref_stack_q   <= '0;
      lv_cycle_q       <= 0;
      lv_bred_wait_q   <= 1'b0;
      lv_bred_due_q    <= 1'b0;
      lv_bred_checks_q <= 0;
      lv_ops_q         <= 0;
    end else begin
      logic [      4:0] ptr;
      logic [32*64-1:0] stack;
      logic [      2:0] cfi;
      int unsigned      ops;

      ptr   = lv_ref_ptr_q;
      stack = lv_ref_stack_q;
      ops   = lv_ops_q;
      for (int slot = 0; slot < LV_RET_N; slot++) begin
        cfi = lv_ret_cfi[slot*3+:3];
        if (lv_ret_valid[slot] && !lv_ret_false_path[slot]) begin
          if (cfi == LV_CFI_RET || cfi == LV_CFI_SWAP) begin
            ptr = ptr - 1'b1;
            ops++;
          end
          if (cfi == LV_CFI_CALL || cfi == LV_CFI_ICALL || cfi == LV_CFI_SWAP) begin
            ptr = ptr + 1'b1;
            stack[ptr*64+:64] = lv_ret_pc[slot*64+:64] + (lv_ret_rvc[slot] ? 64'd2 : 64'd4);
            ops++;
          end
        end
      end

      lv_cycle_q     <= lv_cycle_q + 1;
      lv_ref_ptr_q   <= ptr;
      lv_ref_stack_q <= stack;
      lv_ops_q       <= ops;
      lv_bred_wait_q <= lv_bred_valid;
      lv_bred_due_q  <= lv_bred_wait_q && !lv_bred_valid;
      if (lv_bred_due_q) lv_bred_checks_q <= lv_bred_checks_q + 1;
      if (lv_bred_valid) begin
        lv_bred_ptr_q   <= ptr;
        lv_bred_stack_q <= stack;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The design applies a retirement a cycle after the port, so its committed
  // stack is observed with the registered retirements applied
  a_cmt_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) lv_cmt_ptr == lv_ref_ptr_q)
  else
    $error("cycle %0d: committed return-stack pointer expected %0d seen %0d",
           $sampled(lv_cycle_q), $sampled(lv_ref_ptr_q), $sampled(lv_cmt_ptr));

  a_cmt_stack :
  assert property (@(posedge clk) disable iff (!rst_n) lv_cmt_stack == lv_ref_stack_q)
  else $error("cycle %0d: committed return stack differs from the model", $sampled(lv_cycle_q));

  // A back-end redirect in cycle 0 restores the speculative stack at the end
  // of cycle 1, so it is compared in cycle 2
  a_bred_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_bred_due_q |-> lv_spec_ptr == lv_bred_ptr_q)
  else
    $error("cycle %0d: restored return-stack pointer expected %0d seen %0d",
           $sampled(lv_cycle_q), $sampled(lv_bred_ptr_q), $sampled(lv_spec_ptr));

  a_bred_stack :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_bred_due_q |-> lv_spec_stack == lv_bred_stack_q)
  else $error("cycle %0d: restored return stack differs from the model", $sampled(lv_cycle_q));

  // A repair push writes its entry one cycle after the repair, so no block
  // may be in p2 and read the stack in that cycle
  a_fix_push_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_ras_fix_valid && lv_ras_fix_push |=> !lv_live_p2)
  else
    $error("cycle %0d: a block is in p2 in the cycle after a return-stack repair push",
           $sampled(lv_cycle_q));

  final begin
    $display("lv_ras_chk: %0d committed operations and %0d restores checked", lv_ops_q,
             lv_bred_checks_q);
  end

endmodule

bind lv_fe_top lv_ras_chk u_lv_ras_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_ret_valid     (lv_ret_valid),
    .lv_ret_pc        (lv_ret_pc),
    .lv_ret_rvc       (lv_ret_rvc),
    .lv_ret_cfi       (lv_ret_cfi),
    .lv_ret_false_path(lv_ret_false_path),
    .lv_bred_valid    (lv_bred_valid),
    .lv_ras_fix_valid (lv_ras_fix_valid),
    .lv_ras_fix_push  (lv_ras_fix_push),
    .lv_live_p2       (u_ftq.u_core.u_front.u_pred.lv_live_p2),
    .lv_cmt_ptr       (u_btb.u_ras.lv_cmt_ptr_next),
    .lv_cmt_stack({
        u_btb.u_ras.lv_cmt_next[31],
        u_btb.u_ras.lv_cmt_next[30],
        u_btb.u_ras.lv_cmt_next[29],
        u_btb.u_ras.lv_cmt_next[28],
        u_btb.u_ras.lv_cmt_next[27],
        u_btb.u_ras.lv_cmt_next[26],
        u_btb.u_ras.lv_cmt_next[25],
        u_btb.u_ras.lv_cmt_next[24],
        u_btb.u_ras.lv_cmt_next[23],
        u_btb.u_ras.lv_cmt_next[22],
        u_btb.u_ras.lv_cmt_next[21],
        u_btb.u_ras.lv_cmt_next[20],
        u_btb.u_ras.lv_cmt_next[19],
        u_btb.u_ras.lv_cmt_next[18],
        u_btb.u_ras.lv_cmt_next[17],
        u_btb.u_ras.lv_cmt_next[16],
        u_btb.u_ras.lv_cmt_next[15],
        u_btb.u_ras.lv_cmt_next[14],
        u_btb.u_ras.lv_cmt_next[13],
        u_btb.u_ras.lv_cmt_next[12],
        u_btb.u_ras.lv_cmt_next[11],
        u_btb.u_ras.lv_cmt_next[10],
        u_btb.u_ras.lv_cmt_next[9],
        u_btb.u_ras.lv_cmt_next[8],
        u_btb.u_ras.lv_cmt_next[7],
        u_btb.u_ras.lv_cmt_next[6],
        u_btb.u_ras.lv_cmt_next[5],
        u_btb.u_ras.lv_cmt_next[4],
        u_btb.u_ras.lv_cmt_next[3],
        u_btb.u_ras.lv_cmt_next[2],
        u_btb.u_ras.lv_cmt_next[1],
        u_btb.u_ras.lv_cmt_next[0]
    }),
    .lv_spec_ptr      (u_btb.u_ras.lv_spec_ptr_q),
    .lv_spec_stack({
        u_btb.u_ras.lv_spec_q[31],
        u_btb.u_ras.lv_spec_q[30],
        u_btb.u_ras.lv_spec_q[29],
        u_btb.u_ras.lv_spec_q[28],
        u_btb.u_ras.lv_spec_q[27],
        u_btb.u_ras.lv_spec_q[26],
        u_btb.u_ras.lv_spec_q[25],
        u_btb.u_ras.lv_spec_q[24],
        u_btb.u_ras.lv_spec_q[23],
        u_btb.u_ras.lv_spec_q[22],
        u_btb.u_ras.lv_spec_q[21],
        u_btb.u_ras.lv_spec_q[20],
        u_btb.u_ras.lv_spec_q[19],
        u_btb.u_ras.lv_spec_q[18],
        u_btb.u_ras.lv_spec_q[17],
        u_btb.u_ras.lv_spec_q[16],
        u_btb.u_ras.lv_spec_q[15],
        u_btb.u_ras.lv_spec_q[14],
        u_btb.u_ras.lv_spec_q[13],
        u_btb.u_ras.lv_spec_q[12],
        u_btb.u_ras.lv_spec_q[11],
        u_btb.u_ras.lv_spec_q[10],
        u_btb.u_ras.lv_spec_q[9],
        u_btb.u_ras.lv_spec_q[8],
        u_btb.u_ras.lv_spec_q[7],
        u_btb.u_ras.lv_spec_q[6],
        u_btb.u_ras.lv_spec_q[5],
        u_btb.u_ras.lv_spec_q[4],
        u_btb.u_ras.lv_spec_q[3],
        u_btb.u_ras.lv_spec_q[2],
        u_btb.u_ras.lv_spec_q[1],
        u_btb.u_ras.lv_spec_q[0]
    })
);

`default_nettype wire
