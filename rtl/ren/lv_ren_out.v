// =============================================================================
// lv_ren_out.v : dispatch output register with one skid entry
// =============================================================================

module lv_ren_out #(
    parameter WIDTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire lv_flush_all,

    // Renamed group from r2
    input  wire             lv_push_r2,
    input  wire [WIDTH-1:0] lv_push_data_r2,
    output wire             lv_space_r2,

    // Dispatch port
    output wire             lv_dis_valid,
    input  wire             lv_dis_ready,
    output wire [WIDTH-1:0] lv_dis_data
);

  reg              lv_head_valid_q;
  reg  [WIDTH-1:0] lv_head_data_q;
  reg              lv_skid_valid_q;
  reg  [WIDTH-1:0] lv_skid_data_q;
  wire             lv_pop;

  // No transfer in a flush cycle, both sides drop the group
  assign lv_pop       = lv_head_valid_q && lv_dis_ready && !lv_flush_all;

  // r2 may rename only into a free skid entry, so that lv_dis_ready reaches
  // nothing but these two registers
  assign lv_space_r2  = !lv_skid_valid_q;

  assign lv_dis_valid = lv_head_valid_q;
  assign lv_dis_data  = lv_head_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_valid_q <= 1'b0;
      lv_skid_valid_q <= 1'b0;
    end else if (lv_flush_all) begin
      lv_head_valid_q <= 1'b0;
      lv_skid_valid_q <= 1'b0;
    end else if (!lv_head_valid_q || lv_pop) begin
      lv_head_valid_q <= lv_skid_valid_q || lv_push_r2;
      lv_skid_valid_q <= 1'b0;
    end else if (lv_push_r2) begin
      lv_skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_head_data_q <= {WIDTH{1'b0}};
      lv_skid_data_q <= {WIDTH{1'b0}};
    end else if (!lv_head_valid_q || lv_pop) begin
      lv_head_data_q <= lv_skid_valid_q ? lv_skid_data_q : lv_push_data_r2;
    end else if (lv_push_r2) begin
      lv_skid_data_q <= lv_push_data_r2;
    end
  end

endmodule
