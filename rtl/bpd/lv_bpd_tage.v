// =============================================================================
// lv_bpd_tage.v : one tagged component and its write queue
// =============================================================================

module lv_bpd_tage (
    clk,
    rst_n,
    lv_rd_p0,
    lv_idx_p0,
    lv_tag_p1,
    lv_hit_p1,
    lv_ctr_p1,
    lv_u_p1,
    lv_wq_push,
    lv_wq_set,
    lv_wq_we,
    lv_wq_entry0,
    lv_wq_entry1,
    lv_wq_u,
    lv_wq_full,
    lv_wq_empty,
    lv_sweep_go,
    lv_sweep_set,
    lv_obs_entry_we,
    lv_obs_set,
    lv_obs_entry_data,
    lv_obs_u_we,
    lv_obs_u_data
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WQ_N = 4;
  localparam WQ_PTR_W = 2;
  localparam WQ_CNT_W = 3;
  localparam WE_W = LV_FB_SLOTS + 1;
  localparam WE_U = LV_FB_SLOTS;
  localparam CTR_HI = LV_TAGE_CTR_W - 1;

  input wire clk;
  input wire rst_n;

  // Lookup
  input wire lv_rd_p0;
  input wire [LV_TAGE_IDX_W-1:0] lv_idx_p0;
  input wire [LV_TAGE_TAG_W-1:0] lv_tag_p1;
  output reg [LV_FB_SLOTS-1:0] lv_hit_p1;
  output reg [LV_FB_SLOTS*LV_TAGE_CTR_W-1:0] lv_ctr_p1;
  output wire [LV_FB_SLOTS-1:0] lv_u_p1;

  // Training writes
  input wire lv_wq_push;
  input wire [LV_TAGE_IDX_W-1:0] lv_wq_set;
  input wire [WE_W-1:0] lv_wq_we;
  input wire [LV_TAGE_ENTRY_W-1:0] lv_wq_entry0;
  input wire [LV_TAGE_ENTRY_W-1:0] lv_wq_entry1;
  input wire [LV_FB_SLOTS-1:0] lv_wq_u;
  output wire lv_wq_full;
  output wire lv_wq_empty;

  // Useful-bit sweep
  input wire lv_sweep_go;
  input wire [LV_TAGE_IDX_W-1:0] lv_sweep_set;

  // Observation
  output wire [LV_FB_SLOTS-1:0] lv_obs_entry_we;
  output wire [LV_TAGE_IDX_W-1:0] lv_obs_set;
  output wire [LV_FB_SLOTS*LV_TAGE_ENTRY_W-1:0] lv_obs_entry_data;
  output wire lv_obs_u_we;
  output wire [LV_FB_SLOTS-1:0] lv_obs_u_data;

  // ===========================================================================
  // Write queue
  // ===========================================================================

  reg [LV_TAGE_IDX_W-1:0] lv_wq_set_q[0:WQ_N-1];
  reg [WE_W-1:0] lv_wq_we_q[0:WQ_N-1];
  reg [LV_TAGE_ENTRY_W-1:0] lv_wq_entry0_q[0:WQ_N-1];
  reg [LV_TAGE_ENTRY_W-1:0] lv_wq_entry1_q[0:WQ_N-1];
  reg [LV_FB_SLOTS-1:0] lv_wq_u_q[0:WQ_N-1];
  reg [WQ_PTR_W-1:0] lv_wq_head_q;
  reg [WQ_PTR_W-1:0] lv_wq_tail_q;
  reg [WQ_CNT_W-1:0] lv_wq_count_q;

  assign lv_wq_full  = (lv_wq_count_q == WQ_N[WQ_CNT_W-1:0]);
  assign lv_wq_empty = (lv_wq_count_q == {WQ_CNT_W{1'b0}});

  wire lv_wq_pop = !lv_rd_p0 && !lv_wq_empty;

  always @(posedge clk) begin
    if (lv_wq_push) begin
      lv_wq_set_q[lv_wq_tail_q]    <= lv_wq_set;
      lv_wq_we_q[lv_wq_tail_q]     <= lv_wq_we;
      lv_wq_entry0_q[lv_wq_tail_q] <= lv_wq_entry0;
      lv_wq_entry1_q[lv_wq_tail_q] <= lv_wq_entry1;
      lv_wq_u_q[lv_wq_tail_q]      <= lv_wq_u;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wq_head_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_tail_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_count_q <= {WQ_CNT_W{1'b0}};
    end else begin
      if (lv_wq_push) begin
        lv_wq_tail_q <= lv_wq_tail_q + 1'b1;
      end
      if (lv_wq_pop) begin
        lv_wq_head_q <= lv_wq_head_q + 1'b1;
      end
      lv_wq_count_q <= lv_wq_count_q + {{(WQ_CNT_W - 1) {1'b0}}, lv_wq_push} -
          {{(WQ_CNT_W - 1) {1'b0}}, lv_wq_pop};
    end
  end

  wire [LV_TAGE_IDX_W-1:0] lv_head_set = lv_wq_set_q[lv_wq_head_q];
  wire [WE_W-1:0] lv_head_we = lv_wq_pop ? lv_wq_we_q[lv_wq_head_q] : {WE_W{1'b0}};
  wire lv_u_we = lv_head_we[WE_U] || lv_sweep_go;
  wire [LV_FB_SLOTS-1:0] lv_u_wdata = lv_sweep_go ? {LV_FB_SLOTS{1'b0}} : lv_wq_u_q[lv_wq_head_q];
  wire [LV_TAGE_IDX_W-1:0] lv_wr_set = lv_sweep_go ? lv_sweep_set : lv_head_set;
  wire [LV_TAGE_IDX_W-1:0] lv_addr = lv_rd_p0 ? lv_idx_p0 : lv_wr_set;

  assign lv_obs_entry_we = lv_head_we[LV_FB_SLOTS-1:0];
  assign lv_obs_set = lv_wr_set;
  assign lv_obs_entry_data = {lv_wq_entry1_q[lv_wq_head_q], lv_wq_entry0_q[lv_wq_head_q]};
  assign lv_obs_u_we = lv_u_we;
  assign lv_obs_u_data = lv_u_wdata;

  // ===========================================================================
  // RAMs, read in p0 and out in p1
  // ===========================================================================

  wire [LV_TAGE_ENTRY_W-1:0] lv_entry_p1[0:LV_FB_SLOTS-1];

  lv_ram_sp #(
      .DEPTH(LV_TAGE_SETS),
      .WIDTH(LV_TAGE_ENTRY_W)
  ) u_entry0 (
      .clk     (clk),
      .lv_en   (lv_rd_p0 || lv_head_we[0]),
      .lv_we   (lv_head_we[0]),
      .lv_addr (lv_addr),
      .lv_wdata(lv_wq_entry0_q[lv_wq_head_q]),
      .lv_rdata(lv_entry_p1[0])
  );

  lv_ram_sp #(
      .DEPTH(LV_TAGE_SETS),
      .WIDTH(LV_TAGE_ENTRY_W)
  ) u_entry1 (
      .clk     (clk),
      .lv_en   (lv_rd_p0 || lv_head_we[1]),
      .lv_we   (lv_head_we[1]),
      .lv_addr (lv_addr),
      .lv_wdata(lv_wq_entry1_q[lv_wq_head_q]),
      .lv_rdata(lv_entry_p1[1])
  );

  lv_ram_sp #(
      .DEPTH(LV_TAGE_SETS),
      .WIDTH(LV_FB_SLOTS)
  ) u_useful (
      .clk     (clk),
      .lv_en   (lv_rd_p0 || lv_u_we),
      .lv_we   (lv_u_we),
      .lv_addr (lv_addr),
      .lv_wdata(lv_u_wdata),
      .lv_rdata(lv_u_p1)
  );

  // ===========================================================================
  // Tag compare in p1
  // ===========================================================================

  integer slot;

  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      lv_hit_p1[slot] = (lv_entry_p1[slot][LV_TAGE_ENTRY_W-1:LV_TAGE_CTR_W] == lv_tag_p1);
      lv_ctr_p1[slot*LV_TAGE_CTR_W+:LV_TAGE_CTR_W] = lv_entry_p1[slot][CTR_HI:0];
    end
  end

endmodule
