// =============================================================================
// lv_bpd_sel.v : provider selection and p2 direction
// =============================================================================

module lv_bpd_sel (
    clk,
    lv_thit_p1,
    lv_tctr_p1,
    lv_tu_p1,
    lv_bim_taken_p1,
    lv_use_alt_p1,
    lv_loop_use_p1,
    lv_loop_dir_p1,
    lv_final_p2,
    lv_slot_meta_p2
);

  // Shared constants, of which each module uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TCTR_W = LV_TAGE_CTR_W;
  localparam PROV_W = 4;
  localparam SLOT_META_W = 32;
  localparam SF_CTR_LO = PROV_W;
  localparam SF_ALT = SF_CTR_LO + TCTR_W;
  localparam SF_U_LO = SF_ALT + 1;
  localparam SF_TAGE = SF_U_LO + LV_TAGE_MAX;
  localparam SF_LOOP_USE = SF_TAGE + 1;
  localparam SF_LOOP_DIR = SF_LOOP_USE + 1;
  localparam SF_USED_W = SF_LOOP_DIR + 1;

  localparam [TCTR_W-1:0] TCTR_WEAK_T = 3'b000;
  localparam [TCTR_W-1:0] TCTR_WEAK_N = 3'b111;

  input wire clk;
  input wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_thit_p1;
  input wire [LV_TAGE_MAX*LV_FB_SLOTS*TCTR_W-1:0] lv_tctr_p1;
  input wire [LV_TAGE_MAX*LV_FB_SLOTS-1:0] lv_tu_p1;
  input wire [LV_FB_SLOTS-1:0] lv_bim_taken_p1;
  input wire lv_use_alt_p1;
  input wire [LV_FB_SLOTS-1:0] lv_loop_use_p1;
  input wire [LV_FB_SLOTS-1:0] lv_loop_dir_p1;
  output reg [LV_FB_SLOTS-1:0] lv_final_p2;
  output reg [SLOT_META_W*LV_FB_SLOTS-1:0] lv_slot_meta_p2;

  integer slot;
  integer comp;

  // ===========================================================================
  // Provider and alternate in p1
  // ===========================================================================

  // The whole selection is done behind the tag compares in p1, so that the
  // p2 direction leaves from a register and the FTQ's p2 override path
  // starts at a flop.
  reg [LV_TAGE_MAX-1:0] lv_hit_s;
  reg [LV_TAGE_MAX-1:0] lv_dir_s;
  reg [LV_TAGE_MAX-1:0] lv_new_s;
  reg [LV_TAGE_MAX-1:0] lv_prov_oh;
  reg [LV_TAGE_MAX-1:0] lv_alt_oh;
  reg [LV_TAGE_MAX-1:0] lv_seen;
  reg [TCTR_W-1:0] lv_ctr_s[0:LV_TAGE_MAX-1];
  reg [PROV_W-1:0] lv_prov_p1[0:LV_FB_SLOTS-1];
  reg [TCTR_W-1:0] lv_pctr_p1[0:LV_FB_SLOTS-1];
  reg [LV_TAGE_MAX-1:0] lv_u_p1[0:LV_FB_SLOTS-1];
  reg [LV_FB_SLOTS-1:0] lv_alt_p1;
  reg [LV_FB_SLOTS-1:0] lv_tage_p1;
  reg lv_pdir;
  reg lv_pnew;

  always @(*) begin
    for (slot = 0; slot < LV_FB_SLOTS; slot = slot + 1) begin
      for (comp = 0; comp < LV_TAGE_MAX; comp = comp + 1) begin
        lv_hit_s[comp] = lv_thit_p1[comp*LV_FB_SLOTS+slot];
        lv_ctr_s[comp] = lv_tctr_p1[(comp*LV_FB_SLOTS+slot)*TCTR_W+:TCTR_W];
        lv_u_p1[slot][comp] = lv_tu_p1[comp*LV_FB_SLOTS+slot];
        lv_dir_s[comp] = !lv_ctr_s[comp][TCTR_W-1];
        lv_new_s[comp] = ((lv_ctr_s[comp] == TCTR_WEAK_T) || (lv_ctr_s[comp] == TCTR_WEAK_N)) &&
            !lv_u_p1[slot][comp];
      end

      // Provider and alternate, highest hits first
      lv_seen = {LV_TAGE_MAX{1'b0}};
      lv_prov_oh = {LV_TAGE_MAX{1'b0}};
      lv_alt_oh = {LV_TAGE_MAX{1'b0}};
      lv_prov_p1[slot] = {PROV_W{1'b0}};
      lv_pctr_p1[slot] = {TCTR_W{1'b0}};
      for (comp = LV_TAGE_MAX - 1; comp >= 0; comp = comp - 1) begin
        if (lv_hit_s[comp]) begin
          if (lv_seen == {LV_TAGE_MAX{1'b0}}) begin
            lv_prov_oh[comp] = 1'b1;
            lv_prov_p1[slot] = comp[PROV_W-1:0] + 1'b1;
            lv_pctr_p1[slot] = lv_ctr_s[comp];
          end else if (lv_alt_oh == {LV_TAGE_MAX{1'b0}}) begin
            lv_alt_oh[comp] = 1'b1;
          end
          lv_seen[comp] = 1'b1;
        end
      end

      lv_pdir = |(lv_prov_oh & lv_dir_s);
      lv_pnew = |(lv_prov_oh & lv_new_s);
      lv_alt_p1[slot] = (lv_alt_oh == {LV_TAGE_MAX{1'b0}}) ? lv_bim_taken_p1[slot] :
          |(lv_alt_oh & lv_dir_s);
      if (lv_prov_oh == {LV_TAGE_MAX{1'b0}}) begin
        lv_tage_p1[slot] = lv_bim_taken_p1[slot];
      end else if (lv_pnew && lv_use_alt_p1) begin
        lv_tage_p1[slot] = lv_alt_p1[slot];
      end else begin
        lv_tage_p1[slot] = lv_pdir;
      end
    end
  end

  // ===========================================================================
  // p2 outputs and meta-data, from registers
  // ===========================================================================

  integer meta_slot;

  always @(posedge clk) begin
    lv_final_p2 <= (lv_loop_use_p1 & lv_loop_dir_p1) | (~lv_loop_use_p1 & lv_tage_p1);
    for (meta_slot = 0; meta_slot < LV_FB_SLOTS; meta_slot = meta_slot + 1) begin
      lv_slot_meta_p2[meta_slot*SLOT_META_W+:SLOT_META_W] <= {
        {(SLOT_META_W - SF_USED_W) {1'b0}},
        lv_loop_dir_p1[meta_slot],
        lv_loop_use_p1[meta_slot],
        lv_tage_p1[meta_slot],
        lv_u_p1[meta_slot],
        lv_alt_p1[meta_slot],
        lv_pctr_p1[meta_slot],
        lv_prov_p1[meta_slot]
      };
    end
  end

endmodule
