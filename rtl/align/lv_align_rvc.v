// =============================================================================
// lv_align_rvc.v : RV64C expansion to 32-bit instructions
// =============================================================================

module lv_align_rvc (
    lv_half,
    lv_insn
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  // Base opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [31:0] INSN_EBREAK = 32'h0010_0073;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  input wire [LV_HALF_W-1:0] lv_half;
  output reg [LV_INSN_W-1:0] lv_insn;

  // Register fields
  wire [1:0] lv_quadrant = lv_half[1:0];
  wire [2:0] lv_funct3 = lv_half[15:13];
  wire [4:0] lv_rd_full = lv_half[11:7];
  wire [4:0] lv_rs2_full = lv_half[6:2];
  wire [4:0] lv_rd_short = {2'b01, lv_half[4:2]};
  wire [4:0] lv_rs1_short = {2'b01, lv_half[9:7]};

  // Immediates
  wire [11:0] lv_imm_ci = {{7{lv_half[12]}}, lv_half[6:2]};
  wire [11:0] lv_uimm_addi4spn = {
    2'b00, lv_half[10:7], lv_half[12:11], lv_half[5], lv_half[6], 2'b00
  };
  wire [11:0] lv_uimm_word = {5'd0, lv_half[5], lv_half[12:10], lv_half[6], 2'b00};
  wire [11:0] lv_uimm_double = {4'd0, lv_half[6:5], lv_half[12:10], 3'b000};
  wire [11:0] lv_imm_addi16sp = {
    {3{lv_half[12]}}, lv_half[4:3], lv_half[5], lv_half[2], lv_half[6], 4'b0000
  };
  wire [19:0] lv_imm_lui = {{15{lv_half[12]}}, lv_half[6:2]};
  wire [5:0] lv_shamt = {lv_half[12], lv_half[6:2]};
  wire [20:1] lv_imm_j = {
    {10{lv_half[12]}},
    lv_half[8],
    lv_half[10:9],
    lv_half[6],
    lv_half[7],
    lv_half[2],
    lv_half[11],
    lv_half[5:3]
  };
  wire [12:1] lv_imm_b = {{5{lv_half[12]}}, lv_half[6:5], lv_half[2], lv_half[11:10], lv_half[4:3]};
  wire [11:0] lv_uimm_lwsp = {4'd0, lv_half[3:2], lv_half[12], lv_half[6:4], 2'b00};
  wire [11:0] lv_uimm_ldsp = {3'd0, lv_half[4:2], lv_half[12], lv_half[6:5], 3'b000};
  wire [11:0] lv_uimm_swsp = {4'd0, lv_half[8:7], lv_half[12:9], 2'b00};
  wire [11:0] lv_uimm_sdsp = {3'd0, lv_half[9:7], lv_half[12:10], 3'b000};

  // Instruction formats
  function [31:0] form_i;
    input [11:0] imm;
    input [4:0] rs1;
    input [2:0] f3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      form_i = {imm, rs1, f3, rd, opcode};
    end
  endfunction

  function [31:0] form_s;
    input [11:0] imm;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] f3;
    input [6:0] opcode;
    begin
      form_s = {imm[11:5], rs2, rs1, f3, imm[4:0], opcode};
    end
  endfunction

  function [31:0] form_r;
    input [6:0] f7;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] f3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      form_r = {f7, rs2, rs1, f3, rd, opcode};
    end
  endfunction

  function [31:0] form_b;
    input [12:1] imm;
    input [4:0] rs1;
    input [2:0] f3;
    begin
      form_b = {imm[12], imm[10:5], REG_ZERO, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
    end
  endfunction

  // Expansion
  reg lv_legal;
  always @(*) begin
    lv_insn  = {16'd0, lv_half};
    lv_legal = 1'b1;

    case (lv_quadrant)

      // Quadrant 0
      2'b00: begin
        case (lv_funct3)
          3'b000: begin
            lv_insn  = form_i(lv_uimm_addi4spn, REG_SP, 3'b000, lv_rd_short, OPC_OP_IMM);
            lv_legal = |lv_half[12:5];
          end
          3'b001: lv_insn = form_i(lv_uimm_double, lv_rs1_short, 3'b011, lv_rd_short, OPC_LOAD_FP);
          3'b010: lv_insn = form_i(lv_uimm_word, lv_rs1_short, 3'b010, lv_rd_short, OPC_LOAD);
          3'b011: lv_insn = form_i(lv_uimm_double, lv_rs1_short, 3'b011, lv_rd_short, OPC_LOAD);
          3'b101: lv_insn = form_s(lv_uimm_double, lv_rd_short, lv_rs1_short, 3'b011, OPC_STORE_FP);
          3'b110: lv_insn = form_s(lv_uimm_word, lv_rd_short, lv_rs1_short, 3'b010, OPC_STORE);
          3'b111: lv_insn = form_s(lv_uimm_double, lv_rd_short, lv_rs1_short, 3'b011, OPC_STORE);
          default: lv_legal = 1'b0;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        case (lv_funct3)
          3'b000: lv_insn = form_i(lv_imm_ci, lv_rd_full, 3'b000, lv_rd_full, OPC_OP_IMM);
          3'b001: begin
            lv_insn  = form_i(lv_imm_ci, lv_rd_full, 3'b000, lv_rd_full, OPC_OP_IMM_32);
            lv_legal = |lv_rd_full;
          end
          3'b010: lv_insn = form_i(lv_imm_ci, REG_ZERO, 3'b000, lv_rd_full, OPC_OP_IMM);
          3'b011: begin
            if (lv_rd_full == REG_SP) begin
              lv_insn = form_i(lv_imm_addi16sp, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            end else begin
              lv_insn = {lv_imm_lui, lv_rd_full, OPC_LUI};
            end
            lv_legal = lv_half[12] | (|lv_half[6:2]);
          end
          3'b100: begin
            case (lv_half[11:10])
              2'b00:
              lv_insn =
                  form_i({6'b000000, lv_shamt}, lv_rs1_short, 3'b101, lv_rs1_short, OPC_OP_IMM);
              2'b01:
              lv_insn =
                  form_i({6'b010000, lv_shamt}, lv_rs1_short, 3'b101, lv_rs1_short, OPC_OP_IMM);
              2'b10: lv_insn = form_i(lv_imm_ci, lv_rs1_short, 3'b111, lv_rs1_short, OPC_OP_IMM);
              default: begin
                case ({
                  lv_half[12], lv_half[6:5]
                })
                  3'b000:
                  lv_insn =
                      form_r(7'b0100000, lv_rd_short, lv_rs1_short, 3'b000, lv_rs1_short, OPC_OP);
                  3'b001:
                  lv_insn =
                      form_r(7'b0000000, lv_rd_short, lv_rs1_short, 3'b100, lv_rs1_short, OPC_OP);
                  3'b010:
                  lv_insn =
                      form_r(7'b0000000, lv_rd_short, lv_rs1_short, 3'b110, lv_rs1_short, OPC_OP);
                  3'b011:
                  lv_insn =
                      form_r(7'b0000000, lv_rd_short, lv_rs1_short, 3'b111, lv_rs1_short, OPC_OP);
                  3'b100:
                  lv_insn = form_r(7'b0100000, lv_rd_short, lv_rs1_short, 3'b000, lv_rs1_short,
                                   OPC_OP_32);
                  3'b101:
                  lv_insn = form_r(7'b0000000, lv_rd_short, lv_rs1_short, 3'b000, lv_rs1_short,
                                   OPC_OP_32);
                  default: lv_legal = 1'b0;
                endcase
              end
            endcase
          end
          3'b101:
          lv_insn = {
            lv_imm_j[20], lv_imm_j[10:1], lv_imm_j[11], lv_imm_j[19:12], REG_ZERO, OPC_JAL
          };
          3'b110: lv_insn = form_b(lv_imm_b, lv_rs1_short, 3'b000);
          default: lv_insn = form_b(lv_imm_b, lv_rs1_short, 3'b001);
        endcase
      end

      // Quadrant 2
      2'b10: begin
        case (lv_funct3)
          3'b000:
          lv_insn = form_i({6'b000000, lv_shamt}, lv_rd_full, 3'b001, lv_rd_full, OPC_OP_IMM);
          3'b001: lv_insn = form_i(lv_uimm_ldsp, REG_SP, 3'b011, lv_rd_full, OPC_LOAD_FP);
          3'b010: begin
            lv_insn  = form_i(lv_uimm_lwsp, REG_SP, 3'b010, lv_rd_full, OPC_LOAD);
            lv_legal = |lv_rd_full;
          end
          3'b011: begin
            lv_insn  = form_i(lv_uimm_ldsp, REG_SP, 3'b011, lv_rd_full, OPC_LOAD);
            lv_legal = |lv_rd_full;
          end
          3'b100: begin
            if (!lv_half[12]) begin
              if (lv_rs2_full == REG_ZERO) begin
                lv_insn  = form_i(12'd0, lv_rd_full, 3'b000, REG_ZERO, OPC_JALR);
                lv_legal = |lv_rd_full;
              end else begin
                lv_insn = form_r(7'b0000000, lv_rs2_full, REG_ZERO, 3'b000, lv_rd_full, OPC_OP);
              end
            end else begin
              if (lv_rs2_full != REG_ZERO) begin
                lv_insn = form_r(7'b0000000, lv_rs2_full, lv_rd_full, 3'b000, lv_rd_full, OPC_OP);
              end else if (lv_rd_full == REG_ZERO) begin
                lv_insn = INSN_EBREAK;
              end else begin
                lv_insn = form_i(12'd0, lv_rd_full, 3'b000, REG_RA, OPC_JALR);
              end
            end
          end
          3'b101: lv_insn = form_s(lv_uimm_sdsp, lv_rs2_full, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110: lv_insn = form_s(lv_uimm_swsp, lv_rs2_full, REG_SP, 3'b010, OPC_STORE);
          default: lv_insn = form_s(lv_uimm_sdsp, lv_rs2_full, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      default: lv_legal = 1'b0;
    endcase

    // Illegal encodings leave as the bare halfword so decode flags them
    if (!lv_legal) begin
      lv_insn = {16'd0, lv_half};
    end
  end

endmodule
