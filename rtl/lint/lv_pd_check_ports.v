// =============================================================================
// lv_pd_check_ports.v : predecode check port list for lint only
// =============================================================================

/* verilator lint_off DECLFILENAME */
module lv_pd_check (
    lv_pdc_pc,
    lv_pdc_start,
    lv_pdc_open,
    lv_pdc_rvc,
    lv_pdc_cfi,
    lv_pdc_enc,
    lv_pdc_end,
    lv_pdc_taken,
    lv_pdc_tslot,
    lv_pdc_target,
    lv_pdc_slot,
    lv_pdc_subst,
    lv_pdc_adopt,
    lv_pdc_adopt_lo,
    lv_pdc_adopt_hi,
    lv_pdc_reconv,
    lv_pdc_other,
    lv_pdc_valid,
    lv_pdc_report,
    lv_pdc_keep,
    lv_pdc_off,
    lv_pdc_rep_rvc,
    lv_pdc_rep_cfi,
    lv_pdc_rep_target,
    lv_pdc_jumper,
    lv_pdc_br_slot,
    lv_pdc_pred_taken,
    lv_pdc_redirect_taken,
    lv_pdc_redirect_target,
    lv_pdc_bad_target
);

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] lv_pdc_pc;
  input wire [15:0] lv_pdc_start;
  input wire [15:0] lv_pdc_open;
  input wire [15:0] lv_pdc_rvc;
  input wire [47:0] lv_pdc_cfi;
  input wire [1023:0] lv_pdc_enc;
  input wire [4:0] lv_pdc_end;
  input wire lv_pdc_taken;
  input wire lv_pdc_tslot;
  input wire [63:0] lv_pdc_target;
  input wire [17:0] lv_pdc_slot;
  input wire lv_pdc_subst;
  input wire lv_pdc_adopt;
  input wire [4:0] lv_pdc_adopt_lo;
  input wire [4:0] lv_pdc_adopt_hi;
  input wire [63:0] lv_pdc_reconv;
  input wire [63:0] lv_pdc_other;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire lv_pdc_valid;
  output wire [15:0] lv_pdc_report;
  output wire [15:0] lv_pdc_keep;
  output wire [3:0] lv_pdc_off;
  output wire lv_pdc_rep_rvc;
  output wire [2:0] lv_pdc_rep_cfi;
  output wire [63:0] lv_pdc_rep_target;
  output wire [15:0] lv_pdc_jumper;
  output wire [31:0] lv_pdc_br_slot;
  output wire [15:0] lv_pdc_pred_taken;
  output wire [15:0] lv_pdc_redirect_taken;
  output wire [1023:0] lv_pdc_redirect_target;
  output wire lv_pdc_bad_target;

  // Ports only, so that the users lint before the module lands
  assign lv_pdc_valid           = 1'b0;
  assign lv_pdc_report          = 16'd0;
  assign lv_pdc_keep            = 16'd0;
  assign lv_pdc_off             = 4'd0;
  assign lv_pdc_rep_rvc         = 1'b0;
  assign lv_pdc_rep_cfi         = 3'd0;
  assign lv_pdc_rep_target      = 64'd0;
  assign lv_pdc_jumper          = 16'd0;
  assign lv_pdc_br_slot         = 32'd0;
  assign lv_pdc_pred_taken      = 16'd0;
  assign lv_pdc_redirect_taken  = 16'd0;
  assign lv_pdc_redirect_target = 1024'd0;
  assign lv_pdc_bad_target      = 1'b0;

endmodule
