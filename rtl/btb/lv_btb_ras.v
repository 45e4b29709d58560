// =============================================================================
// lv_btb_ras.v : speculative and committed return stacks
// =============================================================================

module lv_btb_ras (
    clk,
    rst_n,
    lv_ras_top_p2,
    lv_ras_push_p2,
    lv_ras_pop_p2,
    lv_ras_addr_p2,
    lv_ras_ckpt_p2,
    lv_ras_fix_valid,
    lv_ras_fix_ckpt,
    lv_ras_fix_push,
    lv_ras_fix_pop,
    lv_ras_fix_addr,
    lv_ras_cmt_restore,
    lv_ras_cmt_valid,
    lv_ras_cmt_push,
    lv_ras_cmt_pop,
    lv_ras_cmt_addr
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Checkpoint fields: pointer above top entry
  localparam CKPT_TOP_LO = 0;
  localparam CKPT_PTR_LO = LV_VA_W;

  input wire clk;
  input wire rst_n;

  output wire [LV_VA_W-1:0] lv_ras_top_p2;
  input wire lv_ras_push_p2;
  input wire lv_ras_pop_p2;
  input wire [LV_VA_W-1:0] lv_ras_addr_p2;
  output wire [LV_RAS_CKPT_W-1:0] lv_ras_ckpt_p2;

  input wire lv_ras_fix_valid;
  input wire [LV_RAS_CKPT_W-1:0] lv_ras_fix_ckpt;
  input wire lv_ras_fix_push;
  input wire lv_ras_fix_pop;
  input wire [LV_VA_W-1:0] lv_ras_fix_addr;

  input wire lv_ras_cmt_restore;
  input wire [LV_RET_N-1:0] lv_ras_cmt_valid;
  input wire [LV_RET_N-1:0] lv_ras_cmt_push;
  input wire [LV_RET_N-1:0] lv_ras_cmt_pop;
  input wire [LV_RET_N*LV_VA_W-1:0] lv_ras_cmt_addr;

  // ===========================================================================
  // Retirement register
  // ===========================================================================

  // Retirements reach the committed stack a cycle after the port, and a
  // committed restore follows its redirect by the same cycle, so the restore
  // still sees every retirement up to and including the redirect cycle.
  reg lv_restore_q;
  reg [LV_RET_N-1:0] lv_ret_valid_q;
  reg [LV_RET_N-1:0] lv_ret_push_q;
  reg [LV_RET_N-1:0] lv_ret_pop_q;
  reg [LV_RET_N*LV_VA_W-1:0] lv_ret_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_restore_q   <= 1'b0;
      lv_ret_valid_q <= {LV_RET_N{1'b0}};
    end else begin
      lv_restore_q   <= lv_ras_cmt_restore;
      lv_ret_valid_q <= lv_ras_cmt_valid;
    end
  end

  // Operation and address, not reset
  always @(posedge clk) begin
    lv_ret_push_q <= lv_ras_cmt_push;
    lv_ret_pop_q  <= lv_ras_cmt_pop;
    lv_ret_addr_q <= lv_ras_cmt_addr;
  end

  // ===========================================================================
  // Committed stack
  // ===========================================================================

  reg [LV_RAS_PTR_W-1:0] lv_cmt_ptr_q;
  reg [LV_VA_W-1:0] lv_cmt_q[0:LV_RAS_N-1];
  reg [LV_RAS_PTR_W-1:0] lv_cmt_ptr_next;
  reg [LV_VA_W-1:0] lv_cmt_next[0:LV_RAS_N-1];
  reg [LV_RAS_PTR_W-1:0] lv_cmt_step_ptr;
  integer i;
  integer e;

  // Retirement operations apply in slot order, so a later push to the same
  // entry overwrites an earlier one. A swap pops, then pushes.
  always @(*) begin
    for (e = 0; e < LV_RAS_N; e = e + 1) begin
      lv_cmt_next[e] = lv_cmt_q[e];
    end

    lv_cmt_step_ptr = lv_cmt_ptr_q;
    for (i = 0; i < LV_RET_N; i = i + 1) begin
      if (lv_ret_valid_q[i] && lv_ret_pop_q[i]) begin
        lv_cmt_step_ptr = lv_cmt_step_ptr - 1'b1;
      end
      if (lv_ret_valid_q[i] && lv_ret_push_q[i]) begin
        lv_cmt_step_ptr = lv_cmt_step_ptr + 1'b1;
        lv_cmt_next[lv_cmt_step_ptr] = lv_ret_addr_q[i*LV_VA_W+:LV_VA_W];
      end
    end
    lv_cmt_ptr_next = lv_cmt_step_ptr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cmt_ptr_q <= {LV_RAS_PTR_W{1'b0}};
      for (e = 0; e < LV_RAS_N; e = e + 1) begin
        lv_cmt_q[e] <= {LV_VA_W{1'b0}};
      end
    end else begin
      lv_cmt_ptr_q <= lv_cmt_ptr_next;
      for (e = 0; e < LV_RAS_N; e = e + 1) begin
        lv_cmt_q[e] <= lv_cmt_next[e];
      end
    end
  end

  // ===========================================================================
  // Speculative stack
  // ===========================================================================

  reg [LV_RAS_PTR_W-1:0] lv_spec_ptr_q;
  reg [LV_VA_W-1:0] lv_spec_q[0:LV_RAS_N-1];
  reg lv_pend_push_q;
  reg [LV_RAS_PTR_W-1:0] lv_pend_ptr_q;
  reg [LV_VA_W-1:0] lv_fix_next[0:LV_RAS_N-1];
  reg [LV_VA_W-1:0] lv_p2_next[0:LV_RAS_N-1];
  wire [LV_RAS_PTR_W-1:0] lv_fix_ptr;
  wire [LV_RAS_PTR_W-1:0] lv_fix_ptr_next;
  wire [LV_RAS_PTR_W-1:0] lv_fix_wr_ptr;
  wire [LV_RAS_PTR_W-1:0] lv_p2_ptr_next;
  wire [LV_RAS_PTR_W-1:0] lv_p2_wr_ptr;

  // Pointer after one operation. A swap (pop, then push) overwrites the top
  // in place and keeps the pointer. The checkpoint holds the old top, so a
  // repair puts it back.
  function [LV_RAS_PTR_W-1:0] op_ptr;
    input [LV_RAS_PTR_W-1:0] base;
    input push;
    input pop;
    begin
      if (push && pop) begin
        op_ptr = base;
      end else if (push) begin
        op_ptr = base + 1'b1;
      end else if (pop) begin
        op_ptr = base - 1'b1;
      end else begin
        op_ptr = base;
      end
    end
  endfunction

  assign lv_ras_top_p2 = lv_spec_q[lv_spec_ptr_q];
  assign lv_ras_ckpt_p2 = {lv_spec_ptr_q, lv_ras_top_p2};

  // A repair restores the checkpoint, then applies its own operation in
  // place of the p2 one. Its push writes the entry in the next cycle, when
  // the FTQ presents the address. No block is in p2 in that cycle, so the
  // stack is not read before the write.
  assign lv_fix_ptr = lv_ras_fix_ckpt[CKPT_PTR_LO+:LV_RAS_PTR_W];
  assign lv_fix_ptr_next = op_ptr(lv_fix_ptr, lv_ras_fix_push, lv_ras_fix_pop);
  assign lv_fix_wr_ptr = lv_ras_fix_pop ? lv_fix_ptr : lv_fix_ptr + 1'b1;
  assign lv_p2_ptr_next = op_ptr(lv_spec_ptr_q, lv_ras_push_p2, lv_ras_pop_p2);
  assign lv_p2_wr_ptr = lv_ras_pop_p2 ? lv_spec_ptr_q : lv_spec_ptr_q + 1'b1;

  // Both next states are built for every entry and the repair picks one last,
  // because the repair valid waits on the back-end redirect port.
  always @(*) begin
    for (e = 0; e < LV_RAS_N; e = e + 1) begin
      if (lv_fix_ptr == e[LV_RAS_PTR_W-1:0]) begin
        lv_fix_next[e] = lv_ras_fix_ckpt[CKPT_TOP_LO+:LV_VA_W];
      end else if (lv_pend_push_q && (lv_pend_ptr_q == e[LV_RAS_PTR_W-1:0])) begin
        lv_fix_next[e] = lv_ras_fix_addr;
      end else begin
        lv_fix_next[e] = lv_spec_q[e];
      end

      if (lv_ras_push_p2 && (lv_p2_wr_ptr == e[LV_RAS_PTR_W-1:0])) begin
        lv_p2_next[e] = lv_ras_addr_p2;
      end else if (lv_pend_push_q && (lv_pend_ptr_q == e[LV_RAS_PTR_W-1:0])) begin
        lv_p2_next[e] = lv_ras_fix_addr;
      end else begin
        lv_p2_next[e] = lv_spec_q[e];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_spec_ptr_q <= {LV_RAS_PTR_W{1'b0}};
      for (e = 0; e < LV_RAS_N; e = e + 1) begin
        lv_spec_q[e] <= {LV_VA_W{1'b0}};
      end
    end else if (lv_restore_q) begin
      lv_spec_ptr_q <= lv_cmt_ptr_next;
      for (e = 0; e < LV_RAS_N; e = e + 1) begin
        lv_spec_q[e] <= lv_cmt_next[e];
      end
    end else begin
      lv_spec_ptr_q <= lv_ras_fix_valid ? lv_fix_ptr_next : lv_p2_ptr_next;
      for (e = 0; e < LV_RAS_N; e = e + 1) begin
        lv_spec_q[e] <= lv_ras_fix_valid ? lv_fix_next[e] : lv_p2_next[e];
      end
    end
  end

  // Push of the last repair, written in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_pend_push_q <= 1'b0;
    end else begin
      lv_pend_push_q <= lv_ras_fix_valid && lv_ras_fix_push && !lv_restore_q;
    end
  end

  always @(posedge clk) begin
    lv_pend_ptr_q <= lv_fix_wr_ptr;
  end

endmodule
