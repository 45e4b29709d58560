// =============================================================================
// lv_pc_inc.vh : parallel-prefix PC incrementer
// =============================================================================

// The including module defines HI_W. After the last round all_ones[k] holds
// the AND of bits k down to 0, so no carry ripples over the PC bits.

function [HI_W-1:0] inc_hi;
  input [HI_W-1:0] x;
  reg [HI_W-1:0] all_ones;
  reg [HI_W-1:0] prev;
  integer k;
  integer span;
  begin
    all_ones = x;
    for (span = 1; span < HI_W; span = span * 2) begin
      prev = all_ones;
      for (k = span; k < HI_W; k = k + 1) begin
        all_ones[k] = prev[k] & prev[k-span];
      end
    end
    inc_hi = x ^ {all_ones[HI_W-2:0], 1'b1};
  end
endfunction
