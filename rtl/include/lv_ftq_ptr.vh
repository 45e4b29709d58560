// =============================================================================
// lv_ftq_ptr.vh : FTQ pointer arithmetic, index plus wrap bit
// =============================================================================

// The including module defines PTR_W (LV_FTQ_IDX_W + 1) and CNT_W.

function [PTR_W-1:0] ptr_inc;
  input [PTR_W-1:0] ptr;
  begin
    if (ptr[LV_FTQ_IDX_W-1:0] == LV_FTQ_N[LV_FTQ_IDX_W-1:0] - 1'b1) begin
      ptr_inc = {!ptr[LV_FTQ_IDX_W], {LV_FTQ_IDX_W{1'b0}}};
    end else begin
      ptr_inc = ptr + 1'b1;
    end
  end
endfunction

function [PTR_W-1:0] ptr_add;
  input [PTR_W-1:0] ptr;
  input [CNT_W-1:0] count;
  reg [LV_FTQ_IDX_W:0] sum;
  begin
    sum = {1'b0, ptr[LV_FTQ_IDX_W-1:0]} + {{(LV_FTQ_IDX_W + 1 - CNT_W) {1'b0}}, count};
    if (sum >= LV_FTQ_N[LV_FTQ_IDX_W:0]) begin
      ptr_add = {!ptr[LV_FTQ_IDX_W], sum[LV_FTQ_IDX_W-1:0] - LV_FTQ_N[LV_FTQ_IDX_W-1:0]};
    end else begin
      ptr_add = {ptr[LV_FTQ_IDX_W], sum[LV_FTQ_IDX_W-1:0]};
    end
  end
endfunction

// Entries from a to b, 0 to LV_FTQ_N
function [PTR_W-1:0] ptr_dist;
  input [PTR_W-1:0] from;
  input [PTR_W-1:0] to;
  begin
    if (from[LV_FTQ_IDX_W] == to[LV_FTQ_IDX_W]) begin
      ptr_dist = {1'b0, to[LV_FTQ_IDX_W-1:0] - from[LV_FTQ_IDX_W-1:0]};
    end else begin
      ptr_dist = LV_FTQ_N[PTR_W-1:0] + {1'b0, to[LV_FTQ_IDX_W-1:0]} - {1'b0, from[LV_FTQ_IDX_W-1:0]};
    end
  end
endfunction

// Live index as a pointer, found from the head
function [PTR_W-1:0] ptr_of;
  input [LV_FTQ_IDX_W-1:0] index;
  input [PTR_W-1:0] head;
  begin
    ptr_of = {(index >= head[LV_FTQ_IDX_W-1:0]) ? head[LV_FTQ_IDX_W] : !head[LV_FTQ_IDX_W], index};
  end
endfunction
