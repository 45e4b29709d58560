// =============================================================================
// lv_uopc_bld.v : build collector and build queue
// =============================================================================

module lv_uopc_bld (
    clk,
    rst_n,
    lv_flush_all,
    lv_mask_q,
    lv_inval,
    lv_en,
    lv_asid,
    lv_priv,
    lv_de_valid,
    lv_de_ready,
    lv_de_src,
    lv_de_pc,
    lv_de_off,
    lv_de_tail,
    lv_de_insn,
    lv_de_rvc,
    lv_de_ftq_idx,
    lv_de_blk_end,
    lv_de_fu,
    lv_de_op,
    lv_de_imm,
    lv_de_use_imm,
    lv_de_src1_valid,
    lv_de_src1_class,
    lv_de_src1_lreg,
    lv_de_src2_valid,
    lv_de_src2_class,
    lv_de_src2_lreg,
    lv_de_src3_valid,
    lv_de_src3_class,
    lv_de_src3_lreg,
    lv_de_dst_valid,
    lv_de_dst_class,
    lv_de_dst_lreg,
    lv_de_cfi,
    lv_de_ckpt_valid,
    lv_de_flt,
    lv_sel_set,
    lv_sel_key,
    lv_sel_range,
    lv_sel_skip,
    lv_sel_way0,
    lv_sel_way1,
    lv_bw_req,
    lv_bw_row,
    lv_bw_data,
    lv_bw_go,
    lv_tw_set,
    lv_tw_way,
    lv_tw_key,
    lv_tw_info,
    lv_evt_build,
    lv_evt_drop
);

  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_uopc.vh"

  localparam DN = LV_DISP_N;
  localparam UOPS = LV_UC_BLK_UOPS;
  localparam LINE = LV_UC_LINE_UOPS;
  localparam REC_W = LV_UC_REC_W;
  localparam OFF_W = LV_FB_HW_W;
  localparam END_W = LV_FB_END_W;
  localparam SET_W = LV_UC_SET_W;
  localparam WAY_W = LV_UC_WAY_W;
  localparam KEY_W = LV_UC_KEY_W;
  localparam INFO_W = LV_UC_INFO_W;
  localparam SEG_W = 3;
  localparam SEGS = 1 << SEG_W;

  // Block layout, in the collector and the build queue
  localparam B_REC = 0;
  localparam B_CNT = B_REC + UOPS * REC_W;
  localparam B_PC = B_CNT + END_W;
  localparam B_TAIL = B_PC + LV_VA_W;
  localparam B_ASID = B_TAIL + 1;
  localparam B_PRIV = B_ASID + LV_ASID_W;
  localparam B_END = B_PRIV + LV_PRIV_W;
  localparam B_STRAD = B_END + END_W;
  localparam B_W = B_STRAD + 1;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_FTQ_N-1:0] lv_mask_q;
  input wire lv_inval;
  input wire lv_en;
  input wire [LV_ASID_W-1:0] lv_asid;
  input wire [LV_PRIV_W-1:0] lv_priv;

  // Decode output bus
  input wire [DN-1:0] lv_de_valid;
  input wire lv_de_ready;
  input wire lv_de_src;
  input wire [DN*LV_VA_W-1:0] lv_de_pc;
  input wire [DN*OFF_W-1:0] lv_de_off;
  input wire [DN-1:0] lv_de_tail;
  input wire [DN*LV_INSN_W-1:0] lv_de_insn;
  input wire [DN-1:0] lv_de_rvc;
  input wire [DN*LV_FTQ_IDX_W-1:0] lv_de_ftq_idx;
  input wire [DN-1:0] lv_de_blk_end;
  input wire [DN*LV_FU_W-1:0] lv_de_fu;
  input wire [DN*LV_OP_W-1:0] lv_de_op;
  input wire [DN*LV_IMM_W-1:0] lv_de_imm;
  input wire [DN-1:0] lv_de_use_imm;
  input wire [DN-1:0] lv_de_src1_valid;
  input wire [DN-1:0] lv_de_src1_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src1_lreg;
  input wire [DN-1:0] lv_de_src2_valid;
  input wire [DN-1:0] lv_de_src2_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src2_lreg;
  input wire [DN-1:0] lv_de_src3_valid;
  input wire [DN-1:0] lv_de_src3_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_src3_lreg;
  input wire [DN-1:0] lv_de_dst_valid;
  input wire [DN-1:0] lv_de_dst_class;
  input wire [DN*LV_LREG_W-1:0] lv_de_dst_lreg;
  input wire [DN*LV_CFI_W-1:0] lv_de_cfi;
  input wire [DN-1:0] lv_de_ckpt_valid;
  input wire [DN*LV_FLT_W-1:0] lv_de_flt;

  // Way choice of the head entry
  output wire [SET_W-1:0] lv_sel_set;
  output wire [KEY_W-2:0] lv_sel_key;
  output wire [END_W-1:0] lv_sel_range;
  input wire lv_sel_skip;
  input wire [WAY_W-1:0] lv_sel_way0;
  input wire [WAY_W-1:0] lv_sel_way1;

  // Line write
  output wire lv_bw_req;
  output wire [LV_UC_ROW_ADDR_W-1:0] lv_bw_row;
  output wire [LV_UC_ROW_W-1:0] lv_bw_data;
  input wire lv_bw_go;
  output wire [SET_W-1:0] lv_tw_set;
  output wire [WAY_W-1:0] lv_tw_way;
  output wire [KEY_W-1:0] lv_tw_key;
  output wire [INFO_W-1:0] lv_tw_info;

  output wire lv_evt_build;
  output wire lv_evt_drop;

  // Mask padded to every index value
  wire [(1 << LV_FTQ_IDX_W)-1:0] lv_mask_wide = {
    {((1 << LV_FTQ_IDX_W) - LV_FTQ_N) {1'b0}}, lv_mask_q
  };

  // ===========================================================================
  // Group slots
  // ===========================================================================

  reg [LV_UC_WR_W-1:0] lv_wr_state;
  reg [1:0] lv_bq_count;

  wire [DN-1:0] lv_take = (lv_de_ready && !lv_flush_all) ? lv_de_valid : {DN{1'b0}};
  wire [REC_W-1:0] lv_slot_rec[0:DN-1];
  wire [LV_VA_W-1:0] lv_sstart[0:DN-1];
  wire [OFF_W-1:0] lv_soff[0:DN-1];

  genvar gi;
  generate
    for (gi = 0; gi < DN; gi = gi + 1) begin : g_slot
      assign lv_soff[gi] = lv_de_off[gi*OFF_W+:OFF_W];
      assign lv_slot_rec[gi] = {
        lv_de_ckpt_valid[gi],
        lv_de_cfi[gi*LV_CFI_W+:LV_CFI_W],
        lv_de_dst_lreg[gi*LV_LREG_W+:LV_LREG_W],
        lv_de_dst_class[gi],
        lv_de_dst_valid[gi],
        lv_de_src3_lreg[gi*LV_LREG_W+:LV_LREG_W],
        lv_de_src3_class[gi],
        lv_de_src3_valid[gi],
        lv_de_src2_lreg[gi*LV_LREG_W+:LV_LREG_W],
        lv_de_src2_class[gi],
        lv_de_src2_valid[gi],
        lv_de_src1_lreg[gi*LV_LREG_W+:LV_LREG_W],
        lv_de_src1_class[gi],
        lv_de_src1_valid[gi],
        lv_de_use_imm[gi],
        lv_de_imm[gi*LV_IMM_W+:LV_IMM_W],
        lv_de_op[gi*LV_OP_W+:LV_OP_W],
        lv_de_fu[gi*LV_FU_W+:LV_FU_W],
        lv_de_insn[gi*LV_INSN_W+:LV_INSN_W],
        lv_de_rvc[gi],
        lv_soff[gi]
      };
      assign lv_sstart[gi] = lv_de_pc[gi*LV_VA_W+:LV_VA_W] - {{(LV_VA_W - OFF_W - 1) {1'b0}}, lv_soff[gi], 1'b0};
    end
  endgenerate

  // Open block of the collector
  reg lv_open_q;
  reg [LV_FTQ_IDX_W-1:0] lv_idx_q;
  reg [LV_VA_W-1:0] lv_start_q;
  reg lv_tail_q;
  reg [END_W-1:0] lv_cnt_q;
  reg lv_fetch_q;
  reg lv_bad_q;
  reg [OFF_W-1:0] lv_loff_q;
  reg [REC_W-1:0] lv_rec_q[0:UOPS-1];

  integer s;

  // A slot starts a new block after a block end, where the FTQ index changes
  // and where the offset does not grow, and the block that it leaves open is
  // abandoned. Records of a line are then always in program order.
  reg [SEG_W-1:0] lv_seg[0:DN-1];
  reg [SEG_W-1:0] lv_last_seg;
  reg [DN-1:0] lv_brk;
  reg lv_any;
  always @(*) begin : segment
    reg has_prev;
    reg prev_end;
    reg [LV_FTQ_IDX_W-1:0] prev_idx;
    reg [OFF_W-1:0] prev_off;
    has_prev = lv_open_q;
    prev_end = 1'b0;
    prev_idx = lv_idx_q;
    prev_off = lv_loff_q;
    lv_last_seg = {SEG_W{1'b0}};
    lv_any = 1'b0;
    for (s = 0; s < DN; s = s + 1) begin
      lv_brk[s] = lv_take[s] && has_prev &&
          (prev_end || (lv_de_ftq_idx[s*LV_FTQ_IDX_W+:LV_FTQ_IDX_W] != prev_idx) ||
           (lv_soff[s] <= prev_off));
      lv_seg[s] = lv_last_seg + {{(SEG_W - 1) {1'b0}}, lv_brk[s]};
      if (lv_take[s]) begin
        lv_last_seg = lv_seg[s];
        lv_any = 1'b1;
        has_prev = 1'b1;
        prev_end = lv_de_blk_end[s];
        prev_idx = lv_de_ftq_idx[s*LV_FTQ_IDX_W+:LV_FTQ_IDX_W];
        prev_off = lv_soff[s];
      end
    end
  end

  // ===========================================================================
  // Collector
  // ===========================================================================

  // The open block continues in segment 0 unless the first slot breaks it
  wire lv_cont = lv_open_q && !(|(lv_brk & lv_take & ~((lv_take - 1'b1) & lv_take)));

  // Blocks of the group: segment j holds the slots of its number, and segment
  // 0 also the open block
  reg [END_W-1:0] lv_sbase[0:SEGS-1];
  reg [END_W-1:0] lv_scnt[0:SEGS-1];
  reg [SEGS-1:0] lv_sdone;
  reg [SEGS-1:0] lv_shave;
  reg [SEGS-1:0] lv_sbad;
  reg [SEGS-1:0] lv_sfetch;
  reg [LV_FTQ_IDX_W-1:0] lv_sidx[0:SEGS-1];
  reg [LV_VA_W-1:0] lv_sstart_pc[0:SEGS-1];
  reg [SEGS-1:0] lv_stail;
  reg [OFF_W-1:0] lv_sloff[0:SEGS-1];
  reg [SEGS-1:0] lv_slrvc;
  reg [END_W-1:0] lv_pos[0:DN-1];
  integer j;
  always @(*) begin
    for (j = 0; j < SEGS; j = j + 1) begin
      lv_sbase[j] = (j == 0 && lv_cont) ? lv_cnt_q : {END_W{1'b0}};
      lv_scnt[j] = lv_sbase[j];
      lv_sdone[j] = 1'b0;
      lv_shave[j] = (j == 0) && lv_cont;
      lv_sbad[j] = (j == 0) && lv_cont && lv_bad_q;
      lv_sfetch[j] = (j == 0) && lv_cont && lv_fetch_q;
      lv_sidx[j] = lv_idx_q;
      lv_sstart_pc[j] = lv_start_q;
      lv_stail[j] = lv_tail_q;
      lv_sloff[j] = {OFF_W{1'b0}};
      lv_slrvc[j] = 1'b0;
    end
    for (s = 0; s < DN; s = s + 1) begin
      lv_pos[s] = {END_W{1'b0}};
      for (j = 0; j < SEGS; j = j + 1) begin
        if (lv_take[s] && (lv_seg[s] == j[SEG_W-1:0])) begin
          if (!lv_shave[j]) begin
            lv_sidx[j] = lv_de_ftq_idx[s*LV_FTQ_IDX_W+:LV_FTQ_IDX_W];
            lv_sstart_pc[j] = lv_sstart[s];
            lv_stail[j] = lv_de_tail[s];
            lv_sbad[j] = (lv_soff[s] != {{(OFF_W - 1) {1'b0}}, lv_de_tail[s]});
          end
          lv_shave[j] = 1'b1;
          lv_pos[s] = lv_scnt[j];
          lv_sbad[j] = lv_sbad[j] || (lv_de_flt[s*LV_FLT_W+:LV_FLT_W] != LV_FLT_NONE) ||
              (lv_scnt[j] >= UOPS[END_W-1:0]);
          lv_sfetch[j] = lv_sfetch[j] || (lv_de_src == LV_UC_PATH_FETCH);
          lv_sloff[j] = lv_soff[s];
          lv_slrvc[j] = lv_de_rvc[s];
          lv_sdone[j] = lv_de_blk_end[s];
          lv_scnt[j] = lv_scnt[j] + 1'b1;
        end
      end
    end
  end

  // Records of each block, segment 0 with the open block in front
  reg [REC_W-1:0] lv_srec[0:SEGS-1][0:UOPS-1];
  integer p;
  always @(*) begin
    for (j = 0; j < SEGS; j = j + 1) begin
      for (p = 0; p < UOPS; p = p + 1) begin
        lv_srec[j][p] = (j == 0 && lv_cont && (p < lv_cnt_q)) ? lv_rec_q[p] : {REC_W{1'b0}};
        for (s = 0; s < DN; s = s + 1) begin
          if (lv_take[s] && (lv_seg[s] == j[SEG_W-1:0]) && (lv_pos[s] == p[END_W-1:0])) begin
            lv_srec[j][p] = lv_slot_rec[s];
          end
        end
      end
    end
  end

  // Line range from the last micro-op, limited by the page end
  reg [SEGS-1:0] lv_offer;
  reg [ B_W-1:0] lv_sblk  [0:SEGS-1];
  always @(*) begin
    for (j = 0; j < SEGS; j = j + 1) begin : block
      reg [END_W-1:0] lim;
      reg [END_W-1:0] reach;
      reg strad;
      reg [UOPS*REC_W-1:0] flat;
      lim   = (&lv_sstart_pc[j][11:5]) ? (5'd16 - {1'b0, lv_sstart_pc[j][4:1]}) : 5'd16;
      reach = {1'b0, lv_sloff[j]} + (lv_slrvc[j] ? 5'd1 : 5'd2);
      strad = (reach > lim);
      for (p = 0; p < UOPS; p = p + 1) begin
        flat[p*REC_W+:REC_W] = lv_srec[j][p];
      end
      lv_sblk[j] = {
        strad, strad ? lim : reach, lv_priv, lv_asid, lv_stail[j], lv_sstart_pc[j], lv_scnt[j], flat
      };
      lv_offer[j] = lv_sdone[j] && lv_en && !lv_inval && lv_sfetch[j] && !lv_sbad[j];
    end
  end

  // The block left open after the group
  wire [SEG_W-1:0] lv_oseg = lv_any ? lv_last_seg : {SEG_W{1'b0}};
  wire lv_ostay = lv_any ? (lv_shave[lv_oseg] && !lv_sdone[lv_oseg]) : lv_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_open_q <= 1'b0;
    end else if (lv_flush_all || lv_inval) begin
      lv_open_q <= 1'b0;
    end else begin
      lv_open_q <= lv_ostay && !lv_mask_wide[lv_sidx[lv_oseg]];
    end
  end

  always @(posedge clk) begin
    if (lv_any) begin
      lv_idx_q   <= lv_sidx[lv_oseg];
      lv_start_q <= lv_sstart_pc[lv_oseg];
      lv_tail_q  <= lv_stail[lv_oseg];
      lv_cnt_q   <= lv_scnt[lv_oseg];
      lv_fetch_q <= lv_sfetch[lv_oseg];
      lv_bad_q   <= lv_sbad[lv_oseg];
      lv_loff_q  <= lv_sloff[lv_oseg];
      for (p = 0; p < UOPS; p = p + 1) begin
        lv_rec_q[p] <= lv_srec[lv_oseg][p];
      end
    end
  end

  // ===========================================================================
  // Build queue
  // ===========================================================================

  reg [B_W-1:0] lv_bq_q[0:LV_UC_BQ_N-1];
  reg lv_head_q;
  reg [WAY_W-1:0] lv_way0_q;
  reg [WAY_W-1:0] lv_way1_q;

  // The queue takes the completed blocks in order while it has free entries
  wire lv_flush_bq = lv_inval || !lv_en;
  reg [1:0] lv_push_n;
  reg [B_W-1:0] lv_push_blk[0:LV_UC_BQ_N-1];
  reg lv_drop;
  always @(*) begin
    lv_push_n = 2'd0;
    lv_drop = 1'b0;
    lv_push_blk[0] = lv_sblk[0];
    lv_push_blk[1] = lv_sblk[0];
    for (j = 0; j < SEGS; j = j + 1) begin
      if (lv_offer[j]) begin
        if ({1'b0, lv_bq_count} + {1'b0, lv_push_n} < LV_UC_BQ_N[2:0]) begin
          lv_push_blk[lv_push_n[0]] = lv_sblk[j];
          lv_push_n = lv_push_n + 2'd1;
        end else begin
          lv_drop = 1'b1;
        end
      end
    end
  end

  wire lv_tail_slot = lv_head_q ^ lv_bq_count[0];

  always @(posedge clk) begin
    if (lv_push_n != 2'd0) begin
      lv_bq_q[lv_tail_slot] <= lv_push_blk[0];
    end
    if (lv_push_n == 2'd2) begin
      lv_bq_q[!lv_tail_slot] <= lv_push_blk[1];
    end
  end

  // Head entry fields
  wire [B_W-1:0] lv_hd = lv_bq_q[lv_head_q];
  // Bit 0 of the block start is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LV_VA_W-1:0] lv_hpc = lv_hd[B_PC+:LV_VA_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [END_W-1:0] lv_hcnt = lv_hd[B_CNT+:END_W];
  wire [END_W-1:0] lv_hend = lv_hd[B_END+:END_W];
  wire lv_hstrad = lv_hd[B_STRAD];
  wire lv_htwo = (lv_hcnt > LINE[END_W-1:0]);
  wire [KEY_W-2:0] lv_hkey = {
    lv_hpc[LV_UC_VA_HI_LO+:LV_UC_VA_HI_W],
    lv_hpc[LV_UC_VA_LO_LO+:LV_UC_VA_LO_W],
    lv_hd[B_ASID+:LV_ASID_W],
    lv_hd[B_PRIV+:LV_PRIV_W],
    lv_hd[B_TAIL]
  };

  assign lv_sel_set = lv_hpc[LV_UC_SET_A_LO+:SET_W] ^
      {1'b0, lv_hpc[LV_UC_SET_B_LO+:LV_UC_SET_B_W]} ^ lv_hpc[LV_UC_SET_C_LO+:SET_W];
  assign lv_sel_key = lv_hkey;
  assign lv_sel_range = lv_hend + {{(END_W - 1) {1'b0}}, lv_hstrad};

  // ===========================================================================
  // Write sequence
  // ===========================================================================

  wire lv_part1 = (lv_wr_state == LV_UC_WR_PART1);
  wire [LV_UC_CNT_W-1:0] lv_cnt1 = lv_hcnt[LV_UC_CNT_W-1:0] - LINE[LV_UC_CNT_W-1:0];
  wire [LV_UC_CNT_W-1:0] lv_row_cnt = lv_part1 ? lv_cnt1 :
      (lv_htwo ? LINE[LV_UC_CNT_W-1:0] : lv_hcnt[LV_UC_CNT_W-1:0]);
  wire [LINE*REC_W-1:0] lv_row_rec = lv_part1 ? lv_hd[B_REC+LINE*REC_W+:LINE*REC_W] :
      lv_hd[B_REC+:LINE*REC_W];

  assign lv_bw_req  = (lv_part1 || (lv_wr_state == LV_UC_WR_PART0)) && !lv_flush_bq;
  assign lv_bw_row  = {lv_sel_set, lv_tw_way};
  assign lv_bw_data = {lv_row_cnt, lv_row_rec};
  assign lv_tw_set  = lv_sel_set;
  assign lv_tw_way  = lv_part1 ? lv_way1_q : lv_way0_q;
  assign lv_tw_key  = {lv_hkey, lv_part1};
  assign lv_tw_info = {lv_htwo, lv_hend, lv_hstrad};

  wire lv_skip = (lv_wr_state == LV_UC_WR_SELECT) && lv_sel_skip;
  wire lv_built = (lv_wr_state == LV_UC_WR_PART0) && lv_bw_go;
  wire lv_pop = lv_skip || lv_built;
  wire [1:0] lv_count_next = lv_bq_count - {1'b0, lv_pop} + lv_push_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_wr_state <= LV_UC_WR_IDLE;
      lv_bq_count <= 2'd0;
      lv_head_q   <= 1'b0;
    end else if (lv_flush_bq) begin
      lv_wr_state <= LV_UC_WR_IDLE;
      lv_bq_count <= 2'd0;
      lv_head_q   <= 1'b0;
    end else begin
      lv_bq_count <= lv_count_next;
      lv_head_q   <= lv_head_q ^ lv_pop;
      case (lv_wr_state)
        LV_UC_WR_SELECT: begin
          if (lv_sel_skip) begin
            lv_wr_state <= (lv_count_next != 2'd0) ? LV_UC_WR_SELECT : LV_UC_WR_IDLE;
          end else begin
            lv_wr_state <= lv_htwo ? LV_UC_WR_PART1 : LV_UC_WR_PART0;
          end
        end
        LV_UC_WR_PART1: begin
          if (lv_bw_go) begin
            lv_wr_state <= LV_UC_WR_PART0;
          end
        end
        LV_UC_WR_PART0: begin
          if (lv_bw_go) begin
            lv_wr_state <= (lv_count_next != 2'd0) ? LV_UC_WR_SELECT : LV_UC_WR_IDLE;
          end
        end
        default: begin
          lv_wr_state <= (lv_count_next != 2'd0) ? LV_UC_WR_SELECT : LV_UC_WR_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (lv_wr_state == LV_UC_WR_SELECT) begin
      lv_way0_q <= lv_sel_way0;
      lv_way1_q <= lv_sel_way1;
    end
  end

  assign lv_evt_build = lv_built;
  assign lv_evt_drop  = lv_drop;

endmodule
