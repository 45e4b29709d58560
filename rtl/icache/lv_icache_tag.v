// =============================================================================
// lv_icache_tag.v : tags, valid bits, pseudo-LRU and victim choice
// =============================================================================

module lv_icache_tag (
    clk,
    rst_n,
    lv_look_f0,
    lv_set_first_f0,
    lv_set_next_f0,
    lv_ppn_f1,
    lv_hit_first_f1,
    lv_hit_next_f1,
    lv_touch_first_f1,
    lv_touch_next_f1,
    lv_stage_valid,
    lv_stage_set,
    lv_inst_go_f0,
    lv_inst_set_f0,
    lv_inst_tag_f0,
    lv_inst_way_f0,
    lv_fencei
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam BANKS = 2;
  localparam ROWS = LV_IC_SETS / BANKS;
  localparam ROW_W = LV_IC_SET_W - 1;
  localparam WAY_W = 3;
  localparam PLRU_W = LV_IC_WAYS - 1;

  input wire clk;
  input wire rst_n;

  // f0 lookup of the first line and the next line
  input wire lv_look_f0;
  input wire [LV_IC_SET_W-1:0] lv_set_first_f0;
  input wire [LV_IC_SET_W-1:0] lv_set_next_f0;

  // f1 compare
  input wire [LV_PPN_W-1:0] lv_ppn_f1;
  output wire [LV_IC_WAYS-1:0] lv_hit_first_f1;
  output wire [LV_IC_WAYS-1:0] lv_hit_next_f1;

  // f1 replacement update for the lines of a delivered block
  input wire lv_touch_first_f1;
  input wire lv_touch_next_f1;

  // Line to install next, and the f0 install
  input wire lv_stage_valid;
  input wire [LV_IC_SET_W-1:0] lv_stage_set;
  input wire lv_inst_go_f0;
  input wire [LV_IC_SET_W-1:0] lv_inst_set_f0;
  input wire [LV_PPN_W-1:0] lv_inst_tag_f0;
  output wire [WAY_W-1:0] lv_inst_way_f0;

  input wire lv_fencei;

  integer i;

  // ===========================================================================
  // Tree pseudo-LRU
  // ===========================================================================

  // Node 0 is the root and node n has children 2n+1 and 2n+2. A node bit
  // points to the half that holds the next victim.
  function [WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] tree;
    reg top;
    reg mid;
    reg low;
    begin
      top = tree[0];
      mid = tree[1+top];
      low = tree[3+2*top+mid];
      plru_victim = {top, mid, low};
    end
  endfunction

  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_W-1:0] way;
    begin
      plru_touch = tree;
      plru_touch[0] = !way[2];
      plru_touch[1+way[2]] = !way[1];
      plru_touch[3+2*way[2]+way[1]] = !way[0];
    end
  endfunction

  function [WAY_W-1:0] way_encode;
    input [LV_IC_WAYS-1:0] onehot;
    integer k;
    begin
      way_encode = {WAY_W{1'b0}};
      for (k = 0; k < LV_IC_WAYS; k = k + 1) begin
        if (onehot[k]) begin
          way_encode = k[WAY_W-1:0];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Valid bits and replacement state
  // ===========================================================================

  reg [LV_IC_WAYS-1:0] lv_valid_q[0:LV_IC_SETS-1];
  reg [PLRU_W-1:0] lv_plru_q[0:LV_IC_SETS-1];

  // f1 copies of the lookup
  reg [LV_IC_SET_W-1:0] lv_set_first_f1;
  reg [LV_IC_SET_W-1:0] lv_set_next_f1;
  reg [LV_IC_WAYS-1:0] lv_valid_first_f1;
  reg [LV_IC_WAYS-1:0] lv_valid_next_f1;

  // Victim, an invalid way first, found in the cycle before the install
  wire [LV_IC_WAYS-1:0] lv_stage_used;
  reg [WAY_W-1:0] lv_stage_free_way;
  reg [WAY_W-1:0] lv_inst_way_q;

  assign lv_stage_used = lv_valid_q[lv_stage_set];

  always @(*) begin
    lv_stage_free_way = {WAY_W{1'b0}};
    for (i = LV_IC_WAYS - 1; i >= 0; i = i - 1) begin
      if (!lv_stage_used[i]) begin
        lv_stage_free_way = i[WAY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_inst_way_q <= {WAY_W{1'b0}};
    end else if (lv_stage_valid) begin
      lv_inst_way_q <= (&lv_stage_used) ? plru_victim(lv_plru_q[lv_stage_set]) : lv_stage_free_way;
    end
  end

  assign lv_inst_way_f0 = lv_inst_way_q;

  // The install, being the newest use of its set, wins over a hit update of
  // the same set in the same cycle.
  wire [WAY_W-1:0] lv_touch_way_first_f1;
  wire [WAY_W-1:0] lv_touch_way_next_f1;

  assign lv_touch_way_first_f1 = way_encode(lv_hit_first_f1);
  assign lv_touch_way_next_f1  = way_encode(lv_hit_next_f1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LV_IC_SETS; i = i + 1) begin
        lv_valid_q[i] <= {LV_IC_WAYS{1'b0}};
        lv_plru_q[i]  <= {PLRU_W{1'b0}};
      end
      lv_valid_first_f1 <= {LV_IC_WAYS{1'b0}};
      lv_valid_next_f1  <= {LV_IC_WAYS{1'b0}};
      lv_set_first_f1   <= {LV_IC_SET_W{1'b0}};
      lv_set_next_f1    <= {LV_IC_SET_W{1'b0}};
    end else begin

      // Replacement
      if (lv_touch_first_f1) begin
        lv_plru_q[lv_set_first_f1] <= plru_touch(lv_plru_q[lv_set_first_f1], lv_touch_way_first_f1);
      end
      if (lv_touch_next_f1) begin
        lv_plru_q[lv_set_next_f1] <= plru_touch(lv_plru_q[lv_set_next_f1], lv_touch_way_next_f1);
      end
      if (lv_inst_go_f0) begin
        lv_plru_q[lv_inst_set_f0] <= plru_touch(lv_plru_q[lv_inst_set_f0], lv_inst_way_f0);
      end

      // Valid bits
      if (lv_fencei) begin
        for (i = 0; i < LV_IC_SETS; i = i + 1) begin
          lv_valid_q[i] <= {LV_IC_WAYS{1'b0}};
        end
      end else if (lv_inst_go_f0) begin
        lv_valid_q[lv_inst_set_f0][lv_inst_way_f0] <= 1'b1;
      end

      // Lookup copy
      if (lv_fencei) begin
        lv_valid_first_f1 <= {LV_IC_WAYS{1'b0}};
        lv_valid_next_f1  <= {LV_IC_WAYS{1'b0}};
      end else if (lv_look_f0) begin
        lv_valid_first_f1 <= lv_valid_q[lv_set_first_f0];
        lv_valid_next_f1  <= lv_valid_q[lv_set_next_f0];
      end
      if (lv_look_f0) begin
        lv_set_first_f1 <= lv_set_first_f0;
        lv_set_next_f1  <= lv_set_next_f0;
      end
    end
  end

  // ===========================================================================
  // Tag arrays
  // ===========================================================================

  wire [LV_PPN_W-1:0] lv_tag_f1[0:BANKS*LV_IC_WAYS-1];
  wire [ROW_W-1:0] lv_row_even_f0;
  wire [ROW_W-1:0] lv_row_odd_f0;

  assign lv_row_even_f0 = lv_set_first_f0[0] ? lv_set_next_f0[LV_IC_SET_W-1:1] :
      lv_set_first_f0[LV_IC_SET_W-1:1];
  assign lv_row_odd_f0 = lv_set_first_f0[0] ? lv_set_first_f0[LV_IC_SET_W-1:1] :
      lv_set_next_f0[LV_IC_SET_W-1:1];

  genvar bank;
  genvar way;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (way = 0; way < LV_IC_WAYS; way = way + 1) begin : g_way
        wire lv_write_f0;

        assign lv_write_f0 = lv_inst_go_f0 && (lv_inst_set_f0[0] == bank) &&
            (lv_inst_way_f0 == way);

        lv_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(LV_PPN_W)
        ) u_ram (
            .clk(clk),
            .lv_en(lv_write_f0 || (lv_look_f0 && !lv_inst_go_f0)),
            .lv_we(lv_write_f0),
            .lv_addr (lv_write_f0 ? lv_inst_set_f0[LV_IC_SET_W-1:1] :
                      (bank == 0) ? lv_row_even_f0 : lv_row_odd_f0),
            .lv_wdata(lv_inst_tag_f0),
            .lv_rdata(lv_tag_f1[bank*LV_IC_WAYS+way])
        );
      end
    end
  endgenerate

  // ===========================================================================
  // Compare
  // ===========================================================================

  genvar w;
  generate
    for (w = 0; w < LV_IC_WAYS; w = w + 1) begin : g_cmp
      wire [LV_PPN_W-1:0] lv_tag_first_f1;
      wire [LV_PPN_W-1:0] lv_tag_next_f1;

      assign lv_tag_first_f1 = lv_set_first_f1[0] ? lv_tag_f1[LV_IC_WAYS+w] : lv_tag_f1[w];
      assign lv_tag_next_f1 = lv_set_first_f1[0] ? lv_tag_f1[w] : lv_tag_f1[LV_IC_WAYS+w];

      assign lv_hit_first_f1[w] = lv_valid_first_f1[w] && (lv_tag_first_f1 == lv_ppn_f1);
      assign lv_hit_next_f1[w] = lv_valid_next_f1[w] && (lv_tag_next_f1 == lv_ppn_f1);
    end
  endgenerate

endmodule
