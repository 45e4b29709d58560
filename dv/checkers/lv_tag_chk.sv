// =============================================================================
// lv_tag_chk.sv : guard-tag pool allocation, release and restore
// =============================================================================

`default_nettype none

module lv_tag_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lv_flush_be,
    input logic        lv_flush_ckpt_valid,
    input logic [ 3:0] lv_flush_ckpt,
    input logic        lv_leave_de,
    input logic        lv_alloc_de,
    input logic        lv_ck_take_de,
    input logic [ 3:0] lv_ck_idx_de,
    input logic        lv_tag_full,
    input logic [ 3:0] lv_tag_next,
    input logic        lv_release,
    input logic [ 4:0] lv_head_q,
    input logic [ 4:0] lv_tail_q,
    input logic [15:0] lv_tag_ended
);

  localparam int GTAG_N = 16;
  localparam int CKPT_N = 16;

  // =============================================================================
  // Reference pool
  // =============================================================================

  // Tags held, oldest first, each with its allocation number. A checkpoint
  // records the number of the next allocation, and a restore drops every tag
  // allocated from that number on.
  typedef struct packed {
    logic [3:0]  tag;
    logic [31:0] seq;
  } held_t;

  held_t       lv_pool_q[$];
  logic [31:0] lv_seq_q;
  logic [31:0] lv_ck_seq_q[CKPT_N];
  int          lv_held_q;
  logic [3:0]  lv_oldest_q;
  logic [GTAG_N-1:0] lv_holds_q;
  int          lv_allocs_q;

  wire lv_alloc = lv_leave_de && lv_alloc_de && !lv_flush_ckpt_valid && !lv_flush_be;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_pool_q.delete();
      lv_seq_q    <= '0;
      lv_held_q   <= 0;
      lv_oldest_q <= '0;
      lv_holds_q  <= '0;
      lv_allocs_q <= 0;
      for (int ck = 0; ck < CKPT_N; ck++) lv_ck_seq_q[ck] <= '0;
    end else begin
      logic [31:0] seq;
      logic [GTAG_N-1:0] holds;
      seq = lv_seq_q;
      if (lv_ck_take_de) lv_ck_seq_q[lv_ck_idx_de] <= lv_seq_q + 32'(lv_alloc_de);
      if (lv_flush_be) begin
        lv_pool_q.delete();
      end else begin
        if (lv_release && lv_pool_q.size() > 0) void'(lv_pool_q.pop_front());
        if (lv_flush_ckpt_valid) begin
          seq = lv_ck_seq_q[lv_flush_ckpt];
          while (lv_pool_q.size() > 0 && lv_pool_q[$].seq >= seq) void'(lv_pool_q.pop_back());
        end else if (lv_alloc) begin
          lv_pool_q.push_back('{tag: lv_tag_next, seq: seq});
          seq = seq + 1;
          lv_allocs_q <= lv_allocs_q + 1;
        end
      end
      holds = '0;
      foreach (lv_pool_q[i]) holds[lv_pool_q[i].tag] = 1'b1;
      lv_seq_q    <= seq;
      lv_held_q   <= lv_pool_q.size();
      lv_oldest_q <= (lv_pool_q.size() > 0) ? lv_pool_q[0].tag : 4'd0;
      lv_holds_q  <= holds;
    end
  end

  // =============================================================================
  // Properties
  // =============================================================================

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) lv_alloc |-> !lv_tag_full)
  else $error("guard tag allocated from a full pool");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) lv_alloc |-> !lv_holds_q[lv_tag_next])
  else $error("guard tag %0d allocated while its region is still held", $sampled(lv_tag_next));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(5'(lv_tail_q - lv_head_q)) == lv_held_q && lv_held_q <= GTAG_N)
  else $error("guard-tag pool holds %0d tags, %0d allocated and not released or restored",
              $sampled(5'(lv_tail_q - lv_head_q)), $sampled(lv_held_q));

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_release |-> lv_held_q > 0 && lv_head_q[3:0] == lv_oldest_q && lv_tag_ended[lv_oldest_q])
  else $error("guard tag %0d released, oldest held is %0d", $sampled(lv_head_q[3:0]), $sampled(lv_oldest_q));

  final $display("lv_tag_chk: %0d guard tags allocated", lv_allocs_q);

endmodule

bind lv_dec_tag lv_tag_chk u_lv_tag_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_flush_be        (lv_flush_be),
    .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
    .lv_flush_ckpt      (lv_flush_ckpt),
    .lv_leave_de        (lv_leave_de),
    .lv_alloc_de        (lv_alloc_de),
    .lv_ck_take_de      (lv_ck_take_de),
    .lv_ck_idx_de       (lv_ck_idx_de),
    .lv_tag_full        (lv_tag_full),
    .lv_tag_next        (lv_tag_next),
    .lv_release         (lv_release),
    .lv_head_q          (lv_head_q),
    .lv_tail_q          (lv_tail_q),
    .lv_tag_ended       (lv_tag_ended)
);

`default_nettype wire
