// =============================================================================
// lv_icache.v : instruction cache, fetch lookup and miss control
// =============================================================================

module lv_icache (
    clk,
    rst_n,
    lv_fetch_valid_f0,
    lv_fetch_ready_f0,
    lv_fetch_pc_f0,
    lv_fetch_idx_f0,
    lv_pf_valid,
    lv_pf_ready,
    lv_pf_vaddr,
    lv_flush_all,
    lv_flush_mask,
    lv_fencei,
    lv_tlb_req_valid_f0,
    lv_tlb_req_vaddr_f0,
    lv_tlb_req_pf_f0,
    lv_tlb_kill_f1,
    lv_tlb_resp_valid_f1,
    lv_tlb_resp_ppn_f1,
    lv_tlb_resp_flt_f1,
    lv_tlb_resp_miss_f1,
    lv_ic_valid_f1,
    lv_ic_ready_f1,
    lv_ic_pc_f1,
    lv_ic_idx_f1,
    lv_ic_data_f1,
    lv_ic_flt_f1,
    lv_ic_flt_hw_f1,
    lv_axi_arvalid,
    lv_axi_arready,
    lv_axi_arid,
    lv_axi_araddr,
    lv_axi_arlen,
    lv_axi_arsize,
    lv_axi_arburst,
    lv_axi_arprot,
    lv_axi_rvalid,
    lv_axi_rready,
    lv_axi_rid,
    lv_axi_rdata,
    lv_axi_rresp,
    lv_axi_rlast
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_icache.vh"

  localparam LINE_BITS = 8 * LV_IC_LINE_BYTES;
  localparam BLOCK_BITS = 8 * LV_FB_BYTES;
  localparam HALF_BITS = LINE_BITS / 2;
  localparam ROW_W = LV_IC_SET_W - 1;
  localparam WAY_W = 3;
  localparam OFF_W = 5;
  localparam SET_LO = 6;
  localparam SET_HI = SET_LO + LV_IC_SET_W - 1;

  // Fill buffers that a probe leaves free
  localparam [LV_AXI_ID_W:0] PF_KEEP = 2;

  input wire clk;
  input wire rst_n;

  // Fetch and prefetch requests
  input wire lv_fetch_valid_f0;
  output wire lv_fetch_ready_f0;
  input wire [LV_VA_W-1:0] lv_fetch_pc_f0;
  input wire [LV_FTQ_IDX_W-1:0] lv_fetch_idx_f0;
  input wire lv_pf_valid;
  output wire lv_pf_ready;
  input wire [LV_VA_W-1:0] lv_pf_vaddr;

  // Flush
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_flush_mask;
  input wire lv_fencei;

  // ITLB
  output wire lv_tlb_req_valid_f0;
  output wire [LV_VA_W-1:0] lv_tlb_req_vaddr_f0;
  output wire lv_tlb_req_pf_f0;
  output wire lv_tlb_kill_f1;
  input wire lv_tlb_resp_valid_f1;
  input wire [LV_PPN_W-1:0] lv_tlb_resp_ppn_f1;
  input wire [LV_FLT_W-1:0] lv_tlb_resp_flt_f1;
  input wire lv_tlb_resp_miss_f1;

  // Fetch block to the aligner
  output wire lv_ic_valid_f1;
  input wire lv_ic_ready_f1;
  output wire [LV_VA_W-1:0] lv_ic_pc_f1;
  output wire [LV_FTQ_IDX_W-1:0] lv_ic_idx_f1;
  output wire [BLOCK_BITS-1:0] lv_ic_data_f1;
  output wire [LV_FLT_W-1:0] lv_ic_flt_f1;
  output wire [LV_FB_HW_W-1:0] lv_ic_flt_hw_f1;

  // AXI4 read master
  output wire lv_axi_arvalid;
  input wire lv_axi_arready;
  output wire [LV_AXI_ID_W-1:0] lv_axi_arid;
  output wire [LV_AXI_ADDR_W-1:0] lv_axi_araddr;
  output wire [LV_AXI_LEN_W-1:0] lv_axi_arlen;
  output wire [LV_AXI_SIZE_W-1:0] lv_axi_arsize;
  output wire [LV_AXI_BURST_W-1:0] lv_axi_arburst;
  output wire [LV_AXI_PROT_W-1:0] lv_axi_arprot;
  input wire lv_axi_rvalid;
  output wire lv_axi_rready;
  input wire [LV_AXI_ID_W-1:0] lv_axi_rid;
  input wire [LV_AXI_DATA_W-1:0] lv_axi_rdata;
  input wire [LV_AXI_RESP_W-1:0] lv_axi_rresp;
  input wire lv_axi_rlast;

  // ===========================================================================
  // f1 registers
  // ===========================================================================

  // The head is the oldest fetch in f1. The second entry holds a fetch that
  // was accepted while the head turned out to miss. The output register holds
  // a block that the aligner has not yet taken. A probe has its own register.
  wire lv_run_q;
  wire lv_flush_d1_q;
  wire lv_flush_d2_q;
  wire lv_f0_killed_q;

  wire lv_head_valid_q;
  wire [LV_VA_W-1:0] lv_head_pc_q;
  wire [LV_FTQ_IDX_W-1:0] lv_head_idx_q;
  wire [LV_IC_F1_STATE_W-1:0] lv_head_state_q;
  wire lv_head_tlb_q;
  wire [LV_PPN_W-1:0] lv_head_ppn_q;
  wire [LV_FLT_W-1:0] lv_head_flt_q;
  wire lv_head_fail_first_q;
  wire lv_head_fail_next_q;
  wire [LV_IC_MSHR_N-1:0] lv_head_wait_first_q;
  wire [LV_IC_MSHR_N-1:0] lv_head_wait_next_q;

  wire lv_second_valid_q;
  wire [LV_FTQ_IDX_W-1:0] lv_second_idx_q;
  wire lv_second_tlb_q;

  wire lv_out_valid_q;
  wire [LV_VA_W-1:0] lv_out_pc_q;
  wire [LV_FTQ_IDX_W-1:0] lv_out_idx_q;
  wire [BLOCK_BITS-1:0] lv_out_data_q;
  wire [LV_FLT_W-1:0] lv_out_flt_q;
  wire [LV_FB_HW_W-1:0] lv_out_flt_hw_q;

  wire lv_probe_valid_q;
  wire [LV_IC_SET_W-1:0] lv_probe_set_q;
  wire lv_ppn_held_q;

  // ===========================================================================
  // Fill buffer signals
  // ===========================================================================

  wire lv_free_one_f1;
  wire [LV_AXI_ID_W:0] lv_free_n_f1;
  wire [LV_IC_MSHR_N-1:0] lv_match_first_f1;
  wire [LV_IC_MSHR_N-1:0] lv_match_next_f1;
  wire lv_fwd_first_f1;
  wire lv_fwd_next_f1;
  wire [HALF_BITS-1:0] lv_fwd_chunk_a_f1;
  wire [HALF_BITS-1:0] lv_fwd_chunk_b_f1;
  wire [LV_IC_MSHR_N-1:0] lv_complete;
  wire lv_inst_pending;
  wire [LV_PPN_W-1:0] lv_inst_tag;
  wire [LV_IC_SET_W-1:0] lv_inst_set;
  wire [LINE_BITS-1:0] lv_inst_line;
  wire [LV_IC_MSHR_N-1:0] lv_done;
  wire [LV_IC_MSHR_N-1:0] lv_done_err;
  wire [WAY_W-1:0] lv_inst_way_f0;
  wire lv_stage_valid;
  wire [LV_IC_SET_W-1:0] lv_stage_set;

  // ===========================================================================
  // Flush
  // ===========================================================================

  // A partial flush reaches f1 one cycle late, from a register, because the mask
  // comes too late for the f1 selects. An entry that it names can still be
  // delivered in the cycle of the mask, and the aligner drops that block. The
  // mask is widened to every index value so that no read passes its end.
  wire [LV_FTQ_N-1:0] lv_flush_mask_q;
  wire [(1<<LV_FTQ_IDX_W)-1:0] lv_dead_mask_full;
  wire lv_head_dead_f1;
  wire lv_second_dead_f1;
  wire lv_out_dead_f1;
  wire lv_kill_head_f1;
  wire lv_kill_second_f1;
  wire lv_kill_out_f1;

  assign lv_dead_mask_full = {{((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_flush_mask_q};

  assign lv_head_dead_f1 = lv_dead_mask_full[lv_head_idx_q];
  assign lv_second_dead_f1 = lv_dead_mask_full[lv_second_idx_q];
  assign lv_out_dead_f1 = lv_dead_mask_full[lv_out_idx_q];

  assign lv_kill_head_f1 = lv_flush_all || lv_head_dead_f1;
  assign lv_kill_second_f1 = lv_flush_all || lv_second_dead_f1;
  assign lv_kill_out_f1 = lv_flush_all || lv_out_dead_f1;

  // ===========================================================================
  // f0 slot
  // ===========================================================================

  // A line waits in its buffer for the two cycles after a full flush, so the
  // first two fetches of the new path keep their slots.
  wire lv_inst_go_f0;
  wire lv_replay_go_f0;
  wire lv_open_f0;
  wire lv_second_busy_f1;
  wire lv_slot_f0;
  wire lv_head_tlb_wait_f1;
  wire lv_tlb_busy_f1;
  wire lv_pf_lookup_f1;
  wire lv_pf_room_f1;
  wire lv_fetch_go_f0;
  wire lv_pf_go_f0;
  wire lv_fetch_read_f0;
  wire lv_pf_read_f0;
  wire lv_look_go_f0;
  wire lv_read_go_f0;
  wire [SET_HI:1] lv_look_fetch_f0;
  wire [SET_HI:1] lv_look_req_f0;
  wire [SET_HI:1] lv_look_pc_f0;

  assign lv_inst_go_f0 = lv_inst_pending && !lv_flush_d1_q && !lv_flush_d2_q;
  // An entry that the registered mask drops leaves its slot to the new path
  assign lv_replay_go_f0 = lv_head_valid_q && !lv_head_dead_f1 &&
      (lv_head_state_q == LV_IC_F1_REPLAY) && !lv_out_valid_q && !lv_inst_go_f0;
  assign lv_open_f0 = lv_run_q && !lv_inst_go_f0 && !lv_replay_go_f0;
  assign lv_second_busy_f1 = lv_second_valid_q && !lv_second_dead_f1;
  assign lv_slot_f0 = lv_open_f0 && !lv_second_busy_f1;

  // No lookup may reach the ITLB while the head still waits for its answer
  assign lv_head_tlb_wait_f1 = lv_head_valid_q && !lv_head_dead_f1 && !lv_head_tlb_q &&
      !lv_tlb_resp_valid_f1;
  assign lv_tlb_busy_f1 = lv_head_tlb_wait_f1 ||
      (lv_second_busy_f1 && !lv_second_tlb_q && !lv_tlb_resp_valid_f1);

  // A probe reads only the tags, so it also goes while a fetch waits in the
  // second entry behind a held miss. Its f1 cycle never meets a head lookup,
  // because that needs a fetch or replay read in this cycle. It is taken only
  // when its fill would find a buffer, counting one for a lookup in f1 now.
  assign lv_pf_lookup_f1 = (lv_head_valid_q && (lv_head_state_q == LV_IC_F1_LOOKUP)) ||
      lv_probe_valid_q;
  assign lv_pf_room_f1 = (lv_free_n_f1 > PF_KEEP + {{LV_AXI_ID_W{1'b0}}, lv_pf_lookup_f1});

  assign lv_fetch_ready_f0 = lv_slot_f0 && !lv_head_tlb_wait_f1;
  assign lv_pf_ready = lv_open_f0 && (lv_second_busy_f1 || !lv_fetch_valid_f0) &&
      !lv_tlb_busy_f1 && lv_pf_room_f1;
  assign lv_fetch_go_f0 = lv_fetch_valid_f0 && lv_fetch_ready_f0;
  assign lv_pf_go_f0 = lv_pf_valid && lv_pf_ready;

  // The RAMs are read before the fetch is known to be accepted, so that no
  // f1 result lies on the address path. A fetch that is then not taken, or a
  // head that loses its read data, reads again later.
  assign lv_fetch_read_f0 = lv_slot_f0 && lv_fetch_valid_f0;
  assign lv_pf_read_f0 = lv_pf_ready && lv_pf_valid;
  assign lv_look_go_f0 = lv_replay_go_f0 || lv_fetch_read_f0 || lv_pf_read_f0;
  assign lv_read_go_f0 = lv_replay_go_f0 || lv_fetch_read_f0;
  // The probe's select beside a waiting fetch goes ahead of the late
  // lv_fetch_valid_f0, which keeps its two selects
  assign lv_look_fetch_f0 = lv_second_busy_f1 ? lv_pf_vaddr[SET_HI:1] : lv_fetch_pc_f0[SET_HI:1];
  assign lv_look_req_f0 = lv_fetch_valid_f0 ? lv_look_fetch_f0 : lv_pf_vaddr[SET_HI:1];
  assign lv_look_pc_f0 = lv_replay_go_f0 ? lv_head_pc_q[SET_HI:1] : lv_look_req_f0;

  assign lv_tlb_req_valid_f0 = lv_fetch_go_f0 || lv_pf_go_f0;
  assign lv_tlb_req_vaddr_f0 = lv_fetch_go_f0 ? lv_fetch_pc_f0 : lv_pf_vaddr;
  assign lv_tlb_req_pf_f0 = !lv_fetch_go_f0;

  // RAM addresses
  wire [OFF_W-1:0] lv_off_f0;
  wire [LV_IC_SET_W-1:0] lv_set_first_f0;
  wire [LV_IC_SET_W-1:0] lv_set_next_f0;
  wire lv_low_first_f0;
  wire lv_high_first_f0;
  wire lv_low_next_f0;
  wire lv_odd_f0;
  wire [3:0] lv_rd_en_f0;
  wire [ROW_W-1:0] lv_row_even_f0;
  wire [ROW_W-1:0] lv_row_odd_f0;

  assign lv_off_f0 = lv_look_pc_f0[OFF_W:1];
  assign lv_set_first_f0 = lv_look_pc_f0[SET_HI:SET_LO];
  assign lv_set_next_f0 = lv_set_first_f0 + 1'b1;
  assign lv_odd_f0 = lv_set_first_f0[0];

  assign lv_low_first_f0 = !lv_off_f0[OFF_W-1];
  assign lv_high_first_f0 = (lv_off_f0 != 0);
  assign lv_low_next_f0 = lv_off_f0[OFF_W-1] && (lv_off_f0[OFF_W-2:0] != 0) &&
      !(&lv_set_first_f0[LV_IC_SET_W-2:0]);

  assign lv_rd_en_f0[0] = lv_read_go_f0 && (lv_odd_f0 ? lv_low_next_f0 : lv_low_first_f0);
  assign lv_rd_en_f0[1] = lv_read_go_f0 && !lv_odd_f0 && lv_high_first_f0;
  assign lv_rd_en_f0[2] = lv_read_go_f0 && (lv_odd_f0 ? lv_low_first_f0 : lv_low_next_f0);
  assign lv_rd_en_f0[3] = lv_read_go_f0 && lv_odd_f0 && lv_high_first_f0;

  assign lv_row_even_f0 = lv_odd_f0 ? lv_set_next_f0[LV_IC_SET_W-1:1] :
      lv_set_first_f0[LV_IC_SET_W-1:1];
  assign lv_row_odd_f0 = lv_odd_f0 ? lv_set_first_f0[LV_IC_SET_W-1:1] :
      lv_set_next_f0[LV_IC_SET_W-1:1];

  // ===========================================================================
  // f1 lookup of the head
  // ===========================================================================

  wire [LV_IC_WAYS-1:0] lv_hit_first_vec_f1;
  wire [LV_IC_WAYS-1:0] lv_hit_next_vec_f1;
  wire [BLOCK_BITS-1:0] lv_block_f1;
  wire [OFF_W-1:0] lv_off_f1;
  wire [LV_IC_SET_W-1:0] lv_set_first_f1;
  wire [LV_IC_SET_W-1:0] lv_set_next_f1;
  wire lv_need_next_f1;
  wire lv_demand_f1;
  wire lv_tlb_ok_f1;
  wire [LV_PPN_W-1:0] lv_ppn_f1;
  wire [LV_FLT_W-1:0] lv_tlb_flt_f1;
  wire lv_tlb_fault_f1;
  wire lv_hit_first_f1;
  wire lv_hit_next_f1;
  wire lv_first_ok_f1;
  wire lv_next_ok_f1;
  wire lv_fresh_f1;
  wire lv_lookup_f1;
  wire lv_deliver_f1;
  wire [LV_FLT_W-1:0] lv_head_flt_f1;
  wire [LV_FB_HW_W-1:0] lv_head_flt_hw_f1;
  wire [LV_FB_HW_W-1:0] lv_boundary_hw_f1;

  assign lv_off_f1 = lv_head_pc_q[OFF_W:1];
  assign lv_set_first_f1 = lv_head_pc_q[SET_HI:SET_LO];
  assign lv_set_next_f1 = lv_set_first_f1 + 1'b1;

  // A block never runs past its page, so the line after the last one of a
  // page is never needed.
  assign lv_need_next_f1 = lv_off_f1[OFF_W-1] && (lv_off_f1[OFF_W-2:0] != 0) &&
      !(&lv_set_first_f1[LV_IC_SET_W-2:0]);

  assign lv_demand_f1 = lv_head_valid_q;
  assign lv_tlb_ok_f1 = lv_head_tlb_q || lv_tlb_resp_valid_f1;
  assign lv_ppn_f1 = lv_ppn_held_q ? lv_head_ppn_q : lv_tlb_resp_ppn_f1;
  assign lv_tlb_flt_f1 = lv_head_tlb_q ? lv_head_flt_q : lv_tlb_resp_flt_f1;
  assign lv_tlb_fault_f1 = (lv_tlb_flt_f1 != LV_FLT_NONE);

  assign lv_hit_first_f1 = |lv_hit_first_vec_f1;
  assign lv_hit_next_f1 = |lv_hit_next_vec_f1;
  assign lv_first_ok_f1 = lv_hit_first_f1 || lv_fwd_first_f1 || lv_head_fail_first_q;
  assign lv_next_ok_f1 = !lv_need_next_f1 || lv_hit_next_f1 || lv_fwd_next_f1 ||
      lv_head_fail_next_q;

  // The head is looked up only in the cycle after its own read
  assign lv_fresh_f1 = lv_demand_f1 && (lv_head_state_q == LV_IC_F1_LOOKUP);
  assign lv_lookup_f1 = lv_fresh_f1 && lv_tlb_ok_f1;
  assign lv_deliver_f1 = lv_lookup_f1 && (lv_tlb_fault_f1 || (lv_first_ok_f1 && lv_next_ok_f1));

  assign lv_boundary_hw_f1 = {LV_FB_HW_W{1'b0}} - lv_off_f1[LV_FB_HW_W-1:0];
  assign lv_head_flt_f1 = lv_tlb_fault_f1 ? lv_tlb_flt_f1 :
      (lv_head_fail_first_q || lv_head_fail_next_q) ? LV_FLT_IAF : LV_FLT_NONE;
  assign lv_head_flt_hw_f1 = (lv_tlb_fault_f1 || lv_head_fail_first_q || !lv_head_fail_next_q) ?
      {LV_FB_HW_W{1'b0}} : lv_boundary_hw_f1;

  // ===========================================================================
  // Delivery
  // ===========================================================================

  // The output register goes first. The head leaves when it is delivered
  // straight to the aligner or into the output register.
  wire lv_out_free_f1;
  wire lv_head_leave_f1;
  wire lv_head_to_out_f1;
  wire lv_head_free_f1;
  wire lv_touch_f1;

  assign lv_out_free_f1 = !lv_out_valid_q || lv_ic_ready_f1 || lv_kill_out_f1;
  assign lv_head_leave_f1 = lv_deliver_f1 && lv_out_free_f1;
  assign lv_head_to_out_f1 = lv_head_leave_f1 && (lv_out_valid_q || !lv_ic_ready_f1);
  assign lv_head_free_f1 = !lv_head_valid_q || lv_head_leave_f1 || lv_kill_head_f1;
  assign lv_touch_f1 = lv_head_leave_f1 && !lv_kill_head_f1 && !lv_tlb_fault_f1;

  assign lv_ic_valid_f1 = lv_out_valid_q ? !lv_kill_out_f1 : (lv_deliver_f1 && !lv_kill_head_f1);
  assign lv_ic_pc_f1 = lv_out_valid_q ? lv_out_pc_q : lv_head_pc_q;
  assign lv_ic_idx_f1 = lv_out_valid_q ? lv_out_idx_q : lv_head_idx_q;
  assign lv_ic_data_f1 = lv_out_valid_q ? lv_out_data_q : lv_block_f1;
  assign lv_ic_flt_f1 = lv_out_valid_q ? lv_out_flt_q : lv_head_flt_f1;
  assign lv_ic_flt_hw_f1 = lv_out_valid_q ? lv_out_flt_hw_q : lv_head_flt_hw_f1;

  // The ITLB is told when the lookup it holds in f1 is no longer wanted
  assign lv_tlb_kill_f1 = lv_f0_killed_q ||
      (lv_head_valid_q && !lv_head_tlb_q && lv_kill_head_f1) ||
      (lv_second_valid_q && !lv_second_tlb_q && lv_kill_second_f1);

  // ===========================================================================
  // Miss handling
  // ===========================================================================

  wire lv_miss_first_f1;
  wire lv_miss_next_f1;
  wire lv_cover_first_f1;
  wire lv_cover_next_f1;
  wire lv_miss_f1;
  wire lv_demand_alloc_f1;
  wire lv_probe_ok_f1;
  wire lv_probe_alloc_f1;
  wire lv_alloc_valid_f1;
  wire [LV_IC_SET_W-1:0] lv_look_set_f1;
  wire [LV_IC_SET_W-1:0] lv_alloc_set_f1;
  wire [LV_IC_MSHR_N-1:0] lv_wait_first_f1;
  wire [LV_IC_MSHR_N-1:0] lv_wait_next_f1;
  wire lv_fail_first_f1;
  wire lv_fail_next_f1;
  wire lv_waiting_f1;

  assign lv_miss_first_f1 = !lv_tlb_fault_f1 && !lv_first_ok_f1;
  assign lv_miss_next_f1 = !lv_tlb_fault_f1 && !lv_next_ok_f1;
  assign lv_cover_first_f1 = !lv_miss_first_f1 || (|lv_match_first_f1);
  assign lv_cover_next_f1 = !lv_miss_next_f1 || (|lv_match_next_f1);
  assign lv_miss_f1 = lv_lookup_f1 && !lv_deliver_f1;

  // One buffer is allocated for each lookup. A block that misses in both
  // lines reads again and allocates the second line then.
  assign lv_demand_alloc_f1 = lv_miss_f1 && !lv_kill_head_f1 &&
      !(lv_cover_first_f1 && lv_cover_next_f1) && lv_free_one_f1;

  // A probe leaves PF_KEEP buffers free for demand misses. One of them can go
  // to a fetch that the registered flush mask drops a cycle late.
  assign lv_probe_ok_f1 = lv_tlb_resp_valid_f1 && !lv_tlb_resp_miss_f1 &&
      (lv_tlb_resp_flt_f1 == LV_FLT_NONE);
  assign lv_probe_alloc_f1 = lv_probe_valid_q && !lv_flush_all && lv_probe_ok_f1 &&
      !lv_hit_first_f1 && !(|lv_match_first_f1) && (lv_free_n_f1 > PF_KEEP);

  assign lv_look_set_f1 = lv_probe_valid_q ? lv_probe_set_q : lv_set_first_f1;
  assign lv_alloc_valid_f1 = lv_demand_alloc_f1 || lv_probe_alloc_f1;
  assign lv_alloc_set_f1 = (lv_probe_alloc_f1 || !lv_cover_first_f1) ? lv_look_set_f1 :
      lv_set_next_f1;

  // Buffers still to wait for, and failures seen. A complete buffer is no
  // longer waited for, because the replay finds its line by forwarding.
  assign lv_waiting_f1 = (lv_head_state_q == LV_IC_F1_WAIT);
  assign lv_wait_first_f1 = lv_waiting_f1 ? (lv_head_wait_first_q & ~lv_done & ~lv_complete) :
      lv_miss_first_f1 ? (lv_match_first_f1 & ~lv_done & ~lv_complete) : {LV_IC_MSHR_N{1'b0}};
  assign lv_wait_next_f1 = lv_waiting_f1 ? (lv_head_wait_next_q & ~lv_done & ~lv_complete) :
      lv_miss_next_f1 ? (lv_match_next_f1 & ~lv_done & ~lv_complete) : {LV_IC_MSHR_N{1'b0}};
  assign lv_fail_first_f1 = lv_waiting_f1 ? |(lv_head_wait_first_q & lv_done_err) :
      lv_miss_first_f1 && |(lv_match_first_f1 & lv_done_err);
  assign lv_fail_next_f1 = lv_waiting_f1 ? |(lv_head_wait_next_q & lv_done_err) :
      lv_miss_next_f1 && |(lv_match_next_f1 & lv_done_err);

  // ===========================================================================
  // Entry moves
  // ===========================================================================

  wire lv_fetch_new_f0;
  wire lv_fetch_to_head_f0;
  wire lv_fetch_to_second_f0;
  wire lv_second_to_head_f1;

  assign lv_fetch_new_f0 = lv_fetch_go_f0 && !lv_flush_all;
  assign lv_fetch_to_head_f0 = lv_fetch_new_f0 && lv_head_free_f1;
  assign lv_fetch_to_second_f0 = lv_fetch_new_f0 && !lv_head_free_f1;
  assign lv_second_to_head_f1 = lv_second_valid_q && !lv_kill_second_f1 && lv_head_free_f1;

  // ===========================================================================
  // f1 register update
  // ===========================================================================

  lv_icache_f1 u_f1 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lv_flush_all         (lv_flush_all),
      .lv_flush_mask        (lv_flush_mask),
      .lv_kill_head_f1      (lv_kill_head_f1),
      .lv_kill_second_f1    (lv_kill_second_f1),
      .lv_fetch_go_f0       (lv_fetch_go_f0),
      .lv_fetch_pc_f0       (lv_fetch_pc_f0),
      .lv_fetch_idx_f0      (lv_fetch_idx_f0),
      .lv_pf_go_f0          (lv_pf_go_f0),
      .lv_pf_set_f0         (lv_pf_vaddr[SET_HI:SET_LO]),
      .lv_replay_go_f0      (lv_replay_go_f0),
      .lv_head_free_f1      (lv_head_free_f1),
      .lv_fetch_to_head_f0  (lv_fetch_to_head_f0),
      .lv_fetch_to_second_f0(lv_fetch_to_second_f0),
      .lv_second_to_head_f1 (lv_second_to_head_f1),
      .lv_head_to_out_f1    (lv_head_to_out_f1),
      .lv_out_free_f1       (lv_out_free_f1),
      .lv_tlb_resp_valid_f1 (lv_tlb_resp_valid_f1),
      .lv_tlb_resp_ppn_f1   (lv_tlb_resp_ppn_f1),
      .lv_tlb_resp_flt_f1   (lv_tlb_resp_flt_f1),
      .lv_tlb_ok_f1         (lv_tlb_ok_f1),
      .lv_deliver_f1        (lv_deliver_f1),
      .lv_cover_first_f1    (lv_cover_first_f1),
      .lv_cover_next_f1     (lv_cover_next_f1),
      .lv_wait_first_f1     (lv_wait_first_f1),
      .lv_wait_next_f1      (lv_wait_next_f1),
      .lv_fail_first_f1     (lv_fail_first_f1),
      .lv_fail_next_f1      (lv_fail_next_f1),
      .lv_head_flt_f1       (lv_head_flt_f1),
      .lv_head_flt_hw_f1    (lv_head_flt_hw_f1),
      .lv_block_f1          (lv_block_f1),
      .lv_run_q             (lv_run_q),
      .lv_flush_d1_q        (lv_flush_d1_q),
      .lv_flush_d2_q        (lv_flush_d2_q),
      .lv_f0_killed_q       (lv_f0_killed_q),
      .lv_flush_mask_q      (lv_flush_mask_q),
      .lv_head_valid_q      (lv_head_valid_q),
      .lv_head_pc_q         (lv_head_pc_q),
      .lv_head_idx_q        (lv_head_idx_q),
      .lv_head_state_q      (lv_head_state_q),
      .lv_head_tlb_q        (lv_head_tlb_q),
      .lv_head_ppn_q        (lv_head_ppn_q),
      .lv_head_flt_q        (lv_head_flt_q),
      .lv_head_fail_first_q (lv_head_fail_first_q),
      .lv_head_fail_next_q  (lv_head_fail_next_q),
      .lv_head_wait_first_q (lv_head_wait_first_q),
      .lv_head_wait_next_q  (lv_head_wait_next_q),
      .lv_second_valid_q    (lv_second_valid_q),
      .lv_second_idx_q      (lv_second_idx_q),
      .lv_second_tlb_q      (lv_second_tlb_q),
      .lv_out_valid_q       (lv_out_valid_q),
      .lv_out_pc_q          (lv_out_pc_q),
      .lv_out_idx_q         (lv_out_idx_q),
      .lv_out_data_q        (lv_out_data_q),
      .lv_out_flt_q         (lv_out_flt_q),
      .lv_out_flt_hw_q      (lv_out_flt_hw_q),
      .lv_probe_valid_q     (lv_probe_valid_q),
      .lv_probe_set_q       (lv_probe_set_q),
      .lv_ppn_held_q        (lv_ppn_held_q)
  );

  // ===========================================================================
  // Units
  // ===========================================================================

  lv_icache_tag u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_look_f0       (lv_look_go_f0),
      .lv_set_first_f0  (lv_set_first_f0),
      .lv_set_next_f0   (lv_set_next_f0),
      .lv_ppn_f1        (lv_ppn_f1),
      .lv_hit_first_f1  (lv_hit_first_vec_f1),
      .lv_hit_next_f1   (lv_hit_next_vec_f1),
      .lv_touch_first_f1(lv_touch_f1 && lv_hit_first_f1),
      .lv_touch_next_f1 (lv_touch_f1 && lv_need_next_f1 && lv_hit_next_f1),
      .lv_stage_valid   (lv_stage_valid),
      .lv_stage_set     (lv_stage_set),
      .lv_inst_go_f0    (lv_inst_go_f0),
      .lv_inst_set_f0   (lv_inst_set),
      .lv_inst_tag_f0   (lv_inst_tag),
      .lv_inst_way_f0   (lv_inst_way_f0),
      .lv_fencei        (lv_fencei)
  );

  lv_icache_data u_data (
      .clk              (clk),
      .lv_rd_en_f0      (lv_rd_en_f0),
      .lv_row_even_f0   (lv_row_even_f0),
      .lv_row_odd_f0    (lv_row_odd_f0),
      .lv_wr_en_f0      (lv_inst_go_f0),
      .lv_wr_set_f0     (lv_inst_set),
      .lv_wr_way_f0     (lv_inst_way_f0),
      .lv_wr_line_f0    (lv_inst_line),
      .lv_bank_first_f1 (lv_set_first_f1[0]),
      .lv_off_f1        (lv_off_f1),
      .lv_hit_first_f1  (lv_hit_first_vec_f1),
      .lv_hit_next_f1   (lv_hit_next_vec_f1),
      .lv_fwd_chunk_a_f1(lv_fwd_chunk_a_f1),
      .lv_fwd_chunk_b_f1(lv_fwd_chunk_b_f1),
      .lv_block_f1      (lv_block_f1)
  );

  lv_icache_fill u_fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lv_alloc_valid_f1   (lv_alloc_valid_f1),
      .lv_alloc_tag_f1     (lv_ppn_f1),
      .lv_alloc_set_f1     (lv_alloc_set_f1),
      .lv_free_one_f1      (lv_free_one_f1),
      .lv_free_n_f1        (lv_free_n_f1),
      .lv_look_tag_f1      (lv_ppn_f1),
      .lv_look_set_first_f1(lv_look_set_f1),
      .lv_look_set_next_f1 (lv_set_next_f1),
      .lv_match_first_f1   (lv_match_first_f1),
      .lv_match_next_f1    (lv_match_next_f1),
      .lv_look_f0          (lv_look_go_f0),
      .lv_look_set_first_f0(lv_set_first_f0),
      .lv_look_set_next_f0 (lv_set_next_f0),
      .lv_look_high_f1     (lv_off_f1[OFF_W-1]),
      .lv_fwd_first_f1     (lv_fwd_first_f1),
      .lv_fwd_next_f1      (lv_fwd_next_f1),
      .lv_fwd_chunk_a_f1   (lv_fwd_chunk_a_f1),
      .lv_fwd_chunk_b_f1   (lv_fwd_chunk_b_f1),
      .lv_complete         (lv_complete),
      .lv_inst_pending     (lv_inst_pending),
      .lv_inst_tag         (lv_inst_tag),
      .lv_inst_set         (lv_inst_set),
      .lv_inst_line        (lv_inst_line),
      .lv_inst_go_f0       (lv_inst_go_f0),
      .lv_stage_valid      (lv_stage_valid),
      .lv_stage_set        (lv_stage_set),
      .lv_done             (lv_done),
      .lv_done_err         (lv_done_err),
      .lv_fencei           (lv_fencei),
      .lv_axi_arvalid      (lv_axi_arvalid),
      .lv_axi_arready      (lv_axi_arready),
      .lv_axi_arid         (lv_axi_arid),
      .lv_axi_araddr       (lv_axi_araddr),
      .lv_axi_arlen        (lv_axi_arlen),
      .lv_axi_arsize       (lv_axi_arsize),
      .lv_axi_arburst      (lv_axi_arburst),
      .lv_axi_arprot       (lv_axi_arprot),
      .lv_axi_rvalid       (lv_axi_rvalid),
      .lv_axi_rready       (lv_axi_rready),
      .lv_axi_rid          (lv_axi_rid),
      .lv_axi_rdata        (lv_axi_rdata),
      .lv_axi_rresp        (lv_axi_rresp),
      .lv_axi_rlast        (lv_axi_rlast)
  );

endmodule
