// =============================================================================
// lv_itlb.v : instruction TLB lookup, walk and SFENCE control
// =============================================================================

module lv_itlb (
    clk,
    rst_n,
    lv_tlb_req_valid_f0,
    lv_tlb_req_vaddr_f0,
    lv_tlb_req_pf_f0,
    lv_tlb_kill_f1,
    lv_tlb_resp_valid_f1,
    lv_tlb_resp_ppn_f1,
    lv_tlb_resp_flt_f1,
    lv_tlb_resp_miss_f1,
    lv_bred_valid,
    lv_bred_kind,
    lv_bred_priv,
    lv_bred_satp,
    lv_bred_sf_vaddr_valid,
    lv_bred_sf_vaddr,
    lv_bred_sf_asid_valid,
    lv_bred_sf_asid,
    lv_ptw_req_valid,
    lv_ptw_req_ready,
    lv_ptw_req_vaddr,
    lv_ptw_req_satp,
    lv_ptw_req_priv,
    lv_ptw_resp_valid,
    lv_ptw_resp_ppn,
    lv_ptw_resp_level,
    lv_ptw_resp_perm,
    lv_ptw_resp_pf,
    lv_ptw_resp_af
);

  // Shared constants, of which each unit uses only some
  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LVL_W = 2;
  localparam PERM_W = 8;
  localparam VPN_PART_W = 9;
  localparam PAGE_W = 12;
  localparam SATP_MODE_W = 4;

  // Highest VA bit that Sv39 and Sv48 translate
  localparam SV39_VA_TOP = 38;
  localparam SV48_VA_TOP = 47;

  // satp fields
  localparam SATP_PPN_W = 44;
  localparam SATP_ASID_LO = SATP_PPN_W;
  localparam SATP_MODE_LO = SATP_ASID_LO + LV_ASID_W;

  // PTE permission bits
  localparam PTE_V = 0;
  localparam PTE_R = 1;
  localparam PTE_W = 2;
  localparam PTE_X = 3;
  localparam PTE_U = 4;
  localparam PTE_G = 5;
  localparam PTE_A = 6;

  input wire clk;
  input wire rst_n;

  // Lookup from the cache
  input wire lv_tlb_req_valid_f0;
  input wire [LV_VA_W-1:0] lv_tlb_req_vaddr_f0;
  input wire lv_tlb_req_pf_f0;
  input wire lv_tlb_kill_f1;
  output wire lv_tlb_resp_valid_f1;
  output wire [LV_PPN_W-1:0] lv_tlb_resp_ppn_f1;
  output wire [LV_FLT_W-1:0] lv_tlb_resp_flt_f1;
  output wire lv_tlb_resp_miss_f1;

  // Back-end redirect
  input wire lv_bred_valid;
  input wire [LV_BRK_W-1:0] lv_bred_kind;
  input wire [LV_PRIV_W-1:0] lv_bred_priv;
  input wire [LV_XLEN-1:0] lv_bred_satp;
  input wire lv_bred_sf_vaddr_valid;
  // Only the VPN bits of an SFENCE address are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LV_VA_W-1:0] lv_bred_sf_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lv_bred_sf_asid_valid;
  input wire [LV_ASID_W-1:0] lv_bred_sf_asid;

  // Page-table walker
  output wire lv_ptw_req_valid;
  input wire lv_ptw_req_ready;
  output wire [LV_VA_W-1:0] lv_ptw_req_vaddr;
  output wire [LV_XLEN-1:0] lv_ptw_req_satp;
  output wire [LV_PRIV_W-1:0] lv_ptw_req_priv;
  input wire lv_ptw_resp_valid;
  input wire [LV_PPN_W-1:0] lv_ptw_resp_ppn;
  input wire [LVL_W-1:0] lv_ptw_resp_level;
  // D, W and R take no part in an instruction fetch
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PERM_W-1:0] lv_ptw_resp_perm;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire lv_ptw_resp_pf;
  input wire lv_ptw_resp_af;

  // ===========================================================================
  // Translation helpers
  // ===========================================================================

  // PPN of the 4 KiB page, superpage PPN bits replaced by VPN bits
  function [LV_PPN_W-1:0] page_ppn;
    input [LV_PPN_W-1:0] ppn;
    input [LVL_W-1:0] level;
    input [LV_VPN_W-1:0] vpn;
    reg [LV_PPN_W-1:0] low_mask;
    begin
      low_mask = ~({LV_PPN_W{1'b1}} << (VPN_PART_W * level));
      page_ppn = (ppn & ~low_mask) | ({{(LV_PPN_W - LV_VPN_W) {1'b0}}, vpn} & low_mask);
    end
  endfunction

  // A superpage PPN must have its low VPN-part bits clear
  function ppn_misaligned;
    input [LV_PPN_W-1:0] ppn;
    input [LVL_W-1:0] level;
    reg [LV_PPN_W-1:0] low_mask;
    begin
      low_mask = ~({LV_PPN_W{1'b1}} << (VPN_PART_W * level));
      ppn_misaligned = |(ppn & low_mask);
    end
  endfunction

  // X and A are needed, U must match the mode, S never runs user pages
  function perm_fault;
    input [LV_PRIV_W-1:0] priv;
    input user;
    input exec;
    input accessed;
    begin
      perm_fault = !exec || !accessed || ((priv == LV_PRIV_U) && !user) ||
          ((priv == LV_PRIV_S) && user);
    end
  endfunction

  // ===========================================================================
  // Privilege and satp
  // ===========================================================================

  reg [LV_PRIV_W-1:0] lv_priv_q;
  reg [LV_XLEN-1:0] lv_satp_q;
  wire [SATP_MODE_W-1:0] lv_satp_mode;
  wire lv_sv39;
  wire lv_sv48;
  wire lv_translate;
  wire lv_sfence;

  assign lv_satp_mode = lv_satp_q[SATP_MODE_LO+:SATP_MODE_W];
  assign lv_sv39 = lv_satp_mode == LV_SATP_SV39;
  assign lv_sv48 = lv_satp_mode == LV_SATP_SV48;
  assign lv_translate = (lv_priv_q != LV_PRIV_M) && (lv_sv39 || lv_sv48);
  assign lv_sfence = lv_bred_valid && (lv_bred_kind == LV_BRK_SFENCE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_priv_q <= LV_PRIV_M;
      lv_satp_q <= {LV_XLEN{1'b0}};
    end else if (lv_bred_valid) begin
      lv_priv_q <= lv_bred_priv;
      lv_satp_q <= lv_bred_satp;
    end
  end

  // ===========================================================================
  // Lookup, new request or retry of the waiting one
  // ===========================================================================

  reg lv_wait_f1_q;
  reg [LV_VA_W-1:0] lv_vaddr_f1_q;
  reg lv_walk_busy_q;
  reg lv_walk_req_q;
  reg lv_walk_owner_q;
  reg lv_walk_drop_q;
  reg [LV_VA_W-1:0] lv_walk_vaddr_q;
  reg [LV_XLEN-1:0] lv_walk_satp_q;
  reg [LV_PRIV_W-1:0] lv_walk_priv_q;

  wire lv_retry_f0;
  wire lv_lk_valid_f0;
  wire lv_lk_load_f0;
  wire [LV_VA_W-1:0] lv_lk_vaddr_f0;
  wire lv_lk_pf_f0;
  wire lv_lk_hit_f0;
  wire [LV_PPN_W-1:0] lv_lk_ppn_f0;
  wire [LVL_W-1:0] lv_lk_level_f0;
  wire lv_lk_user_f0;
  wire lv_lk_exec_f0;
  wire lv_lk_accessed_f0;
  wire lv_lk_canonical_f0;
  wire lv_lk_answer_f0;
  wire lv_lk_walk_f0;
  reg [LV_PPN_W-1:0] lv_lk_ans_ppn_f0;
  reg [LV_FLT_W-1:0] lv_lk_ans_flt_f0;
  wire lv_lk_ans_miss_f0;
  wire lv_resp_take;
  wire lv_resp_drop;
  wire lv_resp_leaf_bad;
  wire lv_fill;
  wire lv_resp_answer;
  reg [LV_FLT_W-1:0] lv_resp_flt;
  wire [LV_PPN_W-1:0] lv_resp_ppn;

  // The waiting lookup is retried once no walk is outstanding, unless a new
  // request, a kill or a redirect takes the cycle.
  assign lv_retry_f0 = lv_wait_f1_q && !lv_walk_busy_q && !lv_tlb_req_valid_f0 &&
      !lv_tlb_kill_f1 && !lv_bred_valid;
  assign lv_lk_valid_f0 = lv_tlb_req_valid_f0 || lv_retry_f0;

  // The answer fields and the walk fields load on every lookup, the retry
  // included, without the kill, which comes late from the flush. Only the
  // valid, wait and walk state bits obey the kill.
  assign lv_lk_load_f0 = lv_tlb_req_valid_f0 || (lv_wait_f1_q && !lv_walk_busy_q && !lv_bred_valid);
  assign lv_lk_vaddr_f0 = lv_tlb_req_valid_f0 ? lv_tlb_req_vaddr_f0 : lv_vaddr_f1_q;
  assign lv_lk_pf_f0 = lv_tlb_req_valid_f0 && lv_tlb_req_pf_f0;

  // Canonical when every bit above the translated ones copies the top one
  assign lv_lk_canonical_f0 = lv_sv48 ?
      ((&lv_lk_vaddr_f0[LV_VA_W-1:SV48_VA_TOP]) || !(|lv_lk_vaddr_f0[LV_VA_W-1:SV48_VA_TOP])) :
      ((&lv_lk_vaddr_f0[LV_VA_W-1:SV39_VA_TOP]) || !(|lv_lk_vaddr_f0[LV_VA_W-1:SV39_VA_TOP]));

  lv_itlb_array u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .lv_lk_vpn_f0     (lv_lk_vaddr_f0[PAGE_W+:LV_VPN_W]),
      .lv_lk_asid_f0    (lv_satp_q[SATP_ASID_LO+:LV_ASID_W]),
      .lv_lk_hit_f0     (lv_lk_hit_f0),
      .lv_lk_ppn_f0     (lv_lk_ppn_f0),
      .lv_lk_level_f0   (lv_lk_level_f0),
      .lv_lk_user_f0    (lv_lk_user_f0),
      .lv_lk_exec_f0    (lv_lk_exec_f0),
      .lv_lk_accessed_f0(lv_lk_accessed_f0),
      .lv_sf_valid      (lv_sfence),
      .lv_sf_vpn_valid  (lv_bred_sf_vaddr_valid),
      .lv_sf_vpn        (lv_bred_sf_vaddr[PAGE_W+:LV_VPN_W]),
      .lv_sf_asid_valid (lv_bred_sf_asid_valid),
      .lv_sf_asid       (lv_bred_sf_asid),
      .lv_fill_valid    (lv_fill),
      .lv_fill_vpn      (lv_walk_vaddr_q[PAGE_W+:LV_VPN_W]),
      .lv_fill_asid     (lv_walk_satp_q[SATP_ASID_LO+:LV_ASID_W]),
      .lv_fill_global   (lv_ptw_resp_perm[PTE_G]),
      .lv_fill_level    (lv_ptw_resp_level),
      .lv_fill_ppn      (lv_ptw_resp_ppn),
      .lv_fill_user     (lv_ptw_resp_perm[PTE_U]),
      .lv_fill_exec     (lv_ptw_resp_perm[PTE_X]),
      .lv_fill_accessed (lv_ptw_resp_perm[PTE_A])
  );

  // Answer of the lookup
  always @(*) begin
    if (!lv_translate) begin
      lv_lk_ans_ppn_f0 = lv_lk_vaddr_f0[PAGE_W+:LV_PPN_W];
      lv_lk_ans_flt_f0 = (|lv_lk_vaddr_f0[LV_VA_W-1:LV_PA_W]) ? LV_FLT_IAF : LV_FLT_NONE;
    end else if (!lv_lk_canonical_f0) begin
      lv_lk_ans_ppn_f0 = {LV_PPN_W{1'b0}};
      lv_lk_ans_flt_f0 = LV_FLT_IPF;
    end else begin
      lv_lk_ans_ppn_f0 = page_ppn(lv_lk_ppn_f0, lv_lk_level_f0, lv_lk_vaddr_f0[PAGE_W+:LV_VPN_W]);
      lv_lk_ans_flt_f0 = (lv_lk_hit_f0 && perm_fault(lv_priv_q, lv_lk_user_f0, lv_lk_exec_f0,
                                                     lv_lk_accessed_f0)) ? LV_FLT_IPF : LV_FLT_NONE;
    end
  end

  assign lv_lk_answer_f0 = !lv_translate || !lv_lk_canonical_f0 || lv_lk_hit_f0 || lv_lk_pf_f0;
  assign lv_lk_ans_miss_f0 = lv_translate && lv_lk_canonical_f0 && !lv_lk_hit_f0;
  assign lv_lk_walk_f0 = lv_lk_valid_f0 && !lv_lk_answer_f0 && !lv_walk_busy_q;

  // ===========================================================================
  // Walk response
  // ===========================================================================

  assign lv_resp_take = lv_ptw_resp_valid && lv_walk_busy_q;
  assign lv_resp_drop = lv_walk_drop_q || lv_sfence;
  // Writable without readable is a reserved encoding
  assign lv_resp_leaf_bad = !lv_ptw_resp_perm[PTE_V] ||
      (lv_ptw_resp_perm[PTE_W] && !lv_ptw_resp_perm[PTE_R]) ||
      ppn_misaligned(lv_ptw_resp_ppn, lv_ptw_resp_level);
  assign lv_fill = lv_resp_take && !lv_resp_drop && !lv_ptw_resp_pf && !lv_ptw_resp_af &&
      !lv_resp_leaf_bad;
  assign lv_resp_answer = lv_resp_take && !lv_resp_drop && lv_walk_owner_q;
  assign lv_resp_ppn = page_ppn(
      lv_ptw_resp_ppn, lv_ptw_resp_level, lv_walk_vaddr_q[PAGE_W+:LV_VPN_W]
  );

  always @(*) begin
    if (lv_ptw_resp_af) begin
      lv_resp_flt = LV_FLT_IAF;
    end else if (lv_ptw_resp_pf || lv_resp_leaf_bad || perm_fault(
            lv_walk_priv_q,
            lv_ptw_resp_perm[PTE_U],
            lv_ptw_resp_perm[PTE_X],
            lv_ptw_resp_perm[PTE_A]
        )) begin
      lv_resp_flt = LV_FLT_IPF;
    end else begin
      lv_resp_flt = LV_FLT_NONE;
    end
  end

  // ===========================================================================
  // f1 answer register
  // ===========================================================================

  reg lv_resp_valid_q;
  reg [LV_PPN_W-1:0] lv_resp_ppn_q;
  reg [LV_FLT_W-1:0] lv_resp_flt_q;
  reg lv_resp_miss_q;

  // A new lookup replaces the f1 one, a kill empties it, and a walk answer
  // fills it only while neither happens.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_resp_valid_q <= 1'b0;
      lv_wait_f1_q    <= 1'b0;
    end else if (lv_lk_valid_f0) begin
      lv_resp_valid_q <= lv_lk_answer_f0;
      lv_wait_f1_q    <= !lv_lk_answer_f0;
    end else if (lv_tlb_kill_f1) begin
      lv_resp_valid_q <= 1'b0;
      lv_wait_f1_q    <= 1'b0;
    end else if (lv_resp_answer) begin
      lv_resp_valid_q <= 1'b1;
      lv_wait_f1_q    <= 1'b0;
    end
  end

  // The fields mean nothing while lv_resp_valid_q is low, so a kill does not
  // hold them. The address of a killed retry is its own.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_resp_ppn_q  <= {LV_PPN_W{1'b0}};
      lv_resp_flt_q  <= LV_FLT_NONE;
      lv_resp_miss_q <= 1'b0;
      lv_vaddr_f1_q  <= {LV_VA_W{1'b0}};
    end else if (lv_lk_load_f0) begin
      lv_resp_ppn_q  <= lv_lk_ans_ppn_f0;
      lv_resp_flt_q  <= lv_lk_ans_flt_f0;
      lv_resp_miss_q <= lv_lk_ans_miss_f0;
      lv_vaddr_f1_q  <= lv_lk_vaddr_f0;
    end else if (lv_resp_answer) begin
      lv_resp_ppn_q  <= lv_resp_ppn;
      lv_resp_flt_q  <= lv_resp_flt;
      lv_resp_miss_q <= 1'b0;
    end
  end

  assign lv_tlb_resp_valid_f1 = lv_resp_valid_q;
  assign lv_tlb_resp_ppn_f1   = lv_resp_ppn_q;
  assign lv_tlb_resp_flt_f1   = lv_resp_flt_q;
  assign lv_tlb_resp_miss_f1  = lv_resp_miss_q;

  // ===========================================================================
  // Walk
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_walk_busy_q  <= 1'b0;
      lv_walk_req_q   <= 1'b0;
      lv_walk_owner_q <= 1'b0;
      lv_walk_drop_q  <= 1'b0;
    end else begin
      if (lv_lk_walk_f0) begin
        lv_walk_busy_q  <= 1'b1;
        lv_walk_req_q   <= 1'b1;
        lv_walk_owner_q <= 1'b1;
        lv_walk_drop_q  <= 1'b0;
      end else begin
        if (lv_resp_take) begin
          lv_walk_busy_q <= 1'b0;
          lv_walk_req_q  <= 1'b0;
          lv_walk_drop_q <= 1'b0;
        end else begin
          if (lv_walk_req_q && lv_ptw_req_ready) begin
            lv_walk_req_q <= 1'b0;
          end

          if (lv_sfence && lv_walk_busy_q) begin
            lv_walk_drop_q <= 1'b1;
          end
        end

        // The f1 lookup that asked for the walk is gone or answered
        if (lv_resp_take || lv_tlb_req_valid_f0 || lv_tlb_kill_f1) begin
          lv_walk_owner_q <= 1'b0;
        end
      end
    end
  end

  // The walk fields take every lookup while no walk is outstanding, so that
  // neither the array answer nor the kill reaches their enable
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_walk_vaddr_q <= {LV_VA_W{1'b0}};
      lv_walk_satp_q  <= {LV_XLEN{1'b0}};
      lv_walk_priv_q  <= LV_PRIV_M;
    end else if (lv_lk_load_f0 && !lv_walk_busy_q) begin
      lv_walk_vaddr_q <= lv_lk_vaddr_f0;
      lv_walk_satp_q  <= lv_satp_q;
      lv_walk_priv_q  <= lv_priv_q;
    end
  end

  assign lv_ptw_req_valid = lv_walk_req_q;
  assign lv_ptw_req_vaddr = lv_walk_vaddr_q;
  assign lv_ptw_req_satp  = lv_walk_satp_q;
  assign lv_ptw_req_priv  = lv_walk_priv_q;

endmodule
