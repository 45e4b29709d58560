// =============================================================================
// lv_loop_chk.sv : loop predictor entry uniqueness and checkpoint layout
// =============================================================================

`default_nettype none

module lv_loop_chk #(
    parameter int N         = 32,
    parameter int TAG_W     = 14,
    parameter int ENT_W     = 5,
    parameter int CKPT_W    = 28,
    parameter int CK_ENT_LO = 23
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] lv_valid,
    input logic [N*TAG_W-1:0] lv_tag,
    input logic [      N-1:0] lv_slot,
    input logic               lv_alloc
);

  // The checkpoint field ends with the entry number, so a field that grows
  // without its width would drop the top bits of the entry
  initial begin
    if (CK_ENT_LO + ENT_W != CKPT_W) begin
      $fatal(1, "loop checkpoint: fields end at bit %0d, width %0d", CK_ENT_LO + ENT_W, CKPT_W);
    end
    if ((1 << ENT_W) < N) begin
      $fatal(1, "loop checkpoint: %0d entry bits for %0d entries", ENT_W, N);
    end
  end

  // Two valid entries with one tag and slot, whose lookup bits the predictor ORs
  function automatic logic twin(input logic [N-1:0] valid, input logic [N*TAG_W-1:0] tag,
                                input logic [N-1:0] slot);
    twin = 1'b0;
    for (int first = 0; first < N; first++) begin
      for (int second = first + 1; second < N; second++) begin
        if (valid[first] && valid[second] && (slot[first] == slot[second]) &&
            (tag[first*TAG_W+:TAG_W] == tag[second*TAG_W+:TAG_W])) begin
          twin = 1'b1;
        end
      end
    end
  endfunction

  // The search runs only in a cycle in which the entries differ from those of
  // the cycle before, because a search in every cycle costs about 0.2 ms of
  // simulation time a cycle. Otherwise the result of the cycle before stands.
  logic [      N-1:0] lv_valid_q;
  logic [N*TAG_W-1:0] lv_tag_q;
  logic [      N-1:0] lv_slot_q;
  logic               lv_twin_q;
  logic               lv_twin;
  int                 lv_allocs_q;

  always_comb begin
    if ((lv_valid != lv_valid_q) || (lv_tag != lv_tag_q) || (lv_slot != lv_slot_q)) begin
      lv_twin = twin(lv_valid, lv_tag, lv_slot);
    end else begin
      lv_twin = lv_twin_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_q  <= '0;
      lv_tag_q    <= '0;
      lv_slot_q   <= '0;
      lv_twin_q   <= 1'b0;
      lv_allocs_q <= 0;
    end else begin
      lv_valid_q <= lv_valid;
      lv_tag_q   <= lv_tag;
      lv_slot_q  <= lv_slot;
      lv_twin_q  <= lv_twin;
      if (lv_alloc) lv_allocs_q <= lv_allocs_q + 1;
    end
  end

  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !lv_twin)
  else $error("loop predictor: two valid entries with one tag and slot");

  final $display("lv_loop_chk: %0d allocations", lv_allocs_q);

endmodule

bind lv_bpd_loop lv_loop_chk #(
    .N        (N),
    .TAG_W    (TAG_W),
    .ENT_W    (ENT_W),
    .CKPT_W   (LV_LOOP_CKPT_W),
    .CK_ENT_LO(CK_ENT_LO)
) u_lv_loop_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .lv_valid (lv_loop_valid_q),
    .lv_tag   (lv_loop_tag_q),
    .lv_slot  (lv_loop_slot_q),
    .lv_alloc (lv_alloc)
);

`default_nettype wire
