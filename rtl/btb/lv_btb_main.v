// =============================================================================
// lv_btb_main.v : four-way main BTB with training write queue
// =============================================================================

module lv_btb_main (
    clk,
    rst_n,
    lv_bp_valid_p0,
    lv_bp_pc_p0,
    lv_btb_hit_p1,
    lv_btb_slot_p1,
    lv_btb_target_p1,
    lv_btb_meta_p1,
    lv_btb_upd_valid,
    lv_btb_upd_ready,
    lv_btb_upd_pc,
    lv_btb_upd_slot,
    lv_btb_upd_target,
    lv_btb_upd_meta,
    lv_btb_steal_p0
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry fields
  localparam TAG_W = 16;
  localparam TLO_W = 20;
  localparam REG_W = 2;
  localparam SLOT_W = LV_SI_W + TLO_W + REG_W;
  localparam ENT_W = TAG_W + 2 * SLOT_W;
  localparam WAY_W = 2;
  localparam HI_W = LV_VA_W - TLO_W - 1;
  localparam SET_HI = 2 * LV_BTB_IDX_W;
  localparam SET_LO = LV_BTB_IDX_W + 1;
  localparam TAG_HI = SET_LO + 2 * TAG_W - 1;

  // Target region relative to the block PC, in units of 2 MiB
  localparam [REG_W-1:0] REG_SAME = 2'd0;
  localparam [REG_W-1:0] REG_NEXT = 2'd1;
  localparam [REG_W-1:0] REG_PREV = 2'd2;

  // Write queue and recent allocations
  localparam WQ_N = 2;
  localparam WQ_PTR_W = 1;
  localparam RA_N = 4;
  localparam RA_PTR_W = 2;
  localparam PLRU_W = 3;

  // Meta-data fields
  localparam META_HIT = 0;
  localparam META_WAY_LO = 1;

  input wire clk;
  input wire rst_n;

  input wire lv_bp_valid_p0;
  // Bit 0 of a halfword-aligned address is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bp_pc_p0;
  input wire [LV_VA_W-1:0] lv_btb_upd_pc;
  input wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_btb_upd_target;
  input wire [LV_BTB_META_W-1:0] lv_btb_upd_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire lv_btb_hit_p1;
  output wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_btb_slot_p1;
  output wire [LV_FB_SLOTS*LV_VA_W-1:0] lv_btb_target_p1;
  output wire [LV_BTB_META_W-1:0] lv_btb_meta_p1;

  input wire lv_btb_upd_valid;
  output wire lv_btb_upd_ready;
  input wire [LV_FB_SLOTS*LV_SI_W-1:0] lv_btb_upd_slot;
  output wire lv_btb_steal_p0;

  // ===========================================================================
  // Index and tag hash
  // ===========================================================================

  // Set from PC bits 20:1, tag from PC bits 42:11
  function [LV_BTB_IDX_W-1:0] set_of;
    input [2*LV_BTB_IDX_W-1:0] pc_bits;
    begin
      set_of = pc_bits[LV_BTB_IDX_W-1:0] ^ pc_bits[2*LV_BTB_IDX_W-1:LV_BTB_IDX_W];
    end
  endfunction

  function [TAG_W-1:0] tag_of;
    input [2*TAG_W-1:0] pc_bits;
    begin
      tag_of = pc_bits[TAG_W-1:0] ^ pc_bits[2*TAG_W-1:TAG_W];
    end
  endfunction

  // Region of a target against the block PC, far targets are kept as same
  function [REG_W-1:0] region_of;
    input [HI_W-1:0] pc_hi;
    input [HI_W-1:0] target_hi;
    begin
      if (target_hi == pc_hi + 1'b1) begin
        region_of = REG_NEXT;
      end else if (target_hi == pc_hi - 1'b1) begin
        region_of = REG_PREV;
      end else begin
        region_of = REG_SAME;
      end
    end
  endfunction

  // Tree pseudo-LRU: bit 2 picks the pair, bits 0 and 1 the way in each pair
  function [WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] tree;
    begin
      if (!tree[2]) begin
        plru_victim = {1'b0, tree[0]};
      end else begin
        plru_victim = {1'b1, tree[1]};
      end
    end
  endfunction

  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_W-1:0] way_used;
    begin
      plru_touch = tree;
      plru_touch[2] = !way_used[1];
      if (!way_used[1]) begin
        plru_touch[0] = !way_used[0];
      end else begin
        plru_touch[1] = !way_used[0];
      end
    end
  endfunction

  // ===========================================================================
  // Training write queue
  // ===========================================================================

  reg [WQ_N-1:0] lv_wq_valid_q;
  reg [WQ_PTR_W-1:0] lv_wq_head_q;
  reg [WQ_PTR_W-1:0] lv_wq_tail_q;
  reg [LV_BTB_IDX_W-1:0] lv_wq_set_q[0:WQ_N-1];
  reg [ENT_W-1:0] lv_wq_entry_q[0:WQ_N-1];
  reg [WQ_N-1:0] lv_wq_live_q;
  reg [WQ_N-1:0] lv_wq_hit_q;
  reg [WAY_W-1:0] lv_wq_way_q[0:WQ_N-1];
  reg lv_btb_run_q;

  wire lv_wq_full;
  wire lv_wq_push;
  wire lv_wq_pop_p0;
  wire [ENT_W-1:0] lv_upd_entry;
  wire lv_upd_live;

  assign lv_wq_full = &lv_wq_valid_q;
  assign lv_btb_upd_ready = lv_btb_run_q && !lv_wq_full;
  assign lv_btb_steal_p0 = lv_wq_full;
  assign lv_wq_push = lv_btb_upd_valid && lv_btb_upd_ready;
  assign lv_wq_pop_p0 = lv_wq_valid_q[lv_wq_head_q] && !lv_bp_valid_p0;

  assign lv_upd_live = lv_btb_upd_slot[LV_SI_VALID] || lv_btb_upd_slot[LV_SI_W+LV_SI_VALID];
  assign lv_upd_entry = {
    lv_btb_upd_slot[LV_SI_W+:LV_SI_W],
    lv_btb_upd_target[LV_VA_W+1+:TLO_W],
    region_of(lv_btb_upd_pc[LV_VA_W-1-:HI_W], lv_btb_upd_target[2*LV_VA_W-1-:HI_W]),
    lv_btb_upd_slot[0+:LV_SI_W],
    lv_btb_upd_target[1+:TLO_W],
    region_of(lv_btb_upd_pc[LV_VA_W-1-:HI_W], lv_btb_upd_target[LV_VA_W-1-:HI_W]),
    tag_of(lv_btb_upd_pc[TAG_HI:SET_LO])
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wq_valid_q <= {WQ_N{1'b0}};
      lv_wq_head_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_tail_q  <= {WQ_PTR_W{1'b0}};
      lv_wq_live_q  <= {WQ_N{1'b0}};
      lv_wq_hit_q   <= {WQ_N{1'b0}};
      lv_btb_run_q  <= 1'b0;
    end else begin
      lv_btb_run_q <= 1'b1;

      if (lv_wq_pop_p0) begin
        lv_wq_valid_q[lv_wq_head_q] <= 1'b0;
        lv_wq_head_q <= lv_wq_head_q + 1'b1;
      end

      if (lv_wq_push) begin
        lv_wq_valid_q[lv_wq_tail_q] <= 1'b1;
        lv_wq_live_q[lv_wq_tail_q] <= lv_upd_live;
        lv_wq_hit_q[lv_wq_tail_q] <= lv_btb_upd_meta[META_HIT];
        lv_wq_tail_q <= lv_wq_tail_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_wq_push) begin
      lv_wq_set_q[lv_wq_tail_q]   <= set_of(lv_btb_upd_pc[SET_HI:1]);
      lv_wq_entry_q[lv_wq_tail_q] <= lv_upd_entry;
      lv_wq_way_q[lv_wq_tail_q]   <= lv_btb_upd_meta[META_WAY_LO+:WAY_W];
    end
  end

  // ===========================================================================
  // Way choice for the head write
  // ===========================================================================

  reg [LV_BTB_WAYS*LV_BTB_SETS-1:0] lv_way_valid_q;
  reg [PLRU_W*LV_BTB_SETS-1:0] lv_plru_q;
  reg [RA_N-1:0] lv_ra_valid_q;
  reg [RA_PTR_W-1:0] lv_ra_ptr_q;
  reg [LV_BTB_IDX_W-1:0] lv_ra_set_q[0:RA_N-1];
  reg [TAG_W-1:0] lv_ra_tag_q[0:RA_N-1];
  reg [WAY_W-1:0] lv_ra_way_q[0:RA_N-1];

  wire [LV_BTB_IDX_W-1:0] lv_wr_set;
  wire [ENT_W-1:0] lv_wr_entry;
  wire [LV_BTB_WAYS-1:0] lv_wr_set_valid;
  wire [PLRU_W-1:0] lv_wr_set_plru;
  reg lv_ra_hit;
  reg [WAY_W-1:0] lv_ra_way;
  reg lv_wr_free_any;
  reg [WAY_W-1:0] lv_wr_free_way;
  wire lv_wr_known;
  wire [WAY_W-1:0] lv_wr_way;
  wire lv_wr_ram_p0;
  wire lv_wr_alloc;
  integer i;

  assign lv_wr_set = lv_wq_set_q[lv_wq_head_q];
  assign lv_wr_entry = lv_wq_entry_q[lv_wq_head_q];
  assign lv_wr_set_valid = lv_way_valid_q[lv_wr_set*LV_BTB_WAYS+:LV_BTB_WAYS];
  assign lv_wr_set_plru = lv_plru_q[lv_wr_set*PLRU_W+:PLRU_W];

  // A block trained again before its first allocation was seen by a lookup
  // still carries a miss, so recent allocations are matched to avoid a
  // second copy in another way.
  always @(*) begin
    lv_ra_hit = 1'b0;
    lv_ra_way = {WAY_W{1'b0}};
    for (i = RA_N - 1; i >= 0; i = i - 1) begin
      if (lv_ra_valid_q[i] && (lv_ra_set_q[i] == lv_wr_set) &&
          (lv_ra_tag_q[i] == lv_wr_entry[TAG_W-1:0])) begin
        lv_ra_hit = 1'b1;
        lv_ra_way = lv_ra_way_q[i];
      end
    end
  end

  always @(*) begin
    lv_wr_free_any = 1'b0;
    lv_wr_free_way = {WAY_W{1'b0}};
    for (i = LV_BTB_WAYS - 1; i >= 0; i = i - 1) begin
      if (!lv_wr_set_valid[i]) begin
        lv_wr_free_any = 1'b1;
        lv_wr_free_way = i[WAY_W-1:0];
      end
    end
  end

  assign lv_wr_known = lv_wq_hit_q[lv_wq_head_q] || lv_ra_hit;
  assign lv_wr_way = lv_wq_hit_q[lv_wq_head_q] ? lv_wq_way_q[lv_wq_head_q] :
      lv_ra_hit ? lv_ra_way : lv_wr_free_any ? lv_wr_free_way : plru_victim(
      lv_wr_set_plru
  );

  // An update with no valid slot only clears a known entry
  assign lv_wr_ram_p0 = lv_wq_pop_p0 && (lv_wr_known || lv_wq_live_q[lv_wq_head_q]);
  assign lv_wr_alloc = lv_wq_pop_p0 && !lv_wr_known && lv_wq_live_q[lv_wq_head_q];

  // ===========================================================================
  // RAMs, one for each way
  // ===========================================================================

  wire [LV_BTB_IDX_W-1:0] lv_look_set_p0;
  wire [LV_BTB_IDX_W-1:0] lv_set_p0;
  wire [ENT_W-1:0] lv_rdata_p1[0:LV_BTB_WAYS-1];

  assign lv_look_set_p0 = set_of(lv_bp_pc_p0[SET_HI:1]);
  assign lv_set_p0 = lv_bp_valid_p0 ? lv_look_set_p0 : lv_wr_set;

  genvar way;
  generate
    for (way = 0; way < LV_BTB_WAYS; way = way + 1) begin : g_way
      lv_ram_sp #(
          .DEPTH(LV_BTB_SETS),
          .WIDTH(ENT_W)
      ) u_ram (
          .clk     (clk),
          .lv_en   (lv_bp_valid_p0 || (lv_wr_ram_p0 && (lv_wr_way == way))),
          .lv_we   (!lv_bp_valid_p0),
          .lv_addr (lv_set_p0),
          .lv_wdata(lv_wr_entry),
          .lv_rdata(lv_rdata_p1[way])
      );
    end
  endgenerate

  // ===========================================================================
  // p1 compare and select
  // ===========================================================================

  reg lv_valid_p1;
  reg [LV_VA_W-1:SET_LO] lv_pc_p1;
  reg [LV_BTB_WAYS-1:0] lv_set_valid_p1;
  reg [LV_BTB_IDX_W-1:0] lv_set_p1;
  reg [LV_BTB_WAYS-1:0] lv_match_p1;
  reg lv_hit_p1;
  reg [WAY_W-1:0] lv_way_p1;
  reg [2*SLOT_W-1:0] lv_entry_p1;
  wire [TAG_W-1:0] lv_tag_p1;
  wire [HI_W-1:0] lv_hi_same_p1;
  reg [HI_W-1:0] lv_hi_next_p1;
  reg [HI_W-1:0] lv_hi_prev_p1;
  wire [SLOT_W-1:0] lv_slot0_p1;
  wire [SLOT_W-1:0] lv_slot1_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_valid_p1 <= 1'b0;
    end else begin
      lv_valid_p1 <= lv_bp_valid_p0;
    end
  end

  always @(posedge clk) begin
    if (lv_bp_valid_p0) begin
      lv_pc_p1        <= lv_bp_pc_p0[LV_VA_W-1:SET_LO];
      // The lookup set is taken straight from the PC, because the valid bits
      // of 1,024 sets must not wait for the RAM address select
      lv_set_p1       <= lv_look_set_p0;
      lv_set_valid_p1 <= lv_way_valid_q[lv_look_set_p0*LV_BTB_WAYS+:LV_BTB_WAYS];
      // Neighbouring target regions are summed in p0, off the p1 target
      lv_hi_next_p1   <= lv_bp_pc_p0[LV_VA_W-1:TLO_W+1] + 1'b1;
      lv_hi_prev_p1   <= lv_bp_pc_p0[LV_VA_W-1:TLO_W+1] - 1'b1;
    end
  end

  assign lv_tag_p1 = tag_of(lv_pc_p1[TAG_HI:SET_LO]);

  // Duplicates cannot be ruled out, so the lowest matching way wins
  always @(*) begin
    lv_hit_p1   = 1'b0;
    lv_way_p1   = {WAY_W{1'b0}};
    lv_entry_p1 = {(2 * SLOT_W) {1'b0}};
    for (i = LV_BTB_WAYS - 1; i >= 0; i = i - 1) begin
      lv_match_p1[i] = lv_set_valid_p1[i] && (lv_rdata_p1[i][TAG_W-1:0] == lv_tag_p1);
      if (lv_match_p1[i]) begin
        lv_hit_p1   = 1'b1;
        lv_way_p1   = i[WAY_W-1:0];
        lv_entry_p1 = lv_rdata_p1[i][ENT_W-1:TAG_W];
      end
    end
  end

  assign lv_hi_same_p1 = lv_pc_p1[LV_VA_W-1:TLO_W+1];
  assign lv_slot0_p1   = lv_entry_p1[0+:SLOT_W];
  assign lv_slot1_p1   = lv_entry_p1[SLOT_W+:SLOT_W];

  function [LV_VA_W-1:0] expand;
    input [TLO_W+REG_W-1:0] slot;
    input [HI_W-1:0] hi_same;
    input [HI_W-1:0] hi_next;
    input [HI_W-1:0] hi_prev;
    begin
      case (slot[REG_W-1:0])
        REG_NEXT: expand = {hi_next, slot[REG_W+:TLO_W], 1'b0};
        REG_PREV: expand = {hi_prev, slot[REG_W+:TLO_W], 1'b0};
        default:  expand = {hi_same, slot[REG_W+:TLO_W], 1'b0};
      endcase
    end
  endfunction

  assign lv_btb_hit_p1 = lv_valid_p1 && lv_hit_p1;
  assign lv_btb_slot_p1 = lv_btb_hit_p1 ?
      {lv_slot1_p1[SLOT_W-1-:LV_SI_W], lv_slot0_p1[SLOT_W-1-:LV_SI_W]} : {(2 * LV_SI_W) {1'b0}};
  assign lv_btb_target_p1 = {
    expand(lv_slot1_p1[TLO_W+REG_W-1:0], lv_hi_same_p1, lv_hi_next_p1, lv_hi_prev_p1),
    expand(lv_slot0_p1[TLO_W+REG_W-1:0], lv_hi_same_p1, lv_hi_next_p1, lv_hi_prev_p1)
  };
  assign lv_btb_meta_p1 = {{(LV_BTB_META_W - WAY_W - 1) {1'b0}}, lv_way_p1, lv_btb_hit_p1};

  // ===========================================================================
  // Valid, replacement and recent-allocation state
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_way_valid_q <= {(LV_BTB_WAYS * LV_BTB_SETS) {1'b0}};
      lv_plru_q      <= {(PLRU_W * LV_BTB_SETS) {1'b0}};
      lv_ra_valid_q  <= {RA_N{1'b0}};
      lv_ra_ptr_q    <= {RA_PTR_W{1'b0}};
    end else begin
      if (lv_btb_hit_p1) begin
        lv_plru_q[lv_set_p1*PLRU_W+:PLRU_W] <=
            plru_touch(lv_plru_q[lv_set_p1*PLRU_W+:PLRU_W], lv_way_p1);
      end

      // A write landing on the same set as a hit goes last and wins
      if (lv_wr_ram_p0) begin
        lv_way_valid_q[{lv_wr_set, lv_wr_way}] <= lv_wq_live_q[lv_wq_head_q];
        if (lv_wq_live_q[lv_wq_head_q]) begin
          lv_plru_q[lv_wr_set*PLRU_W+:PLRU_W] <= plru_touch(lv_wr_set_plru, lv_wr_way);
        end
      end

      if (lv_wr_alloc) begin
        lv_ra_valid_q[lv_ra_ptr_q] <= 1'b1;
        lv_ra_ptr_q <= lv_ra_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_wr_alloc) begin
      lv_ra_set_q[lv_ra_ptr_q] <= lv_wr_set;
      lv_ra_tag_q[lv_ra_ptr_q] <= lv_wr_entry[TAG_W-1:0];
      lv_ra_way_q[lv_ra_ptr_q] <= lv_wr_way;
    end
  end

endmodule
