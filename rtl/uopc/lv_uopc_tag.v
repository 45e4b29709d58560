// =============================================================================
// lv_uopc_tag.v : tag flops, f0 lookup and replacement
// =============================================================================

module lv_uopc_tag (
    clk,
    rst_n,
    lv_inval,
    lv_look_pc_f0,
    lv_look_asid_f0,
    lv_look_priv_f0,
    lv_look_tail_f0,
    lv_look_set_f0,
    lv_look_hit_f0,
    lv_look_way0_f0,
    lv_look_way1_f0,
    lv_look_two_f0,
    lv_look_end_f0,
    lv_look_strad_f0,
    lv_hit_acc_f0,
    lv_sel_set,
    lv_sel_key,
    lv_sel_range,
    lv_sel_skip,
    lv_sel_way0,
    lv_sel_way1,
    lv_tw_en,
    lv_tw_set,
    lv_tw_way,
    lv_tw_key,
    lv_tw_info
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_uopc.vh"

  localparam SET_W = LV_UC_SET_W;
  localparam WAY_W = LV_UC_WAY_W;
  localparam WAYS = LV_UC_WAYS;
  localparam KEY_W = LV_UC_KEY_W;
  localparam INFO_W = LV_UC_INFO_W;
  localparam RANGE_W = LV_FB_END_W;

  input wire clk;
  input wire rst_n;
  input wire lv_inval;

  // f0 lookup, bit 0 of the PC is zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_look_pc_f0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LV_ASID_W-1:0] lv_look_asid_f0;
  input wire [LV_PRIV_W-1:0] lv_look_priv_f0;
  input wire lv_look_tail_f0;
  output wire [SET_W-1:0] lv_look_set_f0;
  output wire lv_look_hit_f0;
  output reg [WAY_W-1:0] lv_look_way0_f0;
  output reg [WAY_W-1:0] lv_look_way1_f0;
  output wire lv_look_two_f0;
  output wire [LV_FB_END_W-1:0] lv_look_end_f0;
  output wire lv_look_strad_f0;
  input wire lv_hit_acc_f0;

  // Way choice of the build head in SELECT
  input wire [SET_W-1:0] lv_sel_set;
  input wire [KEY_W-2:0] lv_sel_key;
  input wire [RANGE_W-1:0] lv_sel_range;
  output wire lv_sel_skip;
  output wire [WAY_W-1:0] lv_sel_way0;
  output wire [WAY_W-1:0] lv_sel_way1;

  // Line write, applied at the end of its data write
  input wire lv_tw_en;
  input wire [SET_W-1:0] lv_tw_set;
  input wire [WAY_W-1:0] lv_tw_way;
  input wire [KEY_W-1:0] lv_tw_key;
  input wire [INFO_W-1:0] lv_tw_info;

  // ===========================================================================
  // Tag, valid, line information and pseudo-LRU flops
  // ===========================================================================

  // One entry per set holds the eight ways, so every read is indexed by the
  // set alone
  reg [WAYS*KEY_W-1:0] lv_key_q[0:LV_UC_SETS-1];
  reg [WAYS*INFO_W-1:0] lv_info_q[0:LV_UC_SETS-1];
  reg [WAYS-1:0] lv_valid_q[0:LV_UC_SETS-1];
  reg [LV_UC_PLRU_W-1:0] lv_plru_q[0:LV_UC_SETS-1];

  integer s;
  integer w;
  always @(posedge clk) begin
    for (s = 0; s < LV_UC_SETS; s = s + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (lv_tw_en && (lv_tw_set == s[SET_W-1:0]) && (lv_tw_way == w[WAY_W-1:0])) begin
          lv_key_q[s][w*KEY_W+:KEY_W]    <= lv_tw_key;
          lv_info_q[s][w*INFO_W+:INFO_W] <= lv_tw_info;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < LV_UC_SETS; s = s + 1) begin
        lv_valid_q[s] <= {WAYS{1'b0}};
      end
    end else if (lv_inval) begin
      for (s = 0; s < LV_UC_SETS; s = s + 1) begin
        lv_valid_q[s] <= {WAYS{1'b0}};
      end
    end else begin
      for (s = 0; s < LV_UC_SETS; s = s + 1) begin
        for (w = 0; w < WAYS; w = w + 1) begin
          if (lv_tw_en && (lv_tw_set == s[SET_W-1:0]) && (lv_tw_way == w[WAY_W-1:0])) begin
            lv_valid_q[s][w] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Tree pseudo-LRU
  // ===========================================================================

  // Bit 0 is the root, bits 1 and 2 choose within ways 0 to 3 and 4 to 7, and
  // bits 3 to 6 choose within the pairs. A set bit points to the upper half.
  function [LV_UC_PLRU_W-1:0] plru_touch;
    input [LV_UC_PLRU_W-1:0] bits;
    input [WAY_W-1:0] way;
    begin
      plru_touch = bits;
      plru_touch[0] = !way[2];
      plru_touch[1+way[2]] = !way[1];
      plru_touch[3+way[2:1]] = !way[0];
    end
  endfunction

  function [WAY_W-1:0] plru_victim;
    input [LV_UC_PLRU_W-1:0] bits;
    reg hi;
    reg mid;
    begin
      hi = bits[0];
      mid = hi ? bits[2] : bits[1];
      plru_victim = {hi, mid, bits[3+{hi, mid}]};
    end
  endfunction

  // ===========================================================================
  // f0 lookup
  // ===========================================================================

  assign lv_look_set_f0 = lv_look_pc_f0[LV_UC_SET_A_LO+:SET_W] ^
      {1'b0, lv_look_pc_f0[LV_UC_SET_B_LO+:LV_UC_SET_B_W]} ^ lv_look_pc_f0[LV_UC_SET_C_LO+:SET_W];

  // Every key field but the part bit
  wire [KEY_W-2:0] lv_look_key_f0 = {
    lv_look_pc_f0[LV_UC_VA_HI_LO+:LV_UC_VA_HI_W],
    lv_look_pc_f0[LV_UC_VA_LO_LO+:LV_UC_VA_LO_W],
    lv_look_asid_f0,
    lv_look_priv_f0,
    lv_look_tail_f0
  };

  // The way that the build writes in this cycle changes at the edge, so it
  // takes part in no hit
  wire [WAYS*KEY_W-1:0] lv_lkey_f0 = lv_key_q[lv_look_set_f0];
  wire [WAYS*INFO_W-1:0] lv_linfo_f0 = lv_info_q[lv_look_set_f0];
  wire [WAYS-1:0] lv_lvalid_f0 = lv_valid_q[lv_look_set_f0];
  reg [WAYS-1:0] lv_m0_f0;
  reg [WAYS-1:0] lv_m1_f0;
  reg [INFO_W-1:0] lv_info_f0;
  always @(*) begin
    lv_info_f0 = {INFO_W{1'b0}};
    lv_look_way0_f0 = {WAY_W{1'b0}};
    lv_look_way1_f0 = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin : way_cmp
      reg same;
      reg busy;
      same = lv_lvalid_f0[w] && (lv_lkey_f0[w*KEY_W+1+:KEY_W-1] == lv_look_key_f0);
      busy = lv_tw_en && (lv_tw_set == lv_look_set_f0) && (lv_tw_way == w[WAY_W-1:0]);
      lv_m0_f0[w] = same && !busy && (lv_lkey_f0[w*KEY_W+LV_UC_KEY_PART] == 1'b0);
      lv_m1_f0[w] = same && !busy && (lv_lkey_f0[w*KEY_W+LV_UC_KEY_PART] == 1'b1);
      lv_info_f0 = lv_info_f0 | ({INFO_W{lv_m0_f0[w]}} & lv_linfo_f0[w*INFO_W+:INFO_W]);
      lv_look_way0_f0 = lv_look_way0_f0 | ({WAY_W{lv_m0_f0[w]}} & w[WAY_W-1:0]);
      lv_look_way1_f0 = lv_look_way1_f0 | ({WAY_W{lv_m1_f0[w]}} & w[WAY_W-1:0]);
    end
  end

  assign lv_look_two_f0   = lv_info_f0[LV_UC_INFO_TWO];
  assign lv_look_end_f0   = lv_info_f0[LV_UC_INFO_END_LO+:LV_FB_END_W];
  assign lv_look_strad_f0 = lv_info_f0[LV_UC_INFO_STRAD];
  assign lv_look_hit_f0   = (|lv_m0_f0) && (!lv_look_two_f0 || (|lv_m1_f0));

  // ===========================================================================
  // Way choice for a build
  // ===========================================================================

  wire [WAYS*KEY_W-1:0] lv_skey = lv_key_q[lv_sel_set];
  wire [WAYS*INFO_W-1:0] lv_sinfo_all = lv_info_q[lv_sel_set];
  wire [WAYS-1:0] lv_svalid = lv_valid_q[lv_sel_set];
  reg [WAYS-1:0] lv_s0;
  reg [WAYS-1:0] lv_s1;
  reg [WAYS-1:0] lv_sinv;
  reg [INFO_W-1:0] lv_sinfo;
  reg [WAY_W-1:0] lv_sway0_old;
  reg [WAY_W-1:0] lv_sway1_old;
  always @(*) begin
    lv_sinfo = {INFO_W{1'b0}};
    lv_sway0_old = {WAY_W{1'b0}};
    lv_sway1_old = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin : way_sel
      reg same;
      same = lv_svalid[w] && (lv_skey[w*KEY_W+1+:KEY_W-1] == lv_sel_key);
      lv_s0[w] = same && (lv_skey[w*KEY_W+LV_UC_KEY_PART] == 1'b0);
      lv_s1[w] = same && (lv_skey[w*KEY_W+LV_UC_KEY_PART] == 1'b1);
      lv_sinv[w] = !lv_svalid[w];
      lv_sinfo = lv_sinfo | ({INFO_W{lv_s0[w]}} & lv_sinfo_all[w*INFO_W+:INFO_W]);
      lv_sway0_old = lv_sway0_old | ({WAY_W{lv_s0[w]}} & w[WAY_W-1:0]);
      lv_sway1_old = lv_sway1_old | ({WAY_W{lv_s1[w]}} & w[WAY_W-1:0]);
    end
  end

  function [WAY_W-1:0] lowest;
    input [WAYS-1:0] bits;
    integer n;
    begin
      lowest = {WAY_W{1'b0}};
      for (n = WAYS - 1; n >= 0; n = n - 1) begin
        if (bits[n]) begin
          lowest = n[WAY_W-1:0];
        end
      end
    end
  endfunction

  wire [RANGE_W-1:0] lv_old_range = lv_sinfo[LV_UC_INFO_END_LO+:LV_FB_END_W] +
      {{(RANGE_W - 1) {1'b0}}, lv_sinfo[LV_UC_INFO_STRAD]};
  wire lv_old0 = |lv_s0;
  wire lv_old1 = |lv_s1;
  wire [WAY_W-1:0] lv_victim = plru_victim(lv_plru_q[lv_sel_set]);

  // A new part 0 avoids the way of a valid part 1 of the same key, which
  // part 1 then reuses
  wire [WAYS-1:0] lv_avoid1 = lv_old1 ? (8'd1 << lv_sway1_old) : {WAYS{1'b0}};
  wire [WAY_W-1:0] lv_new0 = (|lv_sinv) ? lowest(
      lv_sinv
  ) : (lv_old1 && (lv_victim == lv_sway1_old)) ? (lv_victim ^ 3'd1) : lv_victim;
  wire [WAY_W-1:0] lv_way0 = lv_old0 ? lv_sway0_old : lv_new0;

  wire [WAYS-1:0] lv_inv1 = lv_sinv & ~(8'd1 << lv_way0) & ~lv_avoid1;
  wire [WAY_W-1:0] lv_new1 = (|lv_inv1) ? lowest(
      lv_inv1
  ) : (lv_victim == lv_way0) ? (lv_victim ^ 3'd1) : lv_victim;

  assign lv_sel_skip = lv_old0 && (lv_old_range >= lv_sel_range);
  assign lv_sel_way0 = lv_way0;
  assign lv_sel_way1 = lv_old1 ? lv_sway1_old : lv_new1;

  // ===========================================================================
  // Pseudo-LRU update
  // ===========================================================================

  // A write and a hit in one set apply the write alone. A hit marks part 1
  // and then part 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < LV_UC_SETS; s = s + 1) begin
        lv_plru_q[s] <= {LV_UC_PLRU_W{1'b0}};
      end
    end else begin
      if (lv_hit_acc_f0 && !(lv_tw_en && (lv_tw_set == lv_look_set_f0))) begin
        lv_plru_q[lv_look_set_f0] <= plru_touch(
            lv_look_two_f0 ? plru_touch(
                lv_plru_q[lv_look_set_f0], lv_look_way1_f0
            ) : lv_plru_q[lv_look_set_f0],
            lv_look_way0_f0
        );
      end
      if (lv_tw_en) begin
        lv_plru_q[lv_tw_set] <= plru_touch(lv_plru_q[lv_tw_set], lv_tw_way);
      end
    end
  end

endmodule
