// =============================================================================
// lv_fl_chk.sv : free-list properties as concurrent assertions
// =============================================================================

module lv_fl_chk #(
    parameter ENTRIES = 6,
    parameter IDX_W   = 3,
    parameter ORD_W   = 5
) (
    input logic clk,
    input logic live,

    input logic [7:0] track,
    input logic [1:0] state,
    input logic [ORD_W-1:0] pos,
    input logic [ORD_W-1:0] head,
    input logic [ORD_W-1:0] commit,
    input logic [ORD_W-1:0] flight,
    input logic [ORD_W-1:0] rtl_head,
    input logic [ORD_W-1:0] rtl_free,
    input logic [ORD_W-1:0] tail_index,
    input logic [ORD_W-1:0] head_index,
    input logic             restored_be,

    input logic                   pop_fire,
    input logic [            2:0] pop_cnt,
    input logic [           47:0] pop_preg,
    input logic [ENTRIES*8-1:0]   list,
    input logic [ENTRIES*ORD_W-1:0] ring_index,
    input logic [ENTRIES-1:0]     ring_track
);

  localparam SPAN = 2 * ENTRIES;
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] ARCH = 2'd2;

  function automatic logic [ORD_W-1:0] ord_add(input logic [ORD_W-1:0] from,
                                               input logic [ORD_W-1:0] step);
    logic [ORD_W-1:0] sum;
    sum = from + step;
    return (sum >= SPAN) ? sum - SPAN[ORD_W-1:0] : sum;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!live);

  // Ownership of every popped slot
  for (genvar slot = 0; slot < 6; slot++) begin : g_pop
    wire popped = pop_fire && (slot < pop_cnt);
    wire at_track = (state == FREE) && (pos == ord_add(head, slot[ORD_W-1:0]));

    a_fl_unique : assert property (popped && pop_preg[slot*8+:8] == track |-> at_track);
    a_fl_kept : assert property (popped && at_track |-> pop_preg[slot*8+:8] == track);
  end

  // Array contents along the committed ring
  for (genvar offset = 0; offset < ENTRIES; offset++) begin : g_ring
    wire [7:0] entry = list[ring_index[offset*ORD_W+:IDX_W]*8+:8];
    a_fl_slot : assert property ((entry == track) == ring_track[offset]);
  end

  // Counts and pointers
  a_fl_count : assert property (rtl_free + flight == ENTRIES);
  a_fl_bound : assert property (rtl_free <= ENTRIES && head_index < ENTRIES && tail_index < ENTRIES);
  a_fl_order : assert property (rtl_head == head);
  a_fl_commit : assert property (ord_add(rtl_head, rtl_free) == ord_add(commit, ENTRIES));
  a_fl_restore : assert property (restored_be |-> rtl_free == ENTRIES);

  // Reachability in the run
  c_fl_empty : cover property (rtl_free == 0);
  c_fl_restore : cover property (restored_be);
  c_fl_handout : cover property (pop_fire && state == FREE && pos == head);

endmodule
