// =============================================================================
// lv_align_pd.v : control-flow predecode of one instruction
// =============================================================================

module lv_align_pd (
    lv_insn,
    lv_cfi,
    lv_direct,
    lv_offset
);

  `include "lv_params.vh"
  `include "lv_uop.vh"

  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;

  input wire [LV_INSN_W-1:0] lv_insn;
  output reg [LV_CFI_W-1:0] lv_cfi;
  output wire lv_direct;
  output wire [LV_CFI_OFS_W-1:0] lv_offset;

  wire [6:0] lv_opcode = lv_insn[6:0];
  wire [2:0] lv_funct3 = lv_insn[14:12];
  wire [4:0] lv_rd = lv_insn[11:7];
  wire [4:0] lv_rs1 = lv_insn[19:15];

  // x1 and x5 are the link registers
  wire lv_rd_link = (lv_rd == 5'd1) || (lv_rd == 5'd5);
  wire lv_rs1_link = (lv_rs1 == 5'd1) || (lv_rs1 == 5'd5);

  wire lv_is_jal = (lv_opcode == OPC_JAL);
  wire lv_is_jalr = (lv_opcode == OPC_JALR) && (lv_funct3 == 3'b000);
  wire lv_is_branch = (lv_opcode == OPC_BRANCH) && (lv_funct3 != 3'b010) && (lv_funct3 != 3'b011);

  // Control-flow type
  always @(*) begin
    lv_cfi = LV_CFI_NONE;
    if (lv_is_jal) begin
      lv_cfi = lv_rd_link ? LV_CFI_CALL : LV_CFI_JAL;
    end else if (lv_is_jalr) begin
      if (lv_rd_link && lv_rs1_link && (lv_rd != lv_rs1)) begin
        lv_cfi = LV_CFI_SWAP;
      end else if (lv_rd_link) begin
        lv_cfi = LV_CFI_ICALL;
      end else if (lv_rs1_link) begin
        lv_cfi = LV_CFI_RET;
      end else begin
        lv_cfi = LV_CFI_JALR;
      end
    end else if (lv_is_branch) begin
      lv_cfi = LV_CFI_BR;
    end
  end

  // Encoded offset of a direct jump or branch
  wire [20:0] lv_offset_j = {lv_insn[31], lv_insn[19:12], lv_insn[20], lv_insn[30:21], 1'b0};
  wire [20:0] lv_offset_b = {{9{lv_insn[31]}}, lv_insn[7], lv_insn[30:25], lv_insn[11:8], 1'b0};

  assign lv_direct = lv_is_jal;
  assign lv_offset = lv_is_jal ? lv_offset_j : lv_offset_b;

endmodule
