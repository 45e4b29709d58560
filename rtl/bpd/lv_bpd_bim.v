// =============================================================================
// lv_bpd_bim.v : bimodal table and its write queue
// =============================================================================

module lv_bpd_bim (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_bim_ctr_p1,
    lv_bim_idx_p2,
    lv_bim_ctr_p2,
    lv_upd_acc,
    lv_upd_idx,
    lv_upd_old,
    lv_upd_cond,
    lv_upd_taken,
    lv_bim_full,
    lv_bim_empty,
    lv_obs_bim_we,
    lv_obs_bim_set,
    lv_obs_bim_data
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTR_W = 2;
  localparam SET_W = LV_FB_SLOTS * CTR_W;
  localparam WQ_N = 4;
  localparam WQ_PTR_W = 2;
  localparam WQ_CNT_W = 3;

  input wire clk;
  input wire rst_n;

  // Lookup
  input wire lv_bp_valid_p0;
  // The index takes PC bits 24:1 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SET_W-1:0] lv_bim_ctr_p1;
  output reg [LV_BIM_IDX_W-1:0] lv_bim_idx_p2;
  output reg [SET_W-1:0] lv_bim_ctr_p2;

  // Update
  input wire lv_upd_acc;
  input wire [LV_BIM_IDX_W-1:0] lv_upd_idx;
  input wire [SET_W-1:0] lv_upd_old;
  input wire [LV_FB_SLOTS-1:0] lv_upd_cond;
  input wire [LV_FB_SLOTS-1:0] lv_upd_taken;
  output wire lv_bim_full;
  output wire lv_bim_empty;

  // Observation point
  output wire lv_obs_bim_we;
  output wire [LV_BIM_IDX_W-1:0] lv_obs_bim_set;
  output wire [SET_W-1:0] lv_obs_bim_data;

  function [CTR_W-1:0] ctr_step;
    input [CTR_W-1:0] ctr;
    input taken;
    begin
      if (taken) begin
        ctr_step = (ctr == {CTR_W{1'b1}}) ? ctr : ctr + 1'b1;
      end else begin
        ctr_step = (ctr == {CTR_W{1'b0}}) ? ctr : ctr - 1'b1;
      end
    end
  endfunction

  integer slot;

  // ===========================================================================
  // Write queue
  // ===========================================================================

  reg [LV_BIM_IDX_W-1:0] lv_wq_idx_q[0:WQ_N-1];
  reg [SET_W-1:0] lv_wq_ctr_q[0:WQ_N-1];
  reg [WQ_PTR_W-1:0] lv_wq_head_q;
  reg [WQ_PTR_W-1:0] lv_wq_tail_q;
  reg [WQ_CNT_W-1:0] lv_wq_count_q;
  reg [SET_W-1:0] lv_upd_new;

  assign lv_bim_full  = (lv_wq_count_q == WQ_N[WQ_CNT_W-1:0]);
  assign lv_bim_empty = (lv_wq_count_q == {WQ_CNT_W{1'b0}});

  always @(*) begin
    lv_upd_new = lv_upd_old;
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      if (lv_upd_cond[slot]) begin
        lv_upd_new[slot*CTR_W+:CTR_W] = ctr_step(lv_upd_old[slot*CTR_W+:CTR_W], lv_upd_taken[slot]);
      end
    end
  end

  wire lv_wq_push = lv_upd_acc && (lv_upd_new != lv_upd_old);
  wire lv_wq_pop = !lv_bp_valid_p0 && !lv_bim_empty;

  always @(posedge clk) begin
    if (lv_wq_push) begin
      lv_wq_idx_q[lv_wq_tail_q] <= lv_upd_idx;
      lv_wq_ctr_q[lv_wq_tail_q] <= lv_upd_new;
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

  assign lv_obs_bim_we   = lv_wq_pop;
  assign lv_obs_bim_set  = lv_wq_idx_q[lv_wq_head_q];
  assign lv_obs_bim_data = lv_wq_ctr_q[lv_wq_head_q];

  // ===========================================================================
  // Table, read in p0 and out in p1
  // ===========================================================================

  wire [LV_BIM_IDX_W-1:0] lv_bim_idx_p0 = lv_bp_pc_p0[LV_BIM_IDX_W:1] ^
      lv_bp_pc_p0[2*LV_BIM_IDX_W:LV_BIM_IDX_W+1];

  lv_ram_sp #(
      .DEPTH(LV_BIM_SETS),
      .WIDTH(SET_W)
  ) u_bim (
      .clk     (clk),
      .lv_en   (lv_bp_valid_p0 || lv_wq_pop),
      .lv_we   (lv_wq_pop),
      .lv_addr (lv_bp_valid_p0 ? lv_bim_idx_p0 : lv_wq_idx_q[lv_wq_head_q]),
      .lv_wdata(lv_wq_ctr_q[lv_wq_head_q]),
      .lv_rdata(lv_bim_ctr_p1)
  );

  reg [LV_BIM_IDX_W-1:0] lv_bim_idx_p1;

  always @(posedge clk) begin
    lv_bim_idx_p1 <= lv_bim_idx_p0;
    lv_bim_idx_p2 <= lv_bim_idx_p1;
    lv_bim_ctr_p2 <= lv_bim_ctr_p1;
  end

endmodule
