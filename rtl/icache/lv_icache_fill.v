// =============================================================================
// lv_icache_fill.v : line fill buffers and AXI4 read master
// =============================================================================

module lv_icache_fill (
    clk,
    rst_n,
    lv_alloc_valid_f1,
    lv_alloc_tag_f1,
    lv_alloc_set_f1,
    lv_free_one_f1,
    lv_free_n_f1,
    lv_look_tag_f1,
    lv_look_set_first_f1,
    lv_look_set_next_f1,
    lv_match_first_f1,
    lv_match_next_f1,
    lv_look_f0,
    lv_look_set_first_f0,
    lv_look_set_next_f0,
    lv_look_high_f1,
    lv_fwd_first_f1,
    lv_fwd_next_f1,
    lv_fwd_chunk_a_f1,
    lv_fwd_chunk_b_f1,
    lv_complete,
    lv_inst_pending,
    lv_inst_tag,
    lv_inst_set,
    lv_inst_line,
    lv_inst_go_f0,
    lv_stage_valid,
    lv_stage_set,
    lv_done,
    lv_done_err,
    lv_fencei,
    lv_axi_arvalid,
    lv_axi_arready,
    lv_axi_arid,
    lv_axi_araddr,
    lv_axi_arlen,
    lv_axi_arsize,
    lv_axi_arburst,
    lv_axi_arprot,
    lv_axi_rvalid,
    lv_axi_rready,
    lv_axi_rid,
    lv_axi_rdata,
    lv_axi_rresp,
    lv_axi_rlast
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam LINE_BITS = 8 * LV_IC_LINE_BYTES;
  localparam HALF_BITS = LINE_BITS / 2;

  input wire clk;
  input wire rst_n;

  // Allocation from f1
  input wire lv_alloc_valid_f1;
  input wire [LV_PPN_W-1:0] lv_alloc_tag_f1;
  input wire [LV_IC_SET_W-1:0] lv_alloc_set_f1;
  output wire lv_free_one_f1;
  output wire [LV_AXI_ID_W:0] lv_free_n_f1;

  // Buffer match for the lines of the f1 lookup
  input wire [LV_PPN_W-1:0] lv_look_tag_f1;
  input wire [LV_IC_SET_W-1:0] lv_look_set_first_f1;
  input wire [LV_IC_SET_W-1:0] lv_look_set_next_f1;
  output wire [LV_IC_MSHR_N-1:0] lv_match_first_f1;
  output wire [LV_IC_MSHR_N-1:0] lv_match_next_f1;

  // Forwarding of completed lines to the f1 lookup
  input wire lv_look_f0;
  input wire [LV_IC_SET_W-1:0] lv_look_set_first_f0;
  input wire [LV_IC_SET_W-1:0] lv_look_set_next_f0;
  input wire lv_look_high_f1;
  output wire lv_fwd_first_f1;
  output wire lv_fwd_next_f1;
  output wire [HALF_BITS-1:0] lv_fwd_chunk_a_f1;
  output wire [HALF_BITS-1:0] lv_fwd_chunk_b_f1;
  output wire [LV_IC_MSHR_N-1:0] lv_complete;

  // Install of a completed line
  output wire lv_inst_pending;
  output wire [LV_PPN_W-1:0] lv_inst_tag;
  output wire [LV_IC_SET_W-1:0] lv_inst_set;
  output wire [LINE_BITS-1:0] lv_inst_line;
  input wire lv_inst_go_f0;

  // Line chosen for the next install, for the victim choice a cycle ahead
  output wire lv_stage_valid;
  output wire [LV_IC_SET_W-1:0] lv_stage_set;

  // Buffers that end this cycle, and which of them failed
  output wire [LV_IC_MSHR_N-1:0] lv_done;
  output wire [LV_IC_MSHR_N-1:0] lv_done_err;

  input wire lv_fencei;

  // AXI4 read master
  output wire lv_axi_arvalid;
  input wire lv_axi_arready;
  output wire [LV_AXI_ID_W-1:0] lv_axi_arid;
  output wire [LV_AXI_ADDR_W-1:0] lv_axi_araddr;
  output wire [LV_AXI_LEN_W-1:0] lv_axi_arlen;
  output wire [LV_AXI_SIZE_W-1:0] lv_axi_arsize;
  output wire [LV_AXI_BURST_W-1:0] lv_axi_arburst;
  output wire [LV_AXI_PROT_W-1:0] lv_axi_arprot;
  input wire lv_axi_rvalid;
  output wire lv_axi_rready;
  input wire [LV_AXI_ID_W-1:0] lv_axi_rid;
  input wire [LV_AXI_DATA_W-1:0] lv_axi_rdata;
  // Bit 0 only tells EXOKAY from OKAY and DECERR from SLVERR, which are alike here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_AXI_RESP_W-1:0] lv_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lv_axi_rlast;


  localparam BEAT_W = 2;
  localparam KEY_W = LV_PPN_W + LV_IC_SET_W;

  // Buffer states
  localparam STATE_W = 2;
  localparam FILL_FREE = 2'd0;
  localparam FILL_REQ = 2'd1;
  localparam FILL_DATA = 2'd2;
  localparam FILL_DONE = 2'd3;

  // Fixed burst fields
  localparam AXI_LEN_LINE = 8'd3;
  localparam AXI_SIZE_16 = 3'd4;
  localparam AXI_BURST_INCR = 2'b01;
  localparam AXI_PROT_INSN = 3'b100;

  integer                    i;

  // ===========================================================================
  // Buffer state
  // ===========================================================================

  reg     [     STATE_W-1:0] lv_state_q   [0:LV_IC_MSHR_N-1];
  reg     [LV_IC_MSHR_N-1:0] lv_cancel_q;
  reg     [LV_IC_MSHR_N-1:0] lv_err_q;
  reg     [      BEAT_W-1:0] lv_beat_q    [0:LV_IC_MSHR_N-1];
  reg     [       KEY_W-1:0] lv_key_q     [0:LV_IC_MSHR_N-1];
  reg     [   LINE_BITS-1:0] lv_line_q    [0:LV_IC_MSHR_N-1];

  wire    [LV_IC_MSHR_N-1:0] lv_free;
  wire    [LV_IC_MSHR_N-1:0] lv_req;
  wire    [LV_IC_MSHR_N-1:0] lv_ready;
  wire    [LV_IC_MSHR_N-1:0] lv_live;

  // One tag compare per buffer serves the match and the forwarding
  wire    [LV_IC_MSHR_N-1:0] lv_tag_eq_f1;

  genvar b;
  generate
    for (b = 0; b < LV_IC_MSHR_N; b = b + 1) begin : g_flags
      assign lv_free[b] = (lv_state_q[b] == FILL_FREE);
      assign lv_req[b] = (lv_state_q[b] == FILL_REQ) && !lv_cancel_q[b];
      assign lv_ready[b] = (lv_state_q[b] == FILL_DONE) && !lv_cancel_q[b];
      assign lv_live[b] = !lv_free[b] && !lv_cancel_q[b];
      assign lv_match_first_f1[b] = lv_live[b] && lv_tag_eq_f1[b] &&
          (lv_key_q[b][LV_IC_SET_W-1:0] == lv_look_set_first_f1);
      assign lv_match_next_f1[b] = lv_live[b] && lv_tag_eq_f1[b] &&
          (lv_key_q[b][LV_IC_SET_W-1:0] == lv_look_set_next_f1);
      assign lv_tag_eq_f1[b] = (lv_key_q[b][KEY_W-1:LV_IC_SET_W] == lv_look_tag_f1);
    end
  endgenerate

  assign lv_complete = lv_ready;

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // The set compare and the completion of each buffer are registered with
  // the f0 read, so that f1 only adds the tag compare to the select. A buffer
  // complete in f0 keeps its key and line through f1 even when it is
  // installed in f1, because a freed buffer is written no earlier than the
  // cycle after its next allocation.
  reg  [LV_IC_MSHR_N-1:0] lv_cand_first_f1;
  reg  [LV_IC_MSHR_N-1:0] lv_cand_next_f1;
  wire [LV_IC_MSHR_N-1:0] lv_hot_first_f1;
  wire [LV_IC_MSHR_N-1:0] lv_hot_next_f1;
  wire [LV_IC_MSHR_N-1:0] lv_hot_b_f1;
  reg  [   HALF_BITS-1:0] lv_fwd_a_r;
  reg  [   HALF_BITS-1:0] lv_fwd_b_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_cand_first_f1 <= {LV_IC_MSHR_N{1'b0}};
      lv_cand_next_f1  <= {LV_IC_MSHR_N{1'b0}};
    end else begin
      for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin
        lv_cand_first_f1[i] <= lv_look_f0 && !lv_fencei && lv_ready[i] &&
            (lv_key_q[i][LV_IC_SET_W-1:0] == lv_look_set_first_f0);
        lv_cand_next_f1[i] <= lv_look_f0 && !lv_fencei && lv_ready[i] &&
            (lv_key_q[i][LV_IC_SET_W-1:0] == lv_look_set_next_f0);
      end
    end
  end

  generate
    for (b = 0; b < LV_IC_MSHR_N; b = b + 1) begin : g_fwd
      assign lv_hot_first_f1[b] = lv_cand_first_f1[b] && lv_tag_eq_f1[b];
      assign lv_hot_next_f1[b] = lv_cand_next_f1[b] && lv_tag_eq_f1[b];
      assign lv_hot_b_f1[b] = lv_look_high_f1 ? lv_hot_next_f1[b] : lv_hot_first_f1[b];
    end
  endgenerate

  // Chunk A is the half of the first line that holds the PC. Chunk B is its
  // upper half, or the lower half of the next line when the PC is in the upper.
  always @(*) begin
    lv_fwd_a_r = {HALF_BITS{1'b0}};
    lv_fwd_b_r = {HALF_BITS{1'b0}};
    for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin
      if (lv_hot_first_f1[i]) begin
        lv_fwd_a_r = lv_fwd_a_r | (lv_look_high_f1 ? lv_line_q[i][HALF_BITS+:HALF_BITS] :
            lv_line_q[i][0+:HALF_BITS]);
      end
      if (lv_hot_b_f1[i]) begin
        lv_fwd_b_r = lv_fwd_b_r | (lv_look_high_f1 ? lv_line_q[i][0+:HALF_BITS] :
            lv_line_q[i][HALF_BITS+:HALF_BITS]);
      end
    end
  end

  // A line is never forwarded in a FENCE.I cycle
  assign lv_fwd_first_f1   = (|lv_hot_first_f1) && !lv_fencei;
  assign lv_fwd_next_f1    = (|lv_hot_next_f1) && !lv_fencei;
  assign lv_fwd_chunk_a_f1 = lv_fwd_a_r;
  assign lv_fwd_chunk_b_f1 = lv_fwd_b_r;

  // ===========================================================================
  // Buffer choice
  // ===========================================================================

  reg [LV_IC_MSHR_N-1:0] lv_done_r;
  reg [LV_IC_MSHR_N-1:0] lv_done_err_r;
  reg [LV_AXI_ID_W-1:0] lv_alloc_buf;
  reg [LV_AXI_ID_W-1:0] lv_next_inst_buf;
  reg lv_next_inst_valid;
  reg [LV_AXI_ID_W-1:0] lv_req_buf;
  reg [LV_AXI_ID_W:0] lv_free_count;
  reg [LV_AXI_ID_W-1:0] lv_inst_buf_q;
  reg lv_inst_valid_q;

  // Lowest free, lowest ready and lowest waiting buffer
  always @(*) begin
    lv_alloc_buf       = {LV_AXI_ID_W{1'b0}};
    lv_next_inst_buf   = {LV_AXI_ID_W{1'b0}};
    lv_next_inst_valid = 1'b0;
    lv_req_buf         = {LV_AXI_ID_W{1'b0}};
    lv_free_count      = {(LV_AXI_ID_W + 1) {1'b0}};
    for (i = LV_IC_MSHR_N - 1; i >= 0; i = i - 1) begin
      if (lv_free[i]) begin
        lv_alloc_buf = i[LV_AXI_ID_W-1:0];
      end
      if (lv_ready[i] && !lv_fencei &&
          !(lv_inst_go_f0 && (lv_inst_buf_q == i[LV_AXI_ID_W-1:0]))) begin
        lv_next_inst_buf   = i[LV_AXI_ID_W-1:0];
        lv_next_inst_valid = 1'b1;
      end
      if (lv_req[i]) begin
        lv_req_buf = i[LV_AXI_ID_W-1:0];
      end
      lv_free_count = lv_free_count + {{LV_AXI_ID_W{1'b0}}, lv_free[i]};
    end
  end

  assign lv_free_one_f1 = |lv_free;
  assign lv_free_n_f1   = lv_free_count;

  // The next line to install is chosen a cycle ahead, which keeps the
  // buffer choice off the path through victim choice into the arrays.
  reg [LV_IC_SET_W-1:0] lv_inst_set_q;
  reg [LV_PPN_W-1:0] lv_inst_tag_q;
  reg lv_inst_new_q;
  wire lv_inst_keep;

  // A chosen line stays chosen until it is installed or cancelled. Its victim
  // way is found in the cycle after the choice, so a line can be installed
  // from the second cycle on.
  assign lv_inst_keep = lv_inst_valid_q && lv_ready[lv_inst_buf_q] && !lv_fencei && !lv_inst_go_f0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_inst_valid_q <= 1'b0;
      lv_inst_new_q   <= 1'b0;
      lv_inst_buf_q   <= {LV_AXI_ID_W{1'b0}};
    end else if (lv_inst_keep) begin
      lv_inst_new_q <= 1'b0;
    end else begin
      lv_inst_valid_q <= lv_next_inst_valid;
      lv_inst_new_q   <= 1'b1;
      lv_inst_buf_q   <= lv_next_inst_buf;
    end
  end

  always @(posedge clk) begin
    if (!lv_inst_keep) begin
      lv_inst_set_q <= lv_key_q[lv_next_inst_buf][LV_IC_SET_W-1:0];
      lv_inst_tag_q <= lv_key_q[lv_next_inst_buf][KEY_W-1:LV_IC_SET_W];
    end
  end

  assign lv_stage_valid  = lv_inst_valid_q;
  assign lv_stage_set    = lv_inst_set_q;

  assign lv_inst_pending = lv_inst_valid_q && !lv_inst_new_q && lv_ready[lv_inst_buf_q];
  assign lv_inst_tag     = lv_inst_tag_q;
  assign lv_inst_set     = lv_inst_set_q;
  assign lv_inst_line    = lv_line_q[lv_inst_buf_q];

  // ===========================================================================
  // Read address channel
  // ===========================================================================

  // The address is registered so that it stays stable while arready is low.
  reg                      lv_ar_valid_q;
  reg  [  LV_AXI_ID_W-1:0] lv_ar_id_q;
  reg  [LV_AXI_ADDR_W-1:0] lv_ar_addr_q;
  wire                     lv_ar_load;

  assign lv_ar_load = (|lv_req) && (!lv_ar_valid_q || lv_axi_arready) && !lv_fencei;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ar_valid_q <= 1'b0;
      lv_ar_id_q    <= {LV_AXI_ID_W{1'b0}};
    end else begin
      if (lv_ar_load) begin
        lv_ar_valid_q <= 1'b1;
        lv_ar_id_q    <= lv_req_buf;
      end else if (lv_axi_arready) begin
        lv_ar_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_ar_load) begin
      lv_ar_addr_q <= {
        lv_key_q[lv_req_buf][KEY_W-1:LV_IC_SET_W], lv_key_q[lv_req_buf][LV_IC_SET_W-2:0], {6{1'b0}}
      };
    end
  end

  assign lv_axi_arvalid = lv_ar_valid_q;
  assign lv_axi_arid    = lv_ar_id_q;
  assign lv_axi_araddr  = lv_ar_addr_q;
  assign lv_axi_arlen   = AXI_LEN_LINE;
  assign lv_axi_arsize  = AXI_SIZE_16;
  assign lv_axi_arburst = AXI_BURST_INCR;
  assign lv_axi_arprot  = AXI_PROT_INSN;

  // ===========================================================================
  // Read data channel
  // ===========================================================================

  reg lv_rready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_rready_q <= 1'b0;
    end else begin
      lv_rready_q <= 1'b1;
    end
  end

  assign lv_axi_rready = lv_rready_q;

  wire lv_beat;
  wire lv_beat_err;

  assign lv_beat     = lv_axi_rvalid && lv_rready_q;
  assign lv_beat_err = lv_axi_rresp[1];

  // ===========================================================================
  // Buffer update
  // ===========================================================================


  always @(*) begin
    lv_done_r     = {LV_IC_MSHR_N{1'b0}};
    lv_done_err_r = {LV_IC_MSHR_N{1'b0}};
    for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin
      if (lv_inst_go_f0 && (lv_inst_buf_q == i[LV_AXI_ID_W-1:0])) begin
        lv_done_r[i] = 1'b1;
      end
      if (lv_beat && lv_axi_rlast && (lv_axi_rid == i[LV_AXI_ID_W-1:0]) &&
          (lv_err_q[i] || lv_beat_err || lv_cancel_q[i] || lv_fencei)) begin
        lv_done_r[i]     = 1'b1;
        lv_done_err_r[i] = lv_err_q[i] || lv_beat_err;
      end
      if ((lv_state_q[i] == FILL_DONE) && (lv_cancel_q[i] || lv_fencei)) begin
        lv_done_r[i] = 1'b1;
      end

      // A cancelled fill whose address has not been sent never reaches AXI
      if ((lv_state_q[i] == FILL_REQ) && (lv_cancel_q[i] || lv_fencei)) begin
        lv_done_r[i] = 1'b1;
      end
    end
  end

  assign lv_done     = lv_done_r;
  assign lv_done_err = lv_done_err_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin
        lv_state_q[i] <= FILL_FREE;
        lv_beat_q[i]  <= {BEAT_W{1'b0}};
      end
      lv_cancel_q <= {LV_IC_MSHR_N{1'b0}};
      lv_err_q    <= {LV_IC_MSHR_N{1'b0}};
    end else begin
      for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin

        // Allocation
        if (lv_alloc_valid_f1 && (lv_alloc_buf == i[LV_AXI_ID_W-1:0])) begin
          lv_state_q[i] <= FILL_REQ;
          lv_beat_q[i] <= {BEAT_W{1'b0}};
          lv_cancel_q[i] <= 1'b0;
          lv_err_q[i] <= 1'b0;
        end

        // Address sent
        if (lv_ar_load && (lv_req_buf == i[LV_AXI_ID_W-1:0])) begin
          lv_state_q[i] <= FILL_DATA;
        end

        // Data beat
        if (lv_beat && (lv_axi_rid == i[LV_AXI_ID_W-1:0])) begin
          lv_beat_q[i] <= lv_beat_q[i] + 1'b1;
          if (lv_beat_err) begin
            lv_err_q[i] <= 1'b1;
          end
          if (lv_axi_rlast) begin
            lv_state_q[i] <= FILL_DONE;
          end
        end

        // Fills outstanding at FENCE.I are never installed
        if (lv_fencei && !lv_free[i]) begin
          lv_cancel_q[i] <= 1'b1;
        end

        // End of the buffer
        if (lv_done_r[i]) begin
          lv_state_q[i] <= FILL_FREE;
        end
      end
    end
  end

  // Line data and key, not reset
  always @(posedge clk) begin
    for (i = 0; i < LV_IC_MSHR_N; i = i + 1) begin
      if (lv_alloc_valid_f1 && (lv_alloc_buf == i[LV_AXI_ID_W-1:0])) begin
        lv_key_q[i] <= {lv_alloc_tag_f1, lv_alloc_set_f1};
      end
      if (lv_beat && (lv_axi_rid == i[LV_AXI_ID_W-1:0])) begin
        lv_line_q[i][lv_beat_q[i]*LV_AXI_DATA_W+:LV_AXI_DATA_W] <= lv_axi_rdata;
      end
    end
  end

endmodule
