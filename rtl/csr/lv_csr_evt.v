// =============================================================================
// lv_csr_evt.v : performance events from the ports and unit wires
// =============================================================================

module lv_csr_evt (
    clk,
    rst_n,
    lv_dis_valid,
    lv_dis_ready,
    lv_dis_slot_valid,
    lv_dis_ckpt_valid,
    lv_dis_ckpt,
    lv_dis_cfi,
    lv_res_valid,
    lv_res_ckpt,
    lv_res_mispredict,
    lv_res_diverged,
    lv_bred_valid,
    lv_pd_valid_f2,
    lv_ret_valid,
    lv_ret_false_path,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_flush_all,
    lv_axi_arvalid,
    lv_axi_arready,
    lv_pf_valid,
    lv_pf_ready,
    lv_ptw_req_valid,
    lv_ptw_req_ready,
    lv_rgn_valid,
    lv_rgn_ready,
    lv_rgn_diverged,
    lv_evt_dispatch,
    lv_evt_retire,
    lv_evt_fetch,
    lv_evt_mis_cond,
    lv_evt_mis_ind,
    lv_evt_mis_ret,
    lv_evt_rdr_be,
    lv_evt_rdr_res,
    lv_evt_rdr_pd,
    lv_evt_flush,
    lv_evt_ic_miss,
    lv_evt_ic_pf,
    lv_evt_itlb_miss,
    lv_evt_stall_be,
    lv_evt_rgn_close,
    lv_evt_rgn_div,
    lv_evt_false_path
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_csr.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = LV_CSR_EVT_UOP_W;
  localparam CKPT_N = 1 << LV_CKPT_IDX_W;

  input wire clk;
  input wire rst_n;

  input wire lv_dis_valid;
  input wire lv_dis_ready;
  input wire [LV_DISP_N-1:0] lv_dis_slot_valid;
  input wire [LV_DISP_N-1:0] lv_dis_ckpt_valid;
  input wire [LV_DISP_N*LV_CKPT_IDX_W-1:0] lv_dis_ckpt;
  input wire [LV_DISP_N*LV_CFI_W-1:0] lv_dis_cfi;
  input wire [LV_RES_N-1:0] lv_res_valid;
  input wire [LV_RES_N*LV_CKPT_IDX_W-1:0] lv_res_ckpt;
  input wire [LV_RES_N-1:0] lv_res_mispredict;
  input wire [LV_RES_N-1:0] lv_res_diverged;
  input wire lv_bred_valid;
  input wire lv_pd_valid_f2;
  input wire [LV_RET_N-1:0] lv_ret_valid;
  input wire [LV_RET_N-1:0] lv_ret_false_path;
  input wire lv_fetch_valid_f0;
  input wire lv_fetch_ready_f0;
  input wire lv_flush_all;
  input wire lv_axi_arvalid;
  input wire lv_axi_arready;
  input wire lv_pf_valid;
  input wire lv_pf_ready;
  input wire lv_ptw_req_valid;
  input wire lv_ptw_req_ready;
  input wire lv_rgn_valid;
  input wire lv_rgn_ready;
  input wire lv_rgn_diverged;

  output reg [CNT_W-1:0] lv_evt_dispatch;
  output reg [CNT_W-1:0] lv_evt_retire;
  output wire lv_evt_fetch;
  output wire lv_evt_mis_cond;
  output wire lv_evt_mis_ind;
  output wire lv_evt_mis_ret;
  output wire lv_evt_rdr_be;
  output wire lv_evt_rdr_res;
  output wire lv_evt_rdr_pd;
  output wire lv_evt_flush;
  output wire lv_evt_ic_miss;
  output wire lv_evt_ic_pf;
  output wire lv_evt_itlb_miss;
  output wire lv_evt_stall_be;
  output wire lv_evt_rgn_close;
  output wire lv_evt_rgn_div;
  output reg [CNT_W-1:0] lv_evt_false_path;

  integer i;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  wire lv_evt_flush0 = lv_res_valid[0] && (lv_res_mispredict[0] || lv_res_diverged[0]);
  wire lv_evt_flush1 = lv_res_valid[1] && (lv_res_mispredict[1] || lv_res_diverged[1]);
  wire lv_evt_flush_any = lv_bred_valid || lv_evt_flush0 || lv_evt_flush1;

  // Nothing transfers on dispatch or region status in a flush cycle
  wire lv_evt_dis_go = lv_dis_valid && lv_dis_ready;
  wire lv_evt_dis_xfer = lv_evt_dis_go && !lv_evt_flush_any;
  wire lv_evt_rgn_xfer = lv_rgn_valid && lv_rgn_ready && !lv_evt_flush_any;

  assign lv_evt_fetch     = lv_fetch_valid_f0 && lv_fetch_ready_f0;
  assign lv_evt_rdr_be    = lv_bred_valid;
  assign lv_evt_rdr_res   = !lv_bred_valid && (lv_evt_flush0 || lv_evt_flush1);
  assign lv_evt_rdr_pd    = !lv_bred_valid && !lv_evt_flush0 && !lv_evt_flush1 && lv_pd_valid_f2;
  assign lv_evt_flush     = lv_flush_all;
  assign lv_evt_ic_miss   = lv_axi_arvalid && lv_axi_arready;
  assign lv_evt_ic_pf     = lv_pf_valid && lv_pf_ready;
  assign lv_evt_itlb_miss = lv_ptw_req_valid && lv_ptw_req_ready;
  assign lv_evt_stall_be  = lv_dis_valid && !lv_dis_ready;
  assign lv_evt_rgn_close = lv_evt_rgn_xfer && !lv_rgn_diverged;
  assign lv_evt_rgn_div   = lv_evt_rgn_xfer && lv_rgn_diverged;

  always @(*) begin
    lv_evt_dispatch   = {CNT_W{1'b0}};
    lv_evt_retire     = {CNT_W{1'b0}};
    lv_evt_false_path = {CNT_W{1'b0}};
    for (i = 0; i < LV_DISP_N; i = i + 1) begin
      lv_evt_dispatch = lv_evt_dispatch + {{(CNT_W - 1) {1'b0}}, lv_dis_slot_valid[i]};
    end
    // Gate the sum, not each slot, to keep the late port terms off the adder
    if (!lv_evt_dis_xfer) lv_evt_dispatch = {CNT_W{1'b0}};
    for (i = 0; i < LV_RET_N; i = i + 1) begin
      lv_evt_retire = lv_evt_retire + {{(CNT_W - 1) {1'b0}}, lv_ret_valid[i]};
      lv_evt_false_path = lv_evt_false_path + {{(CNT_W - 1) {1'b0}}, lv_ret_valid[i] && lv_ret_false_path[i]};
    end
  end

  // ===========================================================================
  // Misprediction classes
  // ===========================================================================

  // Type of the branch that holds each checkpoint, from its dispatch. The table
  // is written on the handshake without the flush term to keep the port path
  // short. A group dropped by a flush holds only free checkpoints, and their
  // next holder writes them again.
  reg [CKPT_N*LV_CFI_W-1:0] lv_evt_kind_q;
  reg [CKPT_N*LV_CFI_W-1:0] lv_evt_kind;

  always @(*) begin
    lv_evt_kind = lv_evt_kind_q;
    for (i = 0; i < LV_DISP_N; i = i + 1) begin
      if (lv_evt_dis_go && lv_dis_slot_valid[i] && lv_dis_ckpt_valid[i]) begin
        lv_evt_kind[lv_dis_ckpt[i*LV_CKPT_IDX_W+:LV_CKPT_IDX_W]*LV_CFI_W+:LV_CFI_W] = lv_dis_cfi[i*LV_CFI_W+:LV_CFI_W];
      end
    end
  end

  // A counted misprediction takes effect, so slot 1 needs slot 0 not to flush
  wire lv_evt_mis0 = !lv_bred_valid && lv_res_valid[0] && lv_res_mispredict[0];
  wire lv_evt_mis1 = !lv_bred_valid && !lv_evt_flush0 && lv_res_valid[1] && lv_res_mispredict[1];

  reg lv_evt_mis_q;
  reg [LV_CKPT_IDX_W-1:0] lv_evt_mis_ckpt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_evt_kind_q     <= {(CKPT_N * LV_CFI_W) {1'b0}};
      lv_evt_mis_q      <= 1'b0;
      lv_evt_mis_ckpt_q <= {LV_CKPT_IDX_W{1'b0}};
    end else begin
      lv_evt_kind_q <= lv_evt_kind;
      lv_evt_mis_q <= lv_evt_mis0 || lv_evt_mis1;
      lv_evt_mis_ckpt_q <= lv_evt_mis0 ? lv_res_ckpt[0+:LV_CKPT_IDX_W] : lv_res_ckpt[LV_CKPT_IDX_W+:LV_CKPT_IDX_W];
    end
  end

  wire [LV_CFI_W-1:0] lv_evt_mis_kind = lv_evt_kind_q[lv_evt_mis_ckpt_q*LV_CFI_W+:LV_CFI_W];

  assign lv_evt_mis_cond = lv_evt_mis_q && (lv_evt_mis_kind == LV_CFI_BR);
  assign lv_evt_mis_ind  = lv_evt_mis_q && ((lv_evt_mis_kind == LV_CFI_JALR) || (lv_evt_mis_kind == LV_CFI_ICALL));
  assign lv_evt_mis_ret  = lv_evt_mis_q && ((lv_evt_mis_kind == LV_CFI_RET) || (lv_evt_mis_kind == LV_CFI_SWAP));

endmodule
