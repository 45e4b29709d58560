// =============================================================================
// lv_tlm_pred.sv : predication-table observation for the model
// =============================================================================

`default_nettype none

// Bound into lv_fe_top, so u_pred resolves upwards to the lv_pred instance
module lv_tlm_pred_obs (
    input logic clk
);

  import "DPI-C" function void lv_tlm_pred_attach();

  import "DPI-C" function void lv_tlm_pred(
    input bit     wr_valid,
    input longint wr_pc,
    input int     wr_type,
    input bit     wr_backward,
    input longint wr_target,
    input longint wr_reconv,
    input int     wr_size,
    input bit     trn_valid,
    input longint trn_pc,
    input int     trn_slot,
    input int     trn_cond,
    input int     trn_taken,
    input int     trn_meta,
    input bit     new_valid,
    input int     new_entry,
    input bit     inv_valid,
    input int     inv_entry,
    input bit     flush_avoid,
    input int     write_mask,
    input int     learn_mask,
    input int     lfsr,
    input int     repl,
    input int     tq_head,
    input int     r2_tq_new,
    input longint r2_tq_idx
  );

  import "DPI-C" function void lv_tlm_pred_entry(
    input int     index,
    input bit     valid,
    input longint pc,
    input longint target,
    input longint reconv,
    input int     kind,
    input bit     backward,
    input int     size,
    input int     conf
  );

  // Table entries as last passed. The model keeps the last values it was
  // given, so an entry is passed again only when it changes.
  typedef struct packed {
    bit     valid;
    longint pc;
    longint target;
    longint reconv;
    int     kind;
    bit     backward;
    int     size;
    int     conf;
  } lv_entry_t;

  lv_entry_t lv_entry_sent  [32];
  bit        lv_entry_primed;

  initial lv_tlm_pred_attach();

  always @(posedge clk) begin
    lv_tlm_pred(u_pred.lv_conv_wr_valid, u_pred.lv_conv_wr_pc, int'(u_pred.lv_conv_wr_type),
                u_pred.lv_conv_wr_backward, u_pred.lv_conv_wr_target, u_pred.lv_conv_wr_reconv,
                int'(u_pred.lv_conv_wr_size), u_pred.lv_pred_trn_valid, u_pred.lv_pred_trn_pc,
                int'(u_pred.lv_pred_trn_slot), int'(u_pred.lv_pred_trn_cond),
                int'(u_pred.lv_pred_trn_taken), int'(u_pred.lv_pred_trn_meta),
                u_pred.lv_pred_new_valid, int'(u_pred.lv_pred_new_entry), u_pred.lv_pred_inv_valid,
                int'(u_pred.lv_pred_inv_entry), u_pred.lv_pred_flush_avoid,
                int'(u_pred.u_table.lv_obs_mask_q), int'(u_pred.u_table.lv_obs_learn_q),
                int'(u_pred.u_table.lv_lfsr_q), int'(u_pred.u_table.lv_repl_q),
                int'(u_pred.lv_tq_head), int'(u_pred.lv_r2_tq_new), longint'(u_pred.lv_r2_tq_idx));
    for (int index = 0; index < 32; index++) begin
      lv_entry_t entry;
      entry.valid    = u_pred.u_table.lv_tab_valid_q[index];
      entry.pc       = longint'({u_pred.u_table.lv_tab_pc_q[index], 1'b0});
      entry.target   = longint'({u_pred.u_table.lv_tab_target_q[index], 1'b0});
      entry.reconv   = longint'({u_pred.u_table.lv_tab_reconv_q[index], 1'b0});
      entry.kind     = int'(u_pred.u_table.lv_tab_type_q[index]);
      entry.backward = u_pred.u_table.lv_tab_back_q[index];
      entry.size     = int'(u_pred.u_table.lv_tab_size_q[index]);
      entry.conf     = int'(u_pred.u_table.lv_tab_conf_q[index]);
      if (!lv_entry_primed || entry != lv_entry_sent[index]) begin
        lv_tlm_pred_entry(index, entry.valid, entry.pc, entry.target, entry.reconv, entry.kind,
                          entry.backward, entry.size, entry.conf);
        lv_entry_sent[index] = entry;
      end
    end
    lv_entry_primed = 1'b1;
  end

endmodule

bind lv_fe_top lv_tlm_pred_obs u_lv_tlm_pred_obs (.clk(clk));

`default_nettype wire
