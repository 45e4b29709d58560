// =============================================================================
// lv_ren_map.v : rename maps, checkpoints and free lists
// =============================================================================

module lv_ren_map (
    clk,
    rst_n,
    lv_flush_be,
    lv_flush_ckpt_valid,
    lv_flush_ckpt,
    lv_fire_r2,
    lv_valid_r2,
    lv_dst_valid_r2,
    lv_dst_class_r2,
    lv_dst_lreg_r2,
    lv_dst_preg_r2,
    lv_ckpt_valid_r2,
    lv_ckpt_r2,
    lv_ckpt_tail_r2,
    lv_int_need_r2,
    lv_fp_need_r2,
    lv_ret_valid,
    lv_ret_dst_valid,
    lv_ret_dst_class,
    lv_ret_dst_lreg,
    lv_ret_dst_preg,
    lv_ret_dst_old,
    lv_int_map,
    lv_fp_map,
    lv_int_pop_r2,
    lv_fp_pop_r2,
    lv_int_free_r2,
    lv_fp_free_r2,
    lv_ckpt_mask_r2,
    lv_restore_be,
    lv_restore_ckpt,
    lv_restore_tail
);

  `include "lv_params.vh"

  localparam N = LV_DISP_N;
  localparam CNT_W = $clog2(LV_DISP_N + 1);
  localparam STEP_N = 1 << CNT_W;
  localparam INT_FL_N = LV_PREG_INT_N - 32;
  localparam FP_FL_N = LV_PREG_FP_N - 32;
  localparam FL_IDX_W = 8;
  localparam FL_PTR_W = FL_IDX_W + 1;
  localparam MAP_W = 32 * LV_PREG_W;
  localparam TQ_PTR_W = LV_TQ_IDX_W + 1;
  localparam CKPT_W = 2 * MAP_W + 2 * FL_PTR_W + TQ_PTR_W;

  input wire clk;
  input wire rst_n;

  // Flush
  input wire lv_flush_be;
  input wire lv_flush_ckpt_valid;
  input wire [LV_CKPT_IDX_W-1:0] lv_flush_ckpt;

  // Group in r2
  input wire lv_fire_r2;
  input wire [N-1:0] lv_valid_r2;
  input wire [N-1:0] lv_dst_valid_r2;
  input wire [N-1:0] lv_dst_class_r2;
  input wire [N*LV_LREG_W-1:0] lv_dst_lreg_r2;
  input wire [N*LV_PREG_W-1:0] lv_dst_preg_r2;
  input wire [N-1:0] lv_ckpt_valid_r2;
  input wire [LV_CKPT_IDX_W-1:0] lv_ckpt_r2;
  input wire [TQ_PTR_W-1:0] lv_ckpt_tail_r2;
  input wire [CNT_W-1:0] lv_int_need_r2;
  input wire [CNT_W-1:0] lv_fp_need_r2;

  // Retirement
  input wire [N-1:0] lv_ret_valid;
  input wire [N-1:0] lv_ret_dst_valid;
  input wire [N-1:0] lv_ret_dst_class;
  input wire [N*LV_LREG_W-1:0] lv_ret_dst_lreg;
  input wire [N*LV_PREG_W-1:0] lv_ret_dst_preg;
  input wire [N*LV_PREG_W-1:0] lv_ret_dst_old;

  // Maps read in r1, registers popped in r2
  output wire [MAP_W-1:0] lv_int_map;
  output wire [MAP_W-1:0] lv_fp_map;
  output wire [N*LV_PREG_W-1:0] lv_int_pop_r2;
  output wire [N*LV_PREG_W-1:0] lv_fp_pop_r2;
  output wire [FL_IDX_W:0] lv_int_free_r2;
  output wire [FL_IDX_W:0] lv_fp_free_r2;

  // Checkpoint cover and restore
  output reg [N-1:0] lv_ckpt_mask_r2;
  output wire lv_restore_be;
  output wire lv_restore_ckpt;
  output wire [TQ_PTR_W-1:0] lv_restore_tail;

  integer                       slot;
  wire    [STEP_N*FL_PTR_W-1:0] lv_int_head_plus_r2;
  wire    [STEP_N*FL_PTR_W-1:0] lv_fp_head_plus_r2;
  reg     [          CNT_W-1:0] lv_int_ckpt_pops_r2;
  reg     [          CNT_W-1:0] lv_fp_ckpt_pops_r2;
  wire    [              N-1:0] lv_int_wr_r2;
  wire    [              N-1:0] lv_fp_wr_r2;
  wire    [          MAP_W-1:0] lv_int_ckpt_map_r2;
  wire    [          MAP_W-1:0] lv_fp_ckpt_map_r2;
  wire    [         CKPT_W-1:0] lv_ckpt_data_r2;
  wire    [         CKPT_W-1:0] lv_restore_data;
  wire    [          MAP_W-1:0] lv_restore_int_map;
  wire    [          MAP_W-1:0] lv_restore_fp_map;
  wire    [       FL_PTR_W-1:0] lv_restore_int_head;
  wire    [       FL_PTR_W-1:0] lv_restore_fp_head;
  wire    [              N-1:0] lv_ret_int_wr;
  wire    [              N-1:0] lv_ret_fp_wr;

  assign lv_int_wr_r2  = {N{lv_fire_r2}} & lv_valid_r2 & lv_dst_valid_r2 & ~lv_dst_class_r2;
  assign lv_fp_wr_r2   = {N{lv_fire_r2}} & lv_valid_r2 & lv_dst_valid_r2 & lv_dst_class_r2;
  assign lv_ret_int_wr = lv_ret_valid & lv_ret_dst_valid & ~lv_ret_dst_class;
  assign lv_ret_fp_wr  = lv_ret_valid & lv_ret_dst_valid & lv_ret_dst_class;

  // The checkpoint covers its own slot and every older one of the group
  always @* begin
    lv_int_ckpt_pops_r2 = {CNT_W{1'b0}};
    lv_fp_ckpt_pops_r2  = {CNT_W{1'b0}};
    for (slot = 0; slot < N; slot = slot + 1) begin
      lv_ckpt_mask_r2[slot] = |(lv_ckpt_valid_r2 >> slot);
      if (lv_ckpt_mask_r2[slot] && lv_dst_valid_r2[slot]) begin
        if (lv_dst_class_r2[slot]) begin
          lv_fp_ckpt_pops_r2 = lv_fp_ckpt_pops_r2 + 1'b1;
        end else begin
          lv_int_ckpt_pops_r2 = lv_int_ckpt_pops_r2 + 1'b1;
        end
      end
    end
  end

  assign lv_ckpt_data_r2 = {
    lv_ckpt_tail_r2,
    lv_fp_head_plus_r2[lv_fp_ckpt_pops_r2*FL_PTR_W+:FL_PTR_W],
    lv_int_head_plus_r2[lv_int_ckpt_pops_r2*FL_PTR_W+:FL_PTR_W],
    lv_fp_ckpt_map_r2,
    lv_int_ckpt_map_r2
  };

  assign {lv_restore_tail, lv_restore_fp_head, lv_restore_int_head, lv_restore_fp_map,
          lv_restore_int_map} = lv_restore_data;

  lv_ren_ckpt #(
      .WIDTH(CKPT_W)
  ) u_ckpt (
      .clk                (clk),
      .rst_n              (rst_n),
      .lv_wr_valid_r2     (lv_fire_r2 && (|lv_ckpt_valid_r2)),
      .lv_wr_idx_r2       (lv_ckpt_r2),
      .lv_wr_data_r2      (lv_ckpt_data_r2),
      .lv_flush_be        (lv_flush_be),
      .lv_flush_ckpt_valid(lv_flush_ckpt_valid),
      .lv_flush_ckpt      (lv_flush_ckpt),
      .lv_restore_be      (lv_restore_be),
      .lv_restore_ckpt    (lv_restore_ckpt),
      .lv_restore_data    (lv_restore_data)
  );

  lv_ren_rat #(
      .FIXED_ZERO(1)
  ) u_int_rat (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_map         (lv_int_map),
      .lv_wr_valid_r2 (lv_int_wr_r2),
      .lv_wr_lreg_r2  (lv_dst_lreg_r2),
      .lv_wr_preg_r2  (lv_dst_preg_r2),
      .lv_ckpt_mask_r2(lv_ckpt_mask_r2),
      .lv_ckpt_map_r2 (lv_int_ckpt_map_r2),
      .lv_ret_wr_valid(lv_ret_int_wr),
      .lv_ret_wr_lreg (lv_ret_dst_lreg),
      .lv_ret_wr_preg (lv_ret_dst_preg),
      .lv_restore_be  (lv_restore_be),
      .lv_restore_ckpt(lv_restore_ckpt),
      .lv_restore_map (lv_restore_int_map)
  );

  lv_ren_rat #(
      .FIXED_ZERO(0)
  ) u_fp_rat (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_map         (lv_fp_map),
      .lv_wr_valid_r2 (lv_fp_wr_r2),
      .lv_wr_lreg_r2  (lv_dst_lreg_r2),
      .lv_wr_preg_r2  (lv_dst_preg_r2),
      .lv_ckpt_mask_r2(lv_ckpt_mask_r2),
      .lv_ckpt_map_r2 (lv_fp_ckpt_map_r2),
      .lv_ret_wr_valid(lv_ret_fp_wr),
      .lv_ret_wr_lreg (lv_ret_dst_lreg),
      .lv_ret_wr_preg (lv_ret_dst_preg),
      .lv_restore_be  (lv_restore_be),
      .lv_restore_ckpt(lv_restore_ckpt),
      .lv_restore_map (lv_restore_fp_map)
  );

  lv_ren_freelist #(
      .ENTRIES(INT_FL_N),
      .FIRST  (32),
      .IDX_W  (FL_IDX_W)
  ) u_int_fl (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_pop_preg_r2 (lv_int_pop_r2),
      .lv_free_cnt_r2 (lv_int_free_r2),
      .lv_head_plus_r2(lv_int_head_plus_r2),
      .lv_pop_valid_r2(lv_fire_r2),
      .lv_pop_cnt_r2  (lv_int_need_r2),
      .lv_push_valid  (lv_ret_int_wr),
      .lv_push_preg   (lv_ret_dst_old),
      .lv_restore_be  (lv_restore_be),
      .lv_restore_ckpt(lv_restore_ckpt),
      .lv_restore_head(lv_restore_int_head)
  );

  lv_ren_freelist #(
      .ENTRIES(FP_FL_N),
      .FIRST  (32),
      .IDX_W  (FL_IDX_W)
  ) u_fp_fl (
      .clk            (clk),
      .rst_n          (rst_n),
      .lv_pop_preg_r2 (lv_fp_pop_r2),
      .lv_free_cnt_r2 (lv_fp_free_r2),
      .lv_head_plus_r2(lv_fp_head_plus_r2),
      .lv_pop_valid_r2(lv_fire_r2),
      .lv_pop_cnt_r2  (lv_fp_need_r2),
      .lv_push_valid  (lv_ret_fp_wr),
      .lv_push_preg   (lv_ret_dst_old),
      .lv_restore_be  (lv_restore_be),
      .lv_restore_ckpt(lv_restore_ckpt),
      .lv_restore_head(lv_restore_fp_head)
  );

endmodule
