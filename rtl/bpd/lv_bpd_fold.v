// =============================================================================
// lv_bpd_fold.v : one folded copy of the global history
// =============================================================================

module lv_bpd_fold (
    lv_fold_base,
    lv_fold_shift,
    lv_fold_bits,
    lv_fold_old,
    lv_fix_valid,
    lv_fix_base,
    lv_fix_shift,
    lv_fix_bits,
    lv_fix_old,
    lv_fold_hist,
    lv_fold_next,
    lv_fold_direct
);

  parameter LEN = 4;
  parameter WIDTH = 10;

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_POS = LEN % WIDTH;

  // Speculative copy and its p2 shift
  input wire [WIDTH-1:0] lv_fold_base;
  input wire [LV_HIST_SHIFT_W-1:0] lv_fold_shift;
  input wire [LV_FB_SLOTS:0] lv_fold_bits;
  input wire [LV_FB_SLOTS:0] lv_fold_old;

  // Repair, checkpointed copy and its shift
  input wire lv_fix_valid;
  input wire [WIDTH-1:0] lv_fix_base;
  input wire [LV_HIST_SHIFT_W-1:0] lv_fix_shift;
  input wire [LV_FB_SLOTS:0] lv_fix_bits;
  input wire [LV_FB_SLOTS:0] lv_fix_old;

  // A short component folds only the first LEN bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_GHR_MAX_LEN-1:0] lv_fold_hist;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [WIDTH-1:0] lv_fold_next;
  output wire [WIDTH-1:0] lv_fold_direct;

  // ===========================================================================
  // Incremental update, one step for each shifted bit
  // ===========================================================================

  // Every step count is built and the shift picks one at the end, because
  // the shift and the repair select both wait on the back-end redirect port.
  function [WIDTH-1:0] fold_shift;
    input [WIDTH-1:0] base;
    input [1:0] shift;
    input [LV_FB_SLOTS:0] bits;
    input [LV_FB_SLOTS:0] old;
    integer step;
    reg [WIDTH-1:0] value;
    reg [(LV_FB_SLOTS+2)*WIDTH-1:0] steps;
    begin
      value = base;
      steps[0+:WIDTH] = base;
      for (step = 0; step <= LV_FB_SLOTS; step = step + 1) begin
        value = {value[WIDTH-2:0], value[WIDTH-1]};
        value[0] = value[0] ^ bits[step];
        value[OUT_POS] = value[OUT_POS] ^ old[step];
        steps[(step+1)*WIDTH+:WIDTH] = value;
      end
      fold_shift = steps[shift*WIDTH+:WIDTH];
    end
  endfunction

  wire [WIDTH-1:0] lv_spec_next = fold_shift(
      lv_fold_base, lv_fold_shift, lv_fold_bits, lv_fold_old
  );
  wire [WIDTH-1:0] lv_fix_next = fold_shift(lv_fix_base, lv_fix_shift, lv_fix_bits, lv_fix_old);

  always @(*) begin
    lv_fold_next = lv_fix_valid ? lv_fix_next : lv_spec_next;
  end

  // ===========================================================================
  // Full fold of the newest LEN bits
  // ===========================================================================

  localparam TERM_N = (LEN + WIDTH - 1) / WIDTH;

  genvar bit_index;
  genvar term;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_direct
      wire [TERM_N-1:0] lv_terms;
      for (term = 0; term < TERM_N; term = term + 1) begin : g_term
        if (bit_index + term * WIDTH < LEN) begin : g_use
          assign lv_terms[term] = lv_fold_hist[bit_index+term*WIDTH];
        end else begin : g_skip
          assign lv_terms[term] = 1'b0;
        end
      end
      assign lv_fold_direct[bit_index] = ^lv_terms;
    end
  endgenerate

endmodule
