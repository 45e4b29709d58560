// =============================================================================
// lv_flag_chk.sv : fetch-side guard flags seen by decode
// =============================================================================

`default_nettype none

module lv_flag_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  5:0] lv_valid_de,
    input logic [383:0] lv_pc_de,
    input logic [191:0] lv_insn_de,
    input logic [  5:0] lv_rguard_de_q,
    input logic [ 17:0] lv_cfi_de,
    input logic [  5:0] lv_fault_de,
    input logic [  5:0] lv_guard_de,
    input logic [ 29:0] lv_rentry_de_q,
    input logic [  4:0] lv_desc_entry_q,
    input logic         lv_load_de,
    input logic         lv_flush_all,
    input logic [  5:0] lv_gflag_ib,
    input logic         lv_rd_miss_ib
);

  localparam CFI_BR = 3'd1;

  // Decode marks a flagged non-branch as no region without waiting, which is
  // safe only while fetch never flags one. A slot with a fetch fault is left
  // out, because its trap or an older flush always follows.
  genvar slot;
  generate
    for (slot = 0; slot < 6; slot = slot + 1) begin : g_slot
      a_guard_br :
      assert property (@(posedge clk) disable iff (!rst_n)
          lv_valid_de[slot] && lv_rguard_de_q[slot] && !lv_fault_de[slot] |->
          lv_cfi_de[slot*3+:3] == CFI_BR)
      else
        $error(
            "guard flag on slot %0d, PC %h word %h, control-flow type %0d",
            slot,
            $sampled(lv_pc_de[slot*64+:64]),
            $sampled(lv_insn_de[slot*32+:32]),
            $sampled(lv_cfi_de[slot*3+:3])
        );
    end
  endgenerate

  // The descriptor read in ib belongs to the guard that de finds
  logic [4:0] lv_guard_entry;

  always_comb begin
    lv_guard_entry = '0;
    for (int s = 5; s >= 0; s--) begin
      if (lv_guard_de[s]) lv_guard_entry = lv_rentry_de_q[s*5+:5];
    end
  end

  a_desc_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      |lv_guard_de |-> lv_desc_entry_q == lv_guard_entry)
  else
    $error(
        "descriptor of entry %0d, guard of entry %0d",
        $sampled(lv_desc_entry_q),
        $sampled(lv_guard_entry)
    );

  // The aligner's registered read entry is that of the guard decode takes
  logic lv_miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lv_miss_q <= 1'b0;
    else if (lv_load_de && !lv_flush_all && (|lv_gflag_ib)) lv_miss_q <= lv_rd_miss_ib;
  end

  a_read_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      |lv_guard_de |-> !lv_miss_q)
  else $error("descriptor read for another entry than guard entry %0d", $sampled(lv_guard_entry));

endmodule

bind lv_dec_rgn lv_flag_chk u_lv_flag_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lv_valid_de    (lv_valid_de),
    .lv_pc_de       (lv_pc_de),
    .lv_insn_de     (lv_insn_de),
    .lv_rguard_de_q (lv_rguard_de_q),
    .lv_cfi_de      (lv_cfi_de),
    .lv_fault_de    (lv_fault_de),
    .lv_guard_de    (lv_guard_de),
    .lv_rentry_de_q (lv_rentry_de_q),
    .lv_desc_entry_q(lv_desc_entry_q),
    .lv_load_de     (lv_load_de),
    .lv_flush_all   (lv_flush_all),
    .lv_gflag_ib    (lv_gflag_ib),
    .lv_rd_miss_ib  (lv_rd_miss_ib)
);

`default_nettype wire
