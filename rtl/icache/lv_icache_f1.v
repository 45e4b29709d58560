// =============================================================================
// lv_icache_f1.v : f1 head, second entry, output register and probe
// =============================================================================

module lv_icache_f1 (
    clk,
    rst_n,
    lv_flush_all,
    lv_flush_mask,
    lv_kill_head_f1,
    lv_kill_second_f1,
    lv_fetch_go_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_pf_go_f0,
    lv_pf_set_f0,
    lv_replay_go_f0,
    lv_head_free_f1,
    lv_fetch_to_head_f0,
    lv_fetch_to_second_f0,
    lv_second_to_head_f1,
    lv_head_to_out_f1,
    lv_out_free_f1,
    lv_tlb_resp_valid_f1,
    lv_tlb_resp_ppn_f1,
    lv_tlb_resp_flt_f1,
    lv_tlb_ok_f1,
    lv_deliver_f1,
    lv_cover_first_f1,
    lv_cover_next_f1,
    lv_wait_first_f1,
    lv_wait_next_f1,
    lv_fail_first_f1,
    lv_fail_next_f1,
    lv_head_flt_f1,
    lv_head_flt_hw_f1,
    lv_block_f1,
    lv_run_q,
    lv_flush_d1_q,
    lv_flush_d2_q,
    lv_f0_killed_q,
    lv_flush_mask_q,
    lv_head_valid_q,
    lv_head_pc_q,
    lv_head_idx_q,
    lv_head_state_q,
    lv_head_tlb_q,
    lv_head_ppn_q,
    lv_head_flt_q,
    lv_head_fail_first_q,
    lv_head_fail_next_q,
    lv_head_wait_first_q,
    lv_head_wait_next_q,
    lv_second_valid_q,
    lv_second_idx_q,
    lv_second_tlb_q,
    lv_out_valid_q,
    lv_out_pc_q,
    lv_out_idx_q,
    lv_out_data_q,
    lv_out_flt_q,
    lv_out_flt_hw_q,
    lv_probe_valid_q,
    lv_probe_set_q,
    lv_ppn_held_q
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_icache.vh"

  localparam BLOCK_BITS = 8 * LV_FB_BYTES;

  input wire clk;
  input wire rst_n;

  // Flush and kills
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_flush_mask;
  input wire lv_kill_head_f1;
  input wire lv_kill_second_f1;

  // f0 requests
  input wire lv_fetch_go_f0;
  input wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  input wire lv_pf_go_f0;
  input wire [LV_IC_SET_W-1:0] lv_pf_set_f0;
  input wire lv_replay_go_f0;

  // Moves between entries
  input wire lv_head_free_f1;
  input wire lv_fetch_to_head_f0;
  input wire lv_fetch_to_second_f0;
  input wire lv_second_to_head_f1;
  input wire lv_head_to_out_f1;
  input wire lv_out_free_f1;

  // ITLB answer
  input wire lv_tlb_resp_valid_f1;
  input wire [LV_PPN_W-1:0] lv_tlb_resp_ppn_f1;
  input wire [LV_FLT_W-1:0] lv_tlb_resp_flt_f1;
  input wire lv_tlb_ok_f1;

  // Lookup result of the head
  input wire lv_deliver_f1;
  input wire lv_cover_first_f1;
  input wire lv_cover_next_f1;
  input wire [LV_IC_MSHR_N-1:0] lv_wait_first_f1;
  input wire [LV_IC_MSHR_N-1:0] lv_wait_next_f1;
  input wire lv_fail_first_f1;
  input wire lv_fail_next_f1;
  input wire [LV_FLT_W-1:0] lv_head_flt_f1;
  input wire [LV_FB_HW_W-1:0] lv_head_flt_hw_f1;
  input wire [BLOCK_BITS-1:0] lv_block_f1;

  // Pipeline control
  output reg lv_run_q;
  output reg lv_flush_d1_q;
  output reg lv_flush_d2_q;
  output reg lv_f0_killed_q;
  output reg [LV_FTQ_N-1:0] lv_flush_mask_q;

  // Head
  output reg lv_head_valid_q;
  output reg [LV_VA_W-1:0] lv_head_pc_q;
  output reg [LV_FTQ_IDX_W-1:0] lv_head_idx_q;
  output reg [LV_IC_F1_STATE_W-1:0] lv_head_state_q;
  output reg lv_head_tlb_q;
  output reg [LV_PPN_W-1:0] lv_head_ppn_q;
  output reg [LV_FLT_W-1:0] lv_head_flt_q;
  output reg lv_head_fail_first_q;
  output reg lv_head_fail_next_q;
  output reg [LV_IC_MSHR_N-1:0] lv_head_wait_first_q;
  output reg [LV_IC_MSHR_N-1:0] lv_head_wait_next_q;

  // Second entry
  output reg lv_second_valid_q;
  output reg [LV_FTQ_IDX_W-1:0] lv_second_idx_q;
  output reg lv_second_tlb_q;

  // Output register
  output reg lv_out_valid_q;
  output reg [LV_VA_W-1:0] lv_out_pc_q;
  output reg [LV_FTQ_IDX_W-1:0] lv_out_idx_q;
  output reg [BLOCK_BITS-1:0] lv_out_data_q;
  output reg [LV_FLT_W-1:0] lv_out_flt_q;
  output reg [LV_FB_HW_W-1:0] lv_out_flt_hw_q;

  // Probe
  output reg lv_probe_valid_q;
  output reg [LV_IC_SET_W-1:0] lv_probe_set_q;
  output reg lv_ppn_held_q;

  // Fields of the second entry used only here
  reg [ LV_VA_W-1:0] lv_second_pc_q;
  reg [LV_PPN_W-1:0] lv_second_ppn_q;
  reg [LV_FLT_W-1:0] lv_second_flt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_run_q             <= 1'b0;
      lv_flush_d1_q        <= 1'b0;
      lv_flush_d2_q        <= 1'b0;
      lv_f0_killed_q       <= 1'b0;
      lv_flush_mask_q      <= {LV_FTQ_N{1'b0}};
      lv_head_valid_q      <= 1'b0;
      lv_head_pc_q         <= {LV_VA_W{1'b0}};
      lv_head_idx_q        <= {LV_FTQ_IDX_W{1'b0}};
      lv_head_state_q      <= LV_IC_F1_LOOKUP;
      lv_head_tlb_q        <= 1'b0;
      lv_head_ppn_q        <= {LV_PPN_W{1'b0}};
      lv_head_flt_q        <= LV_FLT_NONE;
      lv_head_fail_first_q <= 1'b0;
      lv_head_fail_next_q  <= 1'b0;
      lv_head_wait_first_q <= {LV_IC_MSHR_N{1'b0}};
      lv_head_wait_next_q  <= {LV_IC_MSHR_N{1'b0}};
    end else begin
      lv_run_q        <= 1'b1;
      lv_flush_d1_q   <= lv_flush_all;
      lv_flush_d2_q   <= lv_flush_d1_q;
      lv_f0_killed_q  <= (lv_fetch_go_f0 || lv_pf_go_f0) && lv_flush_all;
      lv_flush_mask_q <= lv_flush_mask;

      if (lv_head_free_f1) begin

        // New head
        if (lv_second_to_head_f1) begin
          lv_head_valid_q      <= 1'b1;
          lv_head_pc_q         <= lv_second_pc_q;
          lv_head_idx_q        <= lv_second_idx_q;
          lv_head_state_q      <= LV_IC_F1_REPLAY;
          lv_head_tlb_q        <= lv_second_tlb_q || lv_tlb_resp_valid_f1;
          lv_head_ppn_q        <= lv_second_tlb_q ? lv_second_ppn_q : lv_tlb_resp_ppn_f1;
          lv_head_flt_q        <= lv_second_tlb_q ? lv_second_flt_q : lv_tlb_resp_flt_f1;
          lv_head_fail_first_q <= 1'b0;
          lv_head_fail_next_q  <= 1'b0;
        end else if (lv_fetch_to_head_f0) begin
          lv_head_valid_q      <= 1'b1;
          lv_head_pc_q         <= lv_fetch_pc_f0;
          lv_head_idx_q        <= lv_fetch_idx_f0;
          lv_head_state_q      <= LV_IC_F1_LOOKUP;
          lv_head_tlb_q        <= 1'b0;
          lv_head_fail_first_q <= 1'b0;
          lv_head_fail_next_q  <= 1'b0;
        end else begin
          lv_head_valid_q <= 1'b0;
        end
      end else begin

        // Held demand fetch
        if (!lv_head_tlb_q && lv_tlb_resp_valid_f1) begin
          lv_head_tlb_q <= 1'b1;
          lv_head_ppn_q <= lv_tlb_resp_ppn_f1;
          lv_head_flt_q <= lv_tlb_resp_flt_f1;
        end

        case (lv_head_state_q)
          LV_IC_F1_LOOKUP: begin
            if (!lv_tlb_ok_f1) begin
              lv_head_state_q <= LV_IC_F1_TLB;
            end else if (lv_deliver_f1) begin
              lv_head_state_q <= LV_IC_F1_REPLAY;
            end else if (lv_cover_first_f1 && lv_cover_next_f1) begin
              lv_head_wait_first_q <= lv_wait_first_f1;
              lv_head_wait_next_q <= lv_wait_next_f1;
              lv_head_fail_first_q <= lv_head_fail_first_q || lv_fail_first_f1;
              lv_head_fail_next_q <= lv_head_fail_next_q || lv_fail_next_f1;
              lv_head_state_q <= ((lv_wait_first_f1 | lv_wait_next_f1) == 0) ? LV_IC_F1_REPLAY : LV_IC_F1_WAIT;
            end else begin
              lv_head_state_q <= LV_IC_F1_REPLAY;
            end
          end
          LV_IC_F1_TLB: begin
            if (lv_tlb_resp_valid_f1) begin
              lv_head_state_q <= LV_IC_F1_REPLAY;
            end
          end
          LV_IC_F1_WAIT: begin
            lv_head_wait_first_q <= lv_wait_first_f1;
            lv_head_wait_next_q  <= lv_wait_next_f1;
            lv_head_fail_first_q <= lv_head_fail_first_q || lv_fail_first_f1;
            lv_head_fail_next_q  <= lv_head_fail_next_q || lv_fail_next_f1;
            if ((lv_wait_first_f1 | lv_wait_next_f1) == 0) begin
              lv_head_state_q <= LV_IC_F1_REPLAY;
            end
          end
          default: begin
            if (lv_replay_go_f0) begin
              lv_head_state_q <= LV_IC_F1_LOOKUP;
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Second entry and output register
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_second_valid_q <= 1'b0;
      lv_second_pc_q    <= {LV_VA_W{1'b0}};
      lv_second_idx_q   <= {LV_FTQ_IDX_W{1'b0}};
      lv_second_tlb_q   <= 1'b0;
      lv_second_ppn_q   <= {LV_PPN_W{1'b0}};
      lv_second_flt_q   <= LV_FLT_NONE;
      lv_out_valid_q    <= 1'b0;
      lv_out_pc_q       <= {LV_VA_W{1'b0}};
      lv_out_idx_q      <= {LV_FTQ_IDX_W{1'b0}};
      lv_out_flt_q      <= LV_FLT_NONE;
      lv_out_flt_hw_q   <= {LV_FB_HW_W{1'b0}};
    end else begin

      // Second entry
      if (lv_fetch_to_second_f0) begin
        lv_second_valid_q <= 1'b1;
        lv_second_pc_q    <= lv_fetch_pc_f0;
        lv_second_idx_q   <= lv_fetch_idx_f0;
        lv_second_tlb_q   <= 1'b0;
      end else if (lv_kill_second_f1 || lv_second_to_head_f1) begin
        lv_second_valid_q <= 1'b0;
      end else if (lv_second_valid_q && !lv_second_tlb_q && lv_tlb_resp_valid_f1) begin
        lv_second_tlb_q <= 1'b1;
        lv_second_ppn_q <= lv_tlb_resp_ppn_f1;
        lv_second_flt_q <= lv_tlb_resp_flt_f1;
      end

      // Output register
      if (lv_head_to_out_f1 && !lv_kill_head_f1) begin
        lv_out_valid_q  <= 1'b1;
        lv_out_pc_q     <= lv_head_pc_q;
        lv_out_idx_q    <= lv_head_idx_q;
        lv_out_flt_q    <= lv_head_flt_f1;
        lv_out_flt_hw_q <= lv_head_flt_hw_f1;
      end else if (lv_out_free_f1) begin
        lv_out_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Probe
  // ===========================================================================

  // A probe is looked up in the cycle after its tag read and never waits,
  // because the ITLB answers a probe at once. The tag compare takes the head's
  // kept answer only when lv_ppn_held_q is set. It equals lv_head_tlb_q in
  // every head lookup and is clear for a probe, and it comes from its own flop
  // so that the compare select does not pass a gate.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_probe_valid_q <= 1'b0;
      lv_probe_set_q   <= {LV_IC_SET_W{1'b0}};
      lv_ppn_held_q    <= 1'b0;
    end else begin
      lv_probe_valid_q <= lv_pf_go_f0 && !lv_flush_all;
      if (lv_pf_go_f0) begin
        lv_probe_set_q <= lv_pf_set_f0;
      end
      lv_ppn_held_q <= !(lv_pf_go_f0 && !lv_flush_all) && (lv_head_free_f1 ?
          (lv_second_to_head_f1 && (lv_second_tlb_q || lv_tlb_resp_valid_f1)) :
          (lv_head_tlb_q || lv_tlb_resp_valid_f1));
    end
  end

  // Block data, not reset
  always @(posedge clk) begin
    if (lv_head_to_out_f1) begin
      lv_out_data_q <= lv_block_f1;
    end
  end

endmodule
