// =============================================================================
// lv_itlb_array.v : 64-entry fully associative translation array
// =============================================================================

module lv_itlb_array (
    clk,
    rst_n,
    lv_lk_vpn_f0,
    lv_lk_asid_f0,
    lv_lk_hit_f0,
    lv_lk_ppn_f0,
    lv_lk_level_f0,
    lv_lk_user_f0,
    lv_lk_exec_f0,
    lv_lk_accessed_f0,
    lv_sf_valid,
    lv_sf_vpn_valid,
    lv_sf_vpn,
    lv_sf_asid_valid,
    lv_sf_asid,
    lv_fill_valid,
    lv_fill_vpn,
    lv_fill_asid,
    lv_fill_global,
    lv_fill_level,
    lv_fill_ppn,
    lv_fill_user,
    lv_fill_exec,
    lv_fill_accessed
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LVL_W = 2;
  localparam VPN_PART_W = 9;

  input wire clk;
  input wire rst_n;

  // Lookup
  input wire [LV_VPN_W-1:0] lv_lk_vpn_f0;
  input wire [LV_ASID_W-1:0] lv_lk_asid_f0;
  output wire lv_lk_hit_f0;
  output wire [LV_PPN_W-1:0] lv_lk_ppn_f0;
  output wire [LVL_W-1:0] lv_lk_level_f0;
  output wire lv_lk_user_f0;
  output wire lv_lk_exec_f0;
  output wire lv_lk_accessed_f0;

  // SFENCE.VMA
  input wire lv_sf_valid;
  input wire lv_sf_vpn_valid;
  input wire [LV_VPN_W-1:0] lv_sf_vpn;
  input wire lv_sf_asid_valid;
  input wire [LV_ASID_W-1:0] lv_sf_asid;

  // Fill
  input wire lv_fill_valid;
  input wire [LV_VPN_W-1:0] lv_fill_vpn;
  input wire [LV_ASID_W-1:0] lv_fill_asid;
  input wire lv_fill_global;
  input wire [LVL_W-1:0] lv_fill_level;
  input wire [LV_PPN_W-1:0] lv_fill_ppn;
  input wire lv_fill_user;
  input wire lv_fill_exec;
  input wire lv_fill_accessed;

  // ===========================================================================
  // Entries
  // ===========================================================================

  reg [LV_ITLB_N-1:0] lv_ent_valid_q;
  reg [LV_ITLB_IDX_W-1:0] lv_fill_ptr_q;
  reg [LV_VPN_W-1:0] lv_ent_vpn_q[0:LV_ITLB_N-1];
  reg [LV_ASID_W-1:0] lv_ent_asid_q[0:LV_ITLB_N-1];
  reg lv_ent_global_q[0:LV_ITLB_N-1];
  reg [LVL_W-1:0] lv_ent_level_q[0:LV_ITLB_N-1];
  reg [LV_PPN_W-1:0] lv_ent_ppn_q[0:LV_ITLB_N-1];
  reg lv_ent_user_q[0:LV_ITLB_N-1];
  reg lv_ent_exec_q[0:LV_ITLB_N-1];
  reg lv_ent_accessed_q[0:LV_ITLB_N-1];

  // VPN bits compared for a page of each level
  function [LV_VPN_W-1:0] vpn_mask;
    input [LVL_W-1:0] level;
    begin
      vpn_mask = {LV_VPN_W{1'b1}} << (VPN_PART_W * level);
    end
  endfunction

  // ===========================================================================
  // Lookup and SFENCE match
  // ===========================================================================

  reg [LV_ITLB_N-1:0] lv_lk_match_f0;
  reg [LV_ITLB_N-1:0] lv_sf_match;
  reg [LV_PPN_W-1:0] lv_lk_ppn_sel_f0;
  reg [LVL_W-1:0] lv_lk_level_sel_f0;
  reg lv_lk_user_sel_f0;
  reg lv_lk_exec_sel_f0;
  reg lv_lk_accessed_sel_f0;
  reg [LV_VPN_W-1:0] lv_mask;
  integer i;

  // A fill never duplicates a page, so the match vector is one-hot
  always @(*) begin
    lv_lk_ppn_sel_f0      = {LV_PPN_W{1'b0}};
    lv_lk_level_sel_f0    = {LVL_W{1'b0}};
    lv_lk_user_sel_f0     = 1'b0;
    lv_lk_exec_sel_f0     = 1'b0;
    lv_lk_accessed_sel_f0 = 1'b0;
    for (i = 0; i < LV_ITLB_N; i = i + 1) begin
      lv_mask = vpn_mask(lv_ent_level_q[i]);
      lv_lk_match_f0[i] = lv_ent_valid_q[i] &&
          (((lv_ent_vpn_q[i] ^ lv_lk_vpn_f0) & lv_mask) == {LV_VPN_W{1'b0}}) &&
          (lv_ent_global_q[i] || (lv_ent_asid_q[i] == lv_lk_asid_f0));
      lv_sf_match[i] = lv_ent_valid_q[i] &&
          (!lv_sf_vpn_valid ||
           (((lv_ent_vpn_q[i] ^ lv_sf_vpn) & lv_mask) == {LV_VPN_W{1'b0}})) &&
          (!lv_sf_asid_valid || (!lv_ent_global_q[i] && (lv_ent_asid_q[i] == lv_sf_asid)));

      lv_lk_ppn_sel_f0 = lv_lk_ppn_sel_f0 | ({LV_PPN_W{lv_lk_match_f0[i]}} & lv_ent_ppn_q[i]);
      lv_lk_level_sel_f0 = lv_lk_level_sel_f0 | ({LVL_W{lv_lk_match_f0[i]}} & lv_ent_level_q[i]);
      lv_lk_user_sel_f0 = lv_lk_user_sel_f0 | (lv_lk_match_f0[i] && lv_ent_user_q[i]);
      lv_lk_exec_sel_f0 = lv_lk_exec_sel_f0 | (lv_lk_match_f0[i] && lv_ent_exec_q[i]);
      lv_lk_accessed_sel_f0 = lv_lk_accessed_sel_f0 | (lv_lk_match_f0[i] && lv_ent_accessed_q[i]);
    end
  end

  assign lv_lk_hit_f0      = |lv_lk_match_f0;
  assign lv_lk_ppn_f0      = lv_lk_ppn_sel_f0;
  assign lv_lk_level_f0    = lv_lk_level_sel_f0;
  assign lv_lk_user_f0     = lv_lk_user_sel_f0;
  assign lv_lk_exec_f0     = lv_lk_exec_sel_f0;
  assign lv_lk_accessed_f0 = lv_lk_accessed_sel_f0;

  // ===========================================================================
  // Fill entry choice
  // ===========================================================================

  reg lv_free_any;
  reg [LV_ITLB_IDX_W-1:0] lv_free_idx;
  wire [LV_ITLB_IDX_W-1:0] lv_fill_idx;

  always @(*) begin
    lv_free_any = 1'b0;
    lv_free_idx = {LV_ITLB_IDX_W{1'b0}};
    for (i = LV_ITLB_N - 1; i >= 0; i = i - 1) begin
      if (!lv_ent_valid_q[i]) begin
        lv_free_any = 1'b1;
        lv_free_idx = i[LV_ITLB_IDX_W-1:0];
      end
    end
  end

  assign lv_fill_idx = lv_free_any ? lv_free_idx : lv_fill_ptr_q;

  // ===========================================================================
  // State update
  // ===========================================================================

  // The walk response that would fill in an SFENCE cycle is dropped by the
  // control, so a fill and an invalidation never meet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_ent_valid_q <= {LV_ITLB_N{1'b0}};
      lv_fill_ptr_q  <= {LV_ITLB_IDX_W{1'b0}};
    end else begin
      if (lv_sf_valid) begin
        lv_ent_valid_q <= lv_ent_valid_q & ~lv_sf_match;
      end else if (lv_fill_valid) begin
        lv_ent_valid_q[lv_fill_idx] <= 1'b1;
      end

      if (lv_fill_valid && !lv_sf_valid && !lv_free_any) begin
        lv_fill_ptr_q <= lv_fill_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lv_fill_valid && !lv_sf_valid) begin
      lv_ent_vpn_q[lv_fill_idx]      <= lv_fill_vpn;
      lv_ent_asid_q[lv_fill_idx]     <= lv_fill_asid;
      lv_ent_global_q[lv_fill_idx]   <= lv_fill_global;
      lv_ent_level_q[lv_fill_idx]    <= lv_fill_level;
      lv_ent_ppn_q[lv_fill_idx]      <= lv_fill_ppn;
      lv_ent_user_q[lv_fill_idx]     <= lv_fill_user;
      lv_ent_exec_q[lv_fill_idx]     <= lv_fill_exec;
      lv_ent_accessed_q[lv_fill_idx] <= lv_fill_accessed;
    end
  end

endmodule
