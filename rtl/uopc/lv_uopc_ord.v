// =============================================================================
// lv_uopc_ord.v : order FIFO of fetch and cache segments
// =============================================================================

module lv_uopc_ord (
    clk,
    rst_n,
    lv_flush_all,
    lv_mask_q,
    lv_push_f0,
    lv_push_idx_f0,
    lv_push_path_f0,
    lv_ord_room,
    lv_uo_pop,
    lv_uo_src,
    lv_uo_fetch_run,
    lv_ord_cache_run
);

  `include "lv_params.vh"
  `include "lv_uopc.vh"

  localparam CNT_W = LV_UC_ORD_IDX_W + 1;
  localparam E_W = LV_FTQ_IDX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_mask_q;

  // Segment entering in f0
  input wire lv_push_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_push_idx_f0;
  input wire lv_push_path_f0;
  output wire lv_ord_room;

  // Head state for decode and the aligner
  input wire [LV_UC_RUN_W-1:0] lv_uo_pop;
  output wire lv_uo_src;
  output reg [LV_UC_RUN_W-1:0] lv_uo_fetch_run;
  output reg [LV_UC_RUN_W-1:0] lv_ord_cache_run;

  // Mask padded to every index value
  wire [(1 << LV_FTQ_IDX_W)-1:0] lv_mask_wide = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_mask_q
  };

  // ===========================================================================
  // Entries in head order
  // ===========================================================================

  reg [E_W-1:0] lv_mem_q[0:LV_UC_ORD_N-1];
  reg [LV_UC_ORD_IDX_W-1:0] lv_head_q;
  reg [CNT_W-1:0] lv_count_q;

  wire [E_W-1:0] lv_ent[0:LV_UC_ORD_N-1];
  wire [LV_UC_ORD_N-1:0] lv_live;
  wire [LV_UC_ORD_N-1:0] lv_cut;
  wire [LV_UC_ORD_N-1:0] lv_cache;

  genvar gi;
  generate
    for (gi = 0; gi < LV_UC_ORD_N; gi = gi + 1) begin : g_ent
      wire [LV_UC_ORD_IDX_W-1:0] lv_pos = lv_head_q + gi;
      assign lv_ent[gi]   = lv_mem_q[lv_pos];
      assign lv_live[gi]  = (lv_count_q > gi);
      assign lv_cut[gi]   = lv_live[gi] && lv_mask_wide[lv_ent[gi][LV_FTQ_IDX_W:1]];
      assign lv_cache[gi] = (lv_ent[gi][0] == LV_UC_PATH_CACHE);
    end
  endgenerate

  // ===========================================================================
  // Partial flush
  // ===========================================================================

  // The masked entries are the youngest ones, so the count drops to the first
  // masked entry from the head.
  reg [CNT_W-1:0] lv_keep;
  integer k;
  always @(*) begin
    lv_keep = lv_count_q;
    for (k = LV_UC_ORD_N - 1; k >= 0; k = k - 1) begin
      if (lv_cut[k]) begin
        lv_keep = k[CNT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Head runs
  // ===========================================================================

  // The fetch run reads the entries before the mask applies. A cache entry
  // that the mask removes in this cycle ends it early, which only ends an
  // aligner group early.
  always @(*) begin
    lv_uo_fetch_run = LV_UC_RUN_MAX[LV_UC_RUN_W-1:0];
    for (k = LV_UC_RUN_MAX - 1; k >= 0; k = k - 1) begin
      if (lv_live[k] && lv_cache[k]) begin
        lv_uo_fetch_run = k[LV_UC_RUN_W-1:0];
      end
    end
  end

  always @(*) begin
    lv_ord_cache_run = LV_UC_RUN_MAX[LV_UC_RUN_W-1:0];
    for (k = LV_UC_RUN_MAX - 1; k >= 0; k = k - 1) begin
      if (!(k < lv_keep) || !lv_cache[k]) begin
        lv_ord_cache_run = k[LV_UC_RUN_W-1:0];
      end
    end
  end

  assign lv_uo_src   = lv_live[0] ? lv_ent[0][0] : LV_UC_PATH_FETCH;
  assign lv_ord_room = (lv_count_q < LV_UC_ORD_N[CNT_W-1:0]);

  // ===========================================================================
  // Pointer update
  // ===========================================================================

  wire [LV_UC_ORD_IDX_W-1:0] lv_tail = lv_head_q + lv_keep[LV_UC_ORD_IDX_W-1:0];
  wire [CNT_W-1:0] lv_pop = {{(CNT_W - LV_UC_RUN_W) {1'b0}}, lv_uo_pop};
  wire lv_push = lv_push_f0 && lv_ord_room;

  always @(posedge clk) begin
    if (lv_push) begin
      lv_mem_q[lv_tail] <= {lv_push_idx_f0, lv_push_path_f0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_q  <= {LV_UC_ORD_IDX_W{1'b0}};
      lv_count_q <= {CNT_W{1'b0}};
    end else if (lv_flush_all) begin
      lv_head_q  <= {LV_UC_ORD_IDX_W{1'b0}};
      lv_count_q <= {CNT_W{1'b0}};
    end else begin
      lv_head_q  <= lv_head_q + lv_pop[LV_UC_ORD_IDX_W-1:0];
      lv_count_q <= lv_keep - lv_pop + {{(CNT_W - 1) {1'b0}}, lv_push};
    end
  end

endmodule
