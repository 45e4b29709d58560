// =============================================================================
// lv_dec_slot.v : one-instruction decoder into a micro-op
// =============================================================================

module lv_dec_slot (
    lv_insn_de,
    lv_flt_in_de,
    lv_tval_in_de,
    lv_fu_de,
    lv_op_de,
    lv_imm_de,
    lv_use_imm_de,
    lv_src1_valid_de,
    lv_src1_class_de,
    lv_src1_lreg_de,
    lv_src2_valid_de,
    lv_src2_class_de,
    lv_src2_lreg_de,
    lv_src3_valid_de,
    lv_src3_class_de,
    lv_src3_lreg_de,
    lv_dst_valid_de,
    lv_dst_class_de,
    lv_dst_lreg_de,
    lv_cfi_de,
    lv_ckpt_need_de,
    lv_flt_de,
    lv_tval_de
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  // Major opcodes
  localparam OPC_LOAD = 7'b0000011;
  localparam OPC_LOAD_FP = 7'b0000111;
  localparam OPC_MISC_MEM = 7'b0001111;
  localparam OPC_OP_IMM = 7'b0010011;
  localparam OPC_AUIPC = 7'b0010111;
  localparam OPC_OP_IMM_32 = 7'b0011011;
  localparam OPC_STORE = 7'b0100011;
  localparam OPC_STORE_FP = 7'b0100111;
  localparam OPC_AMO = 7'b0101111;
  localparam OPC_OP = 7'b0110011;
  localparam OPC_LUI = 7'b0110111;
  localparam OPC_OP_32 = 7'b0111011;
  localparam OPC_MADD = 7'b1000011;
  localparam OPC_MSUB = 7'b1000111;
  localparam OPC_NMSUB = 7'b1001011;
  localparam OPC_NMADD = 7'b1001111;
  localparam OPC_OP_FP = 7'b1010011;
  localparam OPC_BRANCH = 7'b1100011;
  localparam OPC_JALR = 7'b1100111;
  localparam OPC_JAL = 7'b1101111;
  localparam OPC_SYSTEM = 7'b1110011;

  // Fixed SYSTEM encodings
  localparam INSN_ECALL = 32'h0000_0073;
  localparam INSN_EBREAK = 32'h0010_0073;
  localparam INSN_SRET = 32'h1020_0073;
  localparam INSN_MRET = 32'h3020_0073;
  localparam INSN_WFI = 32'h1050_0073;

  // OP-FP funct5
  localparam FP5_ADD = 5'b00000;
  localparam FP5_SUB = 5'b00001;
  localparam FP5_MUL = 5'b00010;
  localparam FP5_DIV = 5'b00011;
  localparam FP5_SGNJ = 5'b00100;
  localparam FP5_MINMAX = 5'b00101;
  localparam FP5_CVT_FF = 5'b01000;
  localparam FP5_SQRT = 5'b01011;
  localparam FP5_CMP = 5'b10100;
  localparam FP5_CVT_IF = 5'b11000;
  localparam FP5_CVT_FI = 5'b11010;
  localparam FP5_MV_XF = 5'b11100;
  localparam FP5_MV_FX = 5'b11110;

  // AMO funct5
  localparam AMO5_LR = 5'b00010;
  localparam AMO5_SC = 5'b00011;

  input wire [LV_INSN_W-1:0] lv_insn_de;
  input wire [LV_FLT_W-1:0] lv_flt_in_de;
  input wire [LV_VA_W-1:0] lv_tval_in_de;
  output reg [LV_FU_W-1:0] lv_fu_de;
  output reg [LV_OP_W-1:0] lv_op_de;
  output reg [LV_IMM_W-1:0] lv_imm_de;
  output reg lv_use_imm_de;
  output wire lv_src1_valid_de;
  output wire lv_src1_class_de;
  output wire [LV_LREG_W-1:0] lv_src1_lreg_de;
  output wire lv_src2_valid_de;
  output wire lv_src2_class_de;
  output wire [LV_LREG_W-1:0] lv_src2_lreg_de;
  output wire lv_src3_valid_de;
  output wire lv_src3_class_de;
  output wire [LV_LREG_W-1:0] lv_src3_lreg_de;
  output wire lv_dst_valid_de;
  output wire lv_dst_class_de;
  output wire [LV_LREG_W-1:0] lv_dst_lreg_de;
  output reg [LV_CFI_W-1:0] lv_cfi_de;
  output wire lv_ckpt_need_de;
  output wire [LV_FLT_W-1:0] lv_flt_de;
  output wire [LV_VA_W-1:0] lv_tval_de;

  // Instruction fields
  wire [6:0] lv_opc_de = lv_insn_de[6:0];
  wire [4:0] lv_rd_de = lv_insn_de[11:7];
  wire [2:0] lv_f3_de = lv_insn_de[14:12];
  wire [4:0] lv_rs1_de = lv_insn_de[19:15];
  wire [4:0] lv_rs2_de = lv_insn_de[24:20];
  wire [4:0] lv_rs3_de = lv_insn_de[31:27];
  wire [6:0] lv_f7_de = lv_insn_de[31:25];
  wire [4:0] lv_f5_de = lv_insn_de[31:27];
  wire [1:0] lv_fmt_de = lv_insn_de[26:25];

  // Immediate forms
  wire [31:0] lv_imm_i_de = {{20{lv_insn_de[31]}}, lv_insn_de[31:20]};
  wire [31:0] lv_imm_s_de = {{20{lv_insn_de[31]}}, lv_insn_de[31:25], lv_insn_de[11:7]};
  wire [31:0] lv_imm_b_de = {
    {19{lv_insn_de[31]}}, lv_insn_de[31], lv_insn_de[7], lv_insn_de[30:25], lv_insn_de[11:8], 1'b0
  };
  wire [31:0] lv_imm_u_de = {lv_insn_de[31:12], 12'd0};
  wire [31:0] lv_imm_j_de = {
    {11{lv_insn_de[31]}}, lv_insn_de[31], lv_insn_de[19:12], lv_insn_de[20], lv_insn_de[30:21], 1'b0
  };
  wire [31:0] lv_imm_csr_de = {15'd0, lv_insn_de[19:15], lv_insn_de[31:20]};
  wire [31:0] lv_imm_sh6_de = {26'd0, lv_insn_de[25:20]};
  wire [31:0] lv_imm_sh5_de = {27'd0, lv_insn_de[24:20]};

  // Link registers for the return-stack hints
  wire lv_rd_link_de = (lv_rd_de == 5'd1) || (lv_rd_de == 5'd5);
  wire lv_rs1_link_de = (lv_rs1_de == 5'd1) || (lv_rs1_de == 5'd5);

  // Static rounding modes 101 and 110 are reserved, and only S and D exist
  wire lv_rm_ok_de = (lv_f3_de != 3'b101) && (lv_f3_de != 3'b110);
  wire lv_fmt_ok_de = !lv_fmt_de[1];

  // Operand use before the x0 rule
  reg lv_legal_de;
  reg lv_rs1_use_de;
  reg lv_rs1_fp_de;
  reg lv_rs2_use_de;
  reg lv_rs2_fp_de;
  reg lv_rs3_use_de;
  reg lv_rd_use_de;
  reg lv_rd_fp_de;

  always @* begin
    lv_legal_de   = 1'b0;
    lv_fu_de      = LV_FU_NONE;
    lv_op_de      = 6'd0;
    lv_imm_de     = 32'd0;
    lv_use_imm_de = 1'b0;
    lv_rs1_use_de = 1'b0;
    lv_rs1_fp_de  = 1'b0;
    lv_rs2_use_de = 1'b0;
    lv_rs2_fp_de  = 1'b0;
    lv_rs3_use_de = 1'b0;
    lv_rd_use_de  = 1'b0;
    lv_rd_fp_de   = 1'b0;
    lv_cfi_de     = LV_CFI_NONE;

    case (lv_opc_de)

      // Upper immediates
      OPC_LUI: begin
        lv_legal_de   = 1'b1;
        lv_fu_de      = LV_FU_ALU;
        lv_op_de      = LV_OP_LUI;
        lv_imm_de     = lv_imm_u_de;
        lv_use_imm_de = 1'b1;
        lv_rd_use_de  = 1'b1;
      end

      OPC_AUIPC: begin
        lv_legal_de   = 1'b1;
        lv_fu_de      = LV_FU_ALU;
        lv_op_de      = LV_OP_AUIPC;
        lv_imm_de     = lv_imm_u_de;
        lv_use_imm_de = 1'b1;
        lv_rd_use_de  = 1'b1;
      end

      // Jumps and branches
      OPC_JAL: begin
        lv_legal_de   = 1'b1;
        lv_fu_de      = LV_FU_BRU;
        lv_op_de      = LV_OP_JAL;
        lv_imm_de     = lv_imm_j_de;
        lv_use_imm_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        lv_cfi_de     = lv_rd_link_de ? LV_CFI_CALL : LV_CFI_JAL;
      end

      OPC_JALR: begin
        lv_legal_de   = (lv_f3_de == 3'b000);
        lv_fu_de      = LV_FU_BRU;
        lv_op_de      = LV_OP_JALR;
        lv_imm_de     = lv_imm_i_de;
        lv_use_imm_de = 1'b1;
        lv_rs1_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        if (lv_rd_link_de && lv_rs1_link_de && (lv_rd_de != lv_rs1_de)) begin
          lv_cfi_de = LV_CFI_SWAP;
        end else if (lv_rd_link_de) begin
          lv_cfi_de = LV_CFI_ICALL;
        end else if (lv_rs1_link_de) begin
          lv_cfi_de = LV_CFI_RET;
        end else begin
          lv_cfi_de = LV_CFI_JALR;
        end
      end

      OPC_BRANCH: begin
        lv_legal_de   = (lv_f3_de != 3'b010) && (lv_f3_de != 3'b011);
        lv_fu_de      = LV_FU_BRU;
        lv_op_de      = {3'd0, lv_f3_de};
        lv_imm_de     = lv_imm_b_de;
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = 1'b1;
        lv_cfi_de     = LV_CFI_BR;
      end

      // Memory
      OPC_LOAD: begin
        lv_legal_de   = (lv_f3_de != 3'b111);
        lv_fu_de      = LV_FU_LD;
        lv_op_de      = {3'd0, lv_f3_de};
        lv_imm_de     = lv_imm_i_de;
        lv_use_imm_de = 1'b1;
        lv_rs1_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
      end

      OPC_STORE: begin
        lv_legal_de   = !lv_f3_de[2];
        lv_fu_de      = LV_FU_ST;
        lv_op_de      = {3'd0, lv_f3_de};
        lv_imm_de     = lv_imm_s_de;
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = 1'b1;
      end

      OPC_LOAD_FP: begin
        lv_legal_de   = (lv_f3_de == 3'b010) || (lv_f3_de == 3'b011);
        lv_fu_de      = LV_FU_LD;
        lv_op_de      = lv_f3_de[0] ? LV_OP_FLD : LV_OP_FLW;
        lv_imm_de     = lv_imm_i_de;
        lv_use_imm_de = 1'b1;
        lv_rs1_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        lv_rd_fp_de   = 1'b1;
      end

      OPC_STORE_FP: begin
        lv_legal_de   = (lv_f3_de == 3'b010) || (lv_f3_de == 3'b011);
        lv_fu_de      = LV_FU_ST;
        lv_op_de      = lv_f3_de[0] ? LV_OP_FSD : LV_OP_FSW;
        lv_imm_de     = lv_imm_s_de;
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = 1'b1;
        lv_rs2_fp_de  = 1'b1;
      end

      OPC_AMO: begin
        lv_fu_de      = LV_FU_AMO;
        lv_op_de      = {lv_f3_de[0], lv_f5_de};
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = (lv_f5_de != AMO5_LR);
        lv_rd_use_de  = 1'b1;
        case (lv_f5_de)
          AMO5_LR: lv_legal_de = (lv_rs2_de == 5'd0);
          AMO5_SC, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
          5'b11100:
          lv_legal_de = 1'b1;
          default: lv_legal_de = 1'b0;
        endcase
        if ((lv_f3_de != 3'b010) && (lv_f3_de != 3'b011)) begin
          lv_legal_de = 1'b0;
        end
      end

      // Integer arithmetic with an immediate
      OPC_OP_IMM: begin
        lv_fu_de      = LV_FU_ALU;
        lv_use_imm_de = 1'b1;
        lv_rs1_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        lv_imm_de     = lv_imm_i_de;
        lv_legal_de   = 1'b1;
        case (lv_f3_de)
          3'b000: lv_op_de = LV_OP_ADD;
          3'b010: lv_op_de = LV_OP_SLT;
          3'b011: lv_op_de = LV_OP_SLTU;
          3'b100: lv_op_de = LV_OP_XOR;
          3'b110: lv_op_de = LV_OP_OR;
          3'b111: lv_op_de = LV_OP_AND;
          3'b001: begin
            lv_op_de    = LV_OP_SLL;
            lv_imm_de   = lv_imm_sh6_de;
            lv_legal_de = (lv_insn_de[31:26] == 6'b000000);
          end
          default: begin
            lv_op_de    = lv_insn_de[30] ? LV_OP_SRA : LV_OP_SRL;
            lv_imm_de   = lv_imm_sh6_de;
            lv_legal_de = (lv_insn_de[31] == 1'b0) && (lv_insn_de[29:26] == 4'b0000);
          end
        endcase
      end

      OPC_OP_IMM_32: begin
        lv_fu_de      = LV_FU_ALU;
        lv_use_imm_de = 1'b1;
        lv_rs1_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        case (lv_f3_de)
          3'b000: begin
            lv_op_de    = LV_OP_ADDW;
            lv_imm_de   = lv_imm_i_de;
            lv_legal_de = 1'b1;
          end
          3'b001: begin
            lv_op_de    = LV_OP_SLLW;
            lv_imm_de   = lv_imm_sh5_de;
            lv_legal_de = (lv_f7_de == 7'b0000000);
          end
          3'b101: begin
            lv_op_de    = lv_insn_de[30] ? LV_OP_SRAW : LV_OP_SRLW;
            lv_imm_de   = lv_imm_sh5_de;
            lv_legal_de = (lv_f7_de == 7'b0000000) || (lv_f7_de == 7'b0100000);
          end
          default: lv_legal_de = 1'b0;
        endcase
      end

      // Integer register-register, M extension included
      OPC_OP: begin
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        case (lv_f7_de)
          7'b0000000: begin
            lv_legal_de = 1'b1;
            lv_fu_de    = LV_FU_ALU;
            case (lv_f3_de)
              3'b000:  lv_op_de = LV_OP_ADD;
              3'b001:  lv_op_de = LV_OP_SLL;
              3'b010:  lv_op_de = LV_OP_SLT;
              3'b011:  lv_op_de = LV_OP_SLTU;
              3'b100:  lv_op_de = LV_OP_XOR;
              3'b101:  lv_op_de = LV_OP_SRL;
              3'b110:  lv_op_de = LV_OP_OR;
              default: lv_op_de = LV_OP_AND;
            endcase
          end
          7'b0100000: begin
            lv_fu_de    = LV_FU_ALU;
            lv_legal_de = (lv_f3_de == 3'b000) || (lv_f3_de == 3'b101);
            lv_op_de    = lv_f3_de[2] ? LV_OP_SRA : LV_OP_SUB;
          end
          7'b0000001: begin
            lv_legal_de = 1'b1;
            lv_fu_de    = lv_f3_de[2] ? LV_FU_DIV : LV_FU_MUL;
            lv_op_de    = {3'd0, lv_f3_de};
          end
          default: lv_legal_de = 1'b0;
        endcase
      end

      OPC_OP_32: begin
        lv_rs1_use_de = 1'b1;
        lv_rs2_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        case (lv_f7_de)
          7'b0000000: begin
            lv_fu_de = LV_FU_ALU;
            case (lv_f3_de)
              3'b000: begin
                lv_op_de    = LV_OP_ADDW;
                lv_legal_de = 1'b1;
              end
              3'b001: begin
                lv_op_de    = LV_OP_SLLW;
                lv_legal_de = 1'b1;
              end
              3'b101: begin
                lv_op_de    = LV_OP_SRLW;
                lv_legal_de = 1'b1;
              end
              default: lv_legal_de = 1'b0;
            endcase
          end
          7'b0100000: begin
            lv_fu_de    = LV_FU_ALU;
            lv_legal_de = (lv_f3_de == 3'b000) || (lv_f3_de == 3'b101);
            lv_op_de    = lv_f3_de[2] ? LV_OP_SRAW : LV_OP_SUBW;
          end
          7'b0000001: begin
            lv_legal_de = (lv_f3_de == 3'b000) || lv_f3_de[2];
            lv_fu_de    = lv_f3_de[2] ? LV_FU_DIV : LV_FU_MUL;
            lv_op_de    = {3'b001, lv_f3_de};
          end
          default: lv_legal_de = 1'b0;
        endcase
      end

      // Fences and system
      OPC_MISC_MEM: begin
        lv_fu_de    = LV_FU_SYS;
        lv_legal_de = (lv_f3_de == 3'b000) || (lv_f3_de == 3'b001);
        lv_op_de    = lv_f3_de[0] ? LV_OP_FENCE_I : LV_OP_FENCE;
      end

      OPC_SYSTEM: begin
        if (lv_f3_de == 3'b000) begin
          lv_fu_de = LV_FU_SYS;
          if (lv_insn_de == INSN_ECALL) begin
            lv_legal_de = 1'b1;
            lv_op_de    = LV_OP_ECALL;
          end else if (lv_insn_de == INSN_EBREAK) begin
            lv_legal_de = 1'b1;
            lv_op_de    = LV_OP_EBREAK;
          end else if (lv_insn_de == INSN_MRET) begin
            lv_legal_de = 1'b1;
            lv_op_de    = LV_OP_MRET;
          end else if (lv_insn_de == INSN_SRET) begin
            lv_legal_de = 1'b1;
            lv_op_de    = LV_OP_SRET;
          end else if (lv_insn_de == INSN_WFI) begin
            lv_legal_de = 1'b1;
            lv_op_de    = LV_OP_WFI;
          end else if ((lv_f7_de == 7'b0001001) && (lv_rd_de == 5'd0)) begin
            lv_legal_de   = 1'b1;
            lv_op_de      = LV_OP_SFENCE_VMA;
            lv_rs1_use_de = 1'b1;
            lv_rs2_use_de = 1'b1;
          end
        end else if (lv_f3_de != 3'b100) begin
          lv_legal_de   = 1'b1;
          lv_fu_de      = LV_FU_CSR;
          lv_op_de      = {3'd0, lv_f3_de};
          lv_imm_de     = lv_imm_csr_de;
          lv_use_imm_de = lv_f3_de[2];
          lv_rs1_use_de = !lv_f3_de[2];
          lv_rd_use_de  = 1'b1;
        end
      end

      // Fused multiply-add
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        lv_legal_de   = lv_fmt_ok_de && lv_rm_ok_de;
        lv_fu_de      = LV_FU_FMA;
        lv_op_de      = LV_OP_FMADD + {4'd0, lv_opc_de[3:2]};
        lv_rs1_use_de = 1'b1;
        lv_rs1_fp_de  = 1'b1;
        lv_rs2_use_de = 1'b1;
        lv_rs2_fp_de  = 1'b1;
        lv_rs3_use_de = 1'b1;
        lv_rd_use_de  = 1'b1;
        lv_rd_fp_de   = 1'b1;
      end

      // Other floating point
      OPC_OP_FP: begin
        lv_fu_de      = LV_FU_FPU;
        lv_rs1_use_de = 1'b1;
        lv_rs1_fp_de  = 1'b1;
        lv_rd_use_de  = 1'b1;
        lv_rd_fp_de   = 1'b1;
        case (lv_f5_de)
          FP5_ADD, FP5_SUB, FP5_MUL: begin
            lv_legal_de   = lv_fmt_ok_de && lv_rm_ok_de;
            lv_op_de      = {4'd0, lv_f5_de[1:0]};
            lv_rs2_use_de = 1'b1;
            lv_rs2_fp_de  = 1'b1;
          end
          FP5_DIV: begin
            lv_legal_de   = lv_fmt_ok_de && lv_rm_ok_de;
            lv_fu_de      = LV_FU_FDIV;
            lv_op_de      = LV_OP_FDIV;
            lv_rs2_use_de = 1'b1;
            lv_rs2_fp_de  = 1'b1;
          end
          FP5_SQRT: begin
            lv_legal_de = lv_fmt_ok_de && lv_rm_ok_de && (lv_rs2_de == 5'd0);
            lv_fu_de    = LV_FU_FDIV;
            lv_op_de    = LV_OP_FSQRT;
          end
          FP5_SGNJ: begin
            lv_legal_de   = lv_fmt_ok_de && !lv_f3_de[2] && (lv_f3_de[1:0] != 2'b11);
            lv_op_de      = LV_OP_FSGNJ + {4'd0, lv_f3_de[1:0]};
            lv_rs2_use_de = 1'b1;
            lv_rs2_fp_de  = 1'b1;
          end
          FP5_MINMAX: begin
            lv_legal_de   = lv_fmt_ok_de && (lv_f3_de[2:1] == 2'b00);
            lv_op_de      = lv_f3_de[0] ? LV_OP_FMAX : LV_OP_FMIN;
            lv_rs2_use_de = 1'b1;
            lv_rs2_fp_de  = 1'b1;
          end
          FP5_CMP: begin
            lv_legal_de   = lv_fmt_ok_de && !lv_f3_de[2] && (lv_f3_de[1:0] != 2'b11);
            lv_rs2_use_de = 1'b1;
            lv_rs2_fp_de  = 1'b1;
            lv_rd_fp_de   = 1'b0;
            case (lv_f3_de[1:0])
              2'b10:   lv_op_de = LV_OP_FEQ;
              2'b01:   lv_op_de = LV_OP_FLT;
              default: lv_op_de = LV_OP_FLE;
            endcase
          end
          FP5_CVT_FF: begin
            lv_legal_de = lv_rm_ok_de &&
                ((lv_fmt_de == 2'b00 && lv_rs2_de == 5'd1) ||
                 (lv_fmt_de == 2'b01 && lv_rs2_de == 5'd0));
            lv_op_de = LV_OP_FCVT_F_F;
          end
          FP5_CVT_IF: begin
            lv_legal_de = lv_fmt_ok_de && lv_rm_ok_de && (lv_rs2_de[4:2] == 3'b000);
            lv_op_de    = LV_OP_FCVT_I_F;
            lv_rd_fp_de = 1'b0;
          end
          FP5_CVT_FI: begin
            lv_legal_de  = lv_fmt_ok_de && lv_rm_ok_de && (lv_rs2_de[4:2] == 3'b000);
            lv_op_de     = LV_OP_FCVT_F_I;
            lv_rs1_fp_de = 1'b0;
          end
          FP5_MV_XF: begin
            lv_legal_de = lv_fmt_ok_de && (lv_rs2_de == 5'd0) && (lv_f3_de[2:1] == 2'b00);
            lv_op_de    = lv_f3_de[0] ? LV_OP_FCLASS : LV_OP_FMV_X_F;
            lv_rd_fp_de = 1'b0;
          end
          FP5_MV_FX: begin
            lv_legal_de  = lv_fmt_ok_de && (lv_rs2_de == 5'd0) && (lv_f3_de == 3'b000);
            lv_op_de     = LV_OP_FMV_F_X;
            lv_rs1_fp_de = 1'b0;
          end
          default: lv_legal_de = 1'b0;
        endcase
      end

      default: lv_legal_de = 1'b0;
    endcase

    // A 16-bit encoding that the aligner could not expand arrives as it is
    if (lv_insn_de[1:0] != 2'b11) begin
      lv_legal_de = 1'b0;
    end

    // Faults and illegal encodings become one exception micro-op
    if ((lv_flt_in_de != LV_FLT_NONE) || !lv_legal_de) begin
      lv_fu_de      = LV_FU_EXC;
      lv_op_de      = 6'd0;
      lv_imm_de     = 32'd0;
      lv_use_imm_de = 1'b0;
      lv_rs1_use_de = 1'b0;
      lv_rs2_use_de = 1'b0;
      lv_rs3_use_de = 1'b0;
      lv_rd_use_de  = 1'b0;
      lv_cfi_de     = LV_CFI_NONE;
    end
  end

  // Operands, integer x0 is neither read nor written
  assign lv_src1_valid_de = lv_rs1_use_de && (lv_rs1_fp_de || (lv_rs1_de != 5'd0));
  assign lv_src1_class_de = lv_src1_valid_de && lv_rs1_fp_de;
  assign lv_src1_lreg_de = lv_src1_valid_de ? lv_rs1_de : 5'd0;

  assign lv_src2_valid_de = lv_rs2_use_de && (lv_rs2_fp_de || (lv_rs2_de != 5'd0));
  assign lv_src2_class_de = lv_src2_valid_de && lv_rs2_fp_de;
  assign lv_src2_lreg_de = lv_src2_valid_de ? lv_rs2_de : 5'd0;

  assign lv_src3_valid_de = lv_rs3_use_de;
  assign lv_src3_class_de = lv_rs3_use_de;
  assign lv_src3_lreg_de = lv_rs3_use_de ? lv_rs3_de : 5'd0;

  assign lv_dst_valid_de = lv_rd_use_de && (lv_rd_fp_de || (lv_rd_de != 5'd0));
  assign lv_dst_class_de = lv_dst_valid_de && lv_rd_fp_de;
  assign lv_dst_lreg_de = lv_dst_valid_de ? lv_rd_de : 5'd0;

  // Conditional branches and every JALR form hold a checkpoint
  assign lv_ckpt_need_de  = (lv_cfi_de == LV_CFI_BR) || (lv_cfi_de == LV_CFI_JALR) ||
      (lv_cfi_de == LV_CFI_ICALL) || (lv_cfi_de == LV_CFI_RET) || (lv_cfi_de == LV_CFI_SWAP);

  // Fault and trap value
  assign lv_flt_de        = (lv_flt_in_de != LV_FLT_NONE) ? lv_flt_in_de :
      (lv_legal_de ? LV_FLT_NONE : LV_FLT_ILL);
  assign lv_tval_de       = (lv_flt_in_de != LV_FLT_NONE) ? lv_tval_in_de :
      (lv_legal_de ? 64'd0 : {32'd0, lv_insn_de});

endmodule
