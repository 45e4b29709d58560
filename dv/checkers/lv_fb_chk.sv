// =============================================================================
// lv_fb_chk.sv : instruction-cache fill buffers
// =============================================================================

`default_nettype none

module lv_fb_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lv_alloc_valid_f1,
    input logic [  2:0] lv_alloc_buf,
    input logic [ 43:0] lv_alloc_tag_f1,
    input logic [  6:0] lv_alloc_set_f1,
    input logic         lv_free_one_f1,
    input logic [  7:0] lv_free,
    input logic [  7:0] lv_live,
    input logic [  7:0] lv_done,
    input logic         lv_axi_arvalid,
    input logic         lv_axi_arready,
    input logic [  2:0] lv_axi_arid,
    input logic [ 55:0] lv_axi_araddr,
    input logic         lv_axi_rvalid,
    input logic         lv_axi_rready,
    input logic [  2:0] lv_axi_rid,
    input logic [127:0] lv_axi_rdata,
    input logic         lv_axi_rlast,
    input logic         lv_inst_pending,
    input logic [  2:0] lv_inst_buf_q,
    input logic [ 43:0] lv_inst_tag,
    input logic [  6:0] lv_inst_set,
    input logic [511:0] lv_inst_line
);

  localparam int FB_N = 8;

  // =============================================================================
  // Reference buffers
  // =============================================================================

  // Key and line of each allocated buffer, whether its address was sent and
  // how many beats it received
  logic [50:0]  lv_key_q   [FB_N];
  logic [511:0] lv_line_q  [FB_N];
  logic [FB_N-1:0] lv_used_q;
  logic [FB_N-1:0] lv_sent_q;
  logic [2:0]   lv_beats_q [FB_N];
  int           lv_fills_q;

  wire [50:0] lv_alloc_key = {lv_alloc_tag_f1, lv_alloc_set_f1};
  wire        lv_ar_fire   = lv_axi_arvalid && lv_axi_arready;
  wire        lv_r_fire    = lv_axi_rvalid && lv_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_used_q  <= '0;
      lv_sent_q  <= '0;
      lv_fills_q <= 0;
      for (int b = 0; b < FB_N; b++) lv_beats_q[b] <= '0;
    end else begin
      for (int b = 0; b < FB_N; b++) begin
        if (lv_done[b]) begin
          lv_used_q[b] <= 1'b0;
          lv_sent_q[b] <= 1'b0;
        end
      end
      if (lv_r_fire) begin
        lv_line_q[lv_axi_rid][lv_beats_q[lv_axi_rid][1:0]*128+:128] <= lv_axi_rdata;
        lv_beats_q[lv_axi_rid] <= lv_beats_q[lv_axi_rid] + 3'd1;
      end
      if (lv_ar_fire) lv_sent_q[lv_axi_arid] <= 1'b1;
      if (lv_alloc_valid_f1) begin
        lv_used_q[lv_alloc_buf]  <= 1'b1;
        lv_sent_q[lv_alloc_buf]  <= 1'b0;
        lv_beats_q[lv_alloc_buf] <= '0;
        lv_key_q[lv_alloc_buf]   <= lv_alloc_key;
        lv_fills_q               <= lv_fills_q + 1;
      end
    end
  end

  logic [FB_N-1:0] lv_dup;
  always_comb
    for (int b = 0; b < FB_N; b++) lv_dup[b] = lv_live[b] && lv_key_q[b] == lv_alloc_key;

  // =============================================================================
  // Allocation and occupancy
  // =============================================================================

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_alloc_valid_f1 |-> lv_free_one_f1 && lv_free[lv_alloc_buf] && !lv_used_q[lv_alloc_buf])
  else $error("fill buffer %0d allocated while in use", $sampled(lv_alloc_buf));

  a_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) lv_alloc_valid_f1 |-> lv_dup == '0)
  else $error("fill buffer allocated for a line that live buffers %b already fetch", $sampled(lv_dup));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) ~lv_free == lv_used_q)
  else $error("fill buffers in use %b, allocated and not ended %b", $sampled(~lv_free), $sampled(lv_used_q));

  // =============================================================================
  // AXI bursts
  // =============================================================================

  a_ar_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_ar_fire |-> lv_used_q[lv_axi_arid] && !lv_sent_q[lv_axi_arid] &&
      lv_axi_araddr == {lv_key_q[lv_axi_arid][50:7], lv_key_q[lv_axi_arid][5:0], 6'd0})
  else $error("fill buffer %0d sends address %h without a fill waiting for it", $sampled(lv_axi_arid),
              $sampled(lv_axi_araddr));

  a_r_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_r_fire |-> lv_sent_q[lv_axi_rid] && lv_beats_q[lv_axi_rid] < 3'd4)
  else $error("data beat for fill buffer %0d, which has no burst outstanding", $sampled(lv_axi_rid));

  // =============================================================================
  // Install
  // =============================================================================

  a_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      lv_inst_pending |-> lv_used_q[lv_inst_buf_q] && lv_beats_q[lv_inst_buf_q] == 3'd4 &&
      {lv_inst_tag, lv_inst_set} == lv_key_q[lv_inst_buf_q] &&
      lv_inst_line == lv_line_q[lv_inst_buf_q])
  else $error("fill buffer %0d installs a line other than its four beats", $sampled(lv_inst_buf_q));

  final $display("lv_fb_chk: %0d fills", lv_fills_q);

endmodule

bind lv_icache_fill lv_fb_chk u_lv_fb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_alloc_valid_f1(lv_alloc_valid_f1),
    .lv_alloc_buf     (lv_alloc_buf),
    .lv_alloc_tag_f1  (lv_alloc_tag_f1),
    .lv_alloc_set_f1  (lv_alloc_set_f1),
    .lv_free_one_f1   (lv_free_one_f1),
    .lv_free          (lv_free),
    .lv_live          (lv_live),
    .lv_done          (lv_done),
    .lv_axi_arvalid   (lv_axi_arvalid),
    .lv_axi_arready   (lv_axi_arready),
    .lv_axi_arid      (lv_axi_arid),
    .lv_axi_araddr    (lv_axi_araddr),
    .lv_axi_rvalid    (lv_axi_rvalid),
    .lv_axi_rready    (lv_axi_rready),
    .lv_axi_rid       (lv_axi_rid),
    .lv_axi_rdata     (lv_axi_rdata),
    .lv_axi_rlast     (lv_axi_rlast),
    .lv_inst_pending  (lv_inst_pending),
    .lv_inst_buf_q    (lv_inst_buf_q),
    .lv_inst_tag      (lv_inst_tag),
    .lv_inst_set      (lv_inst_set),
    .lv_inst_line     (lv_inst_line)
);

`default_nettype wire
