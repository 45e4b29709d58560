// =============================================================================
// lv_conv.v : convergence learner on the decoded stream
// =============================================================================

module lv_conv (
    clk,
    rst_n,
    lv_flush_all,
    lv_ctl_learn_win,
    lv_crit_cand_valid,
    lv_crit_cand_pc,
    lv_conv_cand_ready,
    lv_de_valid,
    lv_de_ready,
    lv_de_pc,
    lv_de_rvc,
    lv_de_imm,
    lv_de_fu,
    lv_de_op,
    lv_de_cfi,
    lv_de_pred_taken,
    lv_de_pred_target,
    lv_de_role,
    lv_conv_done_valid,
    lv_conv_done_pc,
    lv_conv_done_ok,
    lv_conv_wr_valid,
    lv_conv_wr_pc,
    lv_conv_wr_type,
    lv_conv_wr_backward,
    lv_conv_wr_target,
    lv_conv_wr_reconv,
    lv_conv_wr_size
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lv_params.vh"
  `include "lv_uop.vh"
  `include "lv_ctl.vh"
  `include "lv_pred.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LV_DISP_N;
  localparam POS_W = LV_CTL_LEARN_WIN_W;
  localparam LIFE_W = 15;
  localparam SIZE_SUM_W = POS_W + 1;

  // Stages
  localparam ST_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_INIT = 3'd1;
  localparam ST_NT1 = 3'd2;
  localparam ST_T2 = 3'd3;
  localparam ST_T3 = 3'd4;
  localparam ST_NT3 = 3'd5;
  localparam ST_BK = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire lv_flush_all;
  input wire [LV_CTL_LEARN_WIN_W-1:0] lv_ctl_learn_win;

  // Candidate from the critical table
  input wire lv_crit_cand_valid;
  input wire [LV_VA_W-1:0] lv_crit_cand_pc;
  output wire lv_conv_cand_ready;

  // Decoded group toward rename
  input wire [N-1:0] lv_de_valid;
  input wire lv_de_ready;
  input wire [N*LV_VA_W-1:0] lv_de_pc;
  input wire [N-1:0] lv_de_rvc;
  input wire [N*32-1:0] lv_de_imm;
  input wire [N*LV_FU_W-1:0] lv_de_fu;
  input wire [N*LV_OP_W-1:0] lv_de_op;
  input wire [N*LV_CFI_W-1:0] lv_de_cfi;
  input wire [N-1:0] lv_de_pred_taken;
  input wire [N*LV_VA_W-1:0] lv_de_pred_target;
  input wire [N*LV_ROLE_W-1:0] lv_de_role;

  // Result
  output reg lv_conv_done_valid;
  output reg [LV_VA_W-1:0] lv_conv_done_pc;
  output reg lv_conv_done_ok;
  output reg lv_conv_wr_valid;
  output reg [LV_VA_W-1:0] lv_conv_wr_pc;
  output reg [LV_CONV_W-1:0] lv_conv_wr_type;
  output reg lv_conv_wr_backward;
  output reg [LV_VA_W-1:0] lv_conv_wr_target;
  output reg [LV_VA_W-1:0] lv_conv_wr_reconv;
  output reg [LV_SIZE_W-1:0] lv_conv_wr_size;

  // ===========================================================================
  // Stream register
  // ===========================================================================

  reg  [        N-1:0] lv_in_valid_q;
  reg  [N*LV_VA_W-1:0] lv_in_pc_q;
  reg  [        N-1:0] lv_in_rvc_q;
  reg  [     N*32-1:0] lv_in_imm_q;
  reg  [        N-1:0] lv_in_br_q;
  reg  [        N-1:0] lv_in_jkind_q;
  reg  [        N-1:0] lv_in_ijmp_q;
  reg  [        N-1:0] lv_in_bad_q;
  reg  [        N-1:0] lv_in_plain_q;
  reg  [        N-1:0] lv_in_taken_q;
  reg  [N*LV_VA_W-1:0] lv_in_target_q;

  wire                 lv_take_de = lv_de_ready && !lv_flush_all;
  wire [        N-1:0] lv_bad_de;

  genvar slot;
  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_class
      wire [LV_FU_W-1:0] lv_fu = lv_de_fu[slot*LV_FU_W+:LV_FU_W];
      wire [LV_OP_W-1:0] lv_op = lv_de_op[slot*LV_OP_W+:LV_OP_W];
      wire [LV_CFI_W-1:0] lv_cfi = lv_de_cfi[slot*LV_CFI_W+:LV_CFI_W];
      wire lv_sys_bad = (lv_fu == LV_FU_SYS) && (lv_op != LV_OP_WFI);

      // Calls, returns, CSR, AMO, system and fence micro-ops and nested guards
      assign lv_bad_de[slot] = (lv_cfi == LV_CFI_CALL) || (lv_cfi == LV_CFI_ICALL) ||
          (lv_cfi == LV_CFI_RET) || (lv_fu == LV_FU_CSR) || (lv_fu == LV_FU_AMO) || lv_sys_bad ||
          (lv_de_role[slot*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_GUARD);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_in_valid_q <= {N{1'b0}};
    end else begin
      lv_in_valid_q <= lv_take_de ? lv_de_valid : {N{1'b0}};
    end
  end

  integer idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_in_pc_q     <= {(N * LV_VA_W) {1'b0}};
      lv_in_rvc_q    <= {N{1'b0}};
      lv_in_imm_q    <= {(N * 32) {1'b0}};
      lv_in_br_q     <= {N{1'b0}};
      lv_in_jkind_q  <= {N{1'b0}};
      lv_in_ijmp_q   <= {N{1'b0}};
      lv_in_bad_q    <= {N{1'b0}};
      lv_in_plain_q  <= {N{1'b0}};
      lv_in_taken_q  <= {N{1'b0}};
      lv_in_target_q <= {(N * LV_VA_W) {1'b0}};
    end else if (lv_take_de && (|lv_de_valid)) begin
      lv_in_pc_q     <= lv_de_pc;
      lv_in_rvc_q    <= lv_de_rvc;
      lv_in_imm_q    <= lv_de_imm;
      lv_in_bad_q    <= lv_bad_de;
      lv_in_taken_q  <= lv_de_pred_taken;
      lv_in_target_q <= lv_de_pred_target;
      for (idx = 0; idx < N; idx = idx + 1) begin
        lv_in_br_q[idx] <= lv_de_cfi[idx*LV_CFI_W+:LV_CFI_W] == LV_CFI_BR;
        lv_in_jkind_q[idx] <= (lv_de_cfi[idx*LV_CFI_W+:LV_CFI_W] == LV_CFI_BR) ||
            (lv_de_cfi[idx*LV_CFI_W+:LV_CFI_W] == LV_CFI_JAL);
        lv_in_ijmp_q[idx] <= lv_de_cfi[idx*LV_CFI_W+:LV_CFI_W] == LV_CFI_JALR;
        lv_in_plain_q[idx] <= lv_de_role[idx*LV_ROLE_W+:LV_ROLE_W] == LV_ROLE_NONE;
      end
    end
  end

  // ===========================================================================
  // Candidate state
  // ===========================================================================

  reg [ST_W-1:0] lv_stage_q;
  reg lv_watch_q;
  reg [POS_W-1:0] lv_pos_q;
  reg [LV_VA_W-1:0] lv_cand_pc_q;
  reg [LV_VA_W-1:0] lv_target_q;
  reg lv_len4_q;
  reg [LV_VA_W-1:0] lv_reconv_q;
  reg [POS_W-1:0] lv_part_q;
  reg [POS_W-1:0] lv_win_q;
  reg [LIFE_W-1:0] lv_life_q;

  // Match PC of the stage. T3 has none, and its lv_reconv_q is stale
  wire [  LV_VA_W-1:0] lv_match_pc = (lv_stage_q == ST_NT1) ? lv_target_q :
      (lv_stage_q == ST_BK) ? lv_cand_pc_q : lv_reconv_q;

  wire [N-1:0] lv_hit_cand;
  wire [N-1:0] lv_hit_match;
  wire [N-1:0] lv_above;
  wire [N-1:0] lv_between;

  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_cmp
      wire [LV_VA_W-1:0] lv_pc = lv_in_pc_q[slot*LV_VA_W+:LV_VA_W];
      wire [LV_VA_W-1:0] lv_tgt = lv_in_target_q[slot*LV_VA_W+:LV_VA_W];

      assign lv_hit_cand[slot]  = lv_pc == lv_cand_pc_q;
      assign lv_hit_match[slot] = (lv_stage_q != ST_T3) && (lv_pc == lv_match_pc);
      assign lv_above[slot]     = lv_tgt > lv_target_q;
      assign lv_between[slot]   = (lv_tgt > lv_cand_pc_q) && (lv_tgt < lv_target_q);
    end
  endgenerate

  // Taken target and direction of the instance that INIT takes
  reg [2:0] lv_inst_slot;

  always @* begin
    lv_inst_slot = 3'd0;
    for (idx = N - 1; idx >= 0; idx = idx - 1) begin
      if (lv_in_valid_q[idx] && lv_hit_cand[idx]) begin
        lv_inst_slot = idx[2:0];
      end
    end
  end

  wire [31:0] lv_inst_imm = lv_in_imm_q[lv_inst_slot*32+:32];
  wire [LV_VA_W-1:0] lv_inst_target = lv_in_pc_q[lv_inst_slot*LV_VA_W+:LV_VA_W] +
      {{(LV_VA_W - 32) {lv_inst_imm[31]}}, lv_inst_imm};
  wire lv_inst_back = lv_inst_imm[31] || (lv_inst_imm == 32'd0);

  // ===========================================================================
  // Group processing
  // ===========================================================================

  reg [ST_W-1:0] lv_stage_c;
  reg lv_watch_c;
  reg [POS_W-1:0] lv_pos_c;
  reg [LV_VA_W-1:0] lv_reconv_c;
  reg [POS_W-1:0] lv_part_c;
  reg lv_init_c;
  reg lv_stop_c;
  reg lv_want_c;
  reg lv_confirm_c;
  reg lv_reject_c;
  reg [LV_CONV_W-1:0] lv_type_c;
  reg [SIZE_SUM_W-1:0] lv_size_c;
  reg [LIFE_W-1:0] lv_life_c;
  integer sel;

  always @* begin
    lv_stage_c   = lv_stage_q;
    lv_watch_c   = lv_watch_q;
    lv_pos_c     = lv_pos_q;
    lv_reconv_c  = lv_reconv_q;
    lv_part_c    = lv_part_q;
    lv_init_c    = 1'b0;
    lv_stop_c    = (lv_stage_q == ST_IDLE);
    lv_confirm_c = 1'b0;
    lv_reject_c  = 1'b0;
    lv_type_c    = LV_CONV_NONE;
    lv_size_c    = {SIZE_SUM_W{1'b0}};
    lv_life_c    = lv_life_q;

    for (sel = 0; sel < N; sel = sel + 1) begin
      if (lv_in_valid_q[sel] && !lv_stop_c) begin
        lv_life_c = lv_life_c + 1'b1;
        lv_want_c = (lv_stage_c == ST_T2) || (lv_stage_c == ST_T3) || (lv_stage_c == ST_BK);

        // Waiting for an instance
        if (!lv_watch_c) begin
          if (lv_hit_cand[sel]) begin
            if (!lv_in_br_q[sel]) begin
              lv_reject_c = 1'b1;
              lv_stop_c   = 1'b1;
            end else if (lv_in_plain_q[sel]) begin
              if (lv_stage_c == ST_INIT) begin
                lv_init_c  = 1'b1;
                lv_stage_c = lv_inst_back ? ST_BK : ST_NT1;
                lv_stop_c  = 1'b1;
              end else if (lv_in_taken_q[sel] == lv_want_c) begin
                lv_watch_c = 1'b1;
                lv_pos_c   = {POS_W{1'b0}};
              end
            end
          end

          // Watching
        end else begin
          lv_pos_c = lv_pos_c + 1'b1;
          if (lv_hit_match[sel]) begin
            lv_confirm_c = 1'b1;
            lv_stop_c    = 1'b1;
            case (lv_stage_c)
              ST_NT1: begin
                lv_type_c   = LV_CONV_TYPE1;
                lv_reconv_c = lv_target_q;
                lv_size_c   = {1'b0, lv_pos_c} - 1'b1;
              end
              ST_BK: begin
                lv_type_c = LV_CONV_TYPE1;
                lv_size_c = {1'b0, lv_pos_c};
              end
              ST_T2: begin
                lv_type_c = LV_CONV_TYPE2;
                lv_size_c = {1'b0, lv_part_c} + {1'b0, lv_pos_c} - 1'b1;
              end
              default: begin
                lv_type_c = LV_CONV_TYPE3;
                lv_size_c = {1'b0, lv_part_c} + {1'b0, lv_pos_c} - 1'b1;
              end
            endcase
          end else if (lv_in_bad_q[sel] || lv_hit_cand[sel] ||
                       (lv_in_taken_q[sel] && lv_in_ijmp_q[sel])) begin
            lv_reject_c = 1'b1;
            lv_stop_c   = 1'b1;
          end else if ((lv_stage_c == ST_NT1) && lv_in_taken_q[sel] && lv_in_jkind_q[sel] &&
                       lv_above[sel]) begin
            lv_reconv_c = lv_in_target_q[sel*LV_VA_W+:LV_VA_W];
            lv_part_c   = lv_pos_c;
            lv_stage_c  = ST_T2;
            lv_watch_c  = 1'b0;
            lv_stop_c   = 1'b1;
          end else if ((lv_stage_c == ST_T3) && lv_in_taken_q[sel] && lv_in_jkind_q[sel] &&
                       lv_between[sel]) begin
            lv_reconv_c = lv_in_target_q[sel*LV_VA_W+:LV_VA_W];
            lv_part_c   = lv_pos_c;
            lv_stage_c  = ST_NT3;
            lv_watch_c  = 1'b0;
            lv_stop_c   = 1'b1;
          end else if (lv_pos_c == lv_win_q) begin
            lv_watch_c = 1'b0;
            lv_stop_c  = 1'b1;
            if ((lv_stage_c == ST_NT1) || (lv_stage_c == ST_T2)) begin
              lv_stage_c = ST_T3;
            end else begin
              lv_reject_c = 1'b1;
            end
          end
        end
      end
    end

    // A candidate held too long is given up
    if ((lv_stage_q != ST_IDLE) && !lv_confirm_c && lv_life_c[LIFE_W-1]) begin
      lv_reject_c = 1'b1;
    end
  end

  // Size code of both paths together
  wire [LV_SIZE_W-1:0] lv_size_code = (lv_size_c <= 7'd8) ? 2'd0 : (lv_size_c <= 7'd16) ? 2'd1 :
      (lv_size_c <= 7'd24) ? 2'd2 : 2'd3;

  wire lv_process = (|lv_in_valid_q) && !lv_flush_all;
  wire lv_finish = lv_process && (lv_confirm_c || lv_reject_c);
  wire lv_accept = (lv_stage_q == ST_IDLE) && lv_crit_cand_valid;

  // Clamp the programmed window to its legal range
  wire [POS_W-1:0] lv_win_clamp =
      (lv_ctl_learn_win < LV_CTL_LEARN_WIN_MIN[POS_W-1:0]) ? LV_CTL_LEARN_WIN_MIN[POS_W-1:0] :
      (lv_ctl_learn_win > LV_CTL_LEARN_WIN_MAX[POS_W-1:0]) ? LV_CTL_LEARN_WIN_MAX[POS_W-1:0] :
      lv_ctl_learn_win;

  assign lv_conv_cand_ready = (lv_stage_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_stage_q   <= ST_IDLE;
      lv_watch_q   <= 1'b0;
      lv_pos_q     <= {POS_W{1'b0}};
      lv_cand_pc_q <= {LV_VA_W{1'b0}};
      lv_target_q  <= {LV_VA_W{1'b0}};
      lv_len4_q    <= 1'b0;
      lv_reconv_q  <= {LV_VA_W{1'b0}};
      lv_part_q    <= {POS_W{1'b0}};
      lv_win_q     <= {POS_W{1'b0}};
      lv_life_q    <= {LIFE_W{1'b0}};
    end else if (lv_accept) begin
      lv_stage_q   <= ST_INIT;
      lv_watch_q   <= 1'b0;
      lv_cand_pc_q <= lv_crit_cand_pc;
      lv_win_q     <= lv_win_clamp;
      lv_life_q    <= {LIFE_W{1'b0}};
    end else if (lv_flush_all) begin
      lv_watch_q <= 1'b0;
    end else if (lv_finish) begin
      lv_stage_q <= ST_IDLE;
      lv_watch_q <= 1'b0;
    end else if (lv_process) begin
      lv_stage_q  <= lv_stage_c;
      lv_watch_q  <= lv_watch_c;
      lv_pos_q    <= lv_pos_c;
      lv_reconv_q <= lv_reconv_c;
      lv_part_q   <= lv_part_c;
      lv_life_q   <= lv_life_c;
      if (lv_init_c) begin
        lv_target_q <= lv_inst_target;
        lv_len4_q   <= !lv_in_rvc_q[lv_inst_slot];
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  wire lv_back_done = (lv_stage_q == ST_BK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_conv_done_valid  <= 1'b0;
      lv_conv_done_pc     <= {LV_VA_W{1'b0}};
      lv_conv_done_ok     <= 1'b0;
      lv_conv_wr_valid    <= 1'b0;
      lv_conv_wr_pc       <= {LV_VA_W{1'b0}};
      lv_conv_wr_type     <= LV_CONV_NONE;
      lv_conv_wr_backward <= 1'b0;
      lv_conv_wr_target   <= {LV_VA_W{1'b0}};
      lv_conv_wr_reconv   <= {LV_VA_W{1'b0}};
      lv_conv_wr_size     <= {LV_SIZE_W{1'b0}};
    end else begin
      lv_conv_done_valid <= lv_finish;
      lv_conv_done_ok    <= lv_finish && lv_confirm_c;
      lv_conv_wr_valid   <= lv_finish && lv_confirm_c;
      if (lv_finish) begin
        lv_conv_done_pc <= lv_cand_pc_q;
        lv_conv_wr_pc <= lv_cand_pc_q;
        lv_conv_wr_type <= lv_type_c;
        lv_conv_wr_backward <= lv_back_done;
        lv_conv_wr_target <= lv_target_q;
        lv_conv_wr_reconv   <= lv_back_done ?
            (lv_cand_pc_q + (lv_len4_q ? 64'd4 : 64'd2)) : lv_reconv_c;
        lv_conv_wr_size <= lv_size_code;
      end
    end
  end

endmodule
