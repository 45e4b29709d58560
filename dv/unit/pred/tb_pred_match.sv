// =============================================================================
// tb_pred_match.sv : guard position and slot compare of lv_pred_match
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_pred.vh"

localparam N       = LV_PRED_N;
localparam PC_W    = LV_PRED_PC_W;
localparam SLOTS_W = LV_FB_SLOTS * LV_SI_W;
localparam BLOCKS  = 12;
localparam [63:0] HW_MASK = (64'd1 << PC_W) - 64'd1;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg  [LV_VA_W-1:0]           pc_p0;
reg  [N-1:0]                 valid;
reg  [N-1:0]                 conf_ok;
reg  [N-1:0]                 tfirst;
reg  [N*PC_W-1:0]            pc;
reg  [N-1:0]                 kill;
reg  [N-1:0]                 thr_allow;
reg                          pred_en;
reg  [SLOTS_W-1:0]           slot_p1;

wire [LV_FB_SLOTS-1:0]       hit_p2;
wire [LV_FB_SLOTS*N-1:0]     sel_p2;
wire [LV_FB_SLOTS-1:0]       appl_p2;
wire [LV_FB_SLOTS-1:0]       tfirst_p2;

lv_pred_match dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .lv_bp_pc_p0   (pc_p0),
    .lv_valid      (valid),
    .lv_conf_ok    (conf_ok),
    .lv_tfirst     (tfirst),
    .lv_pc         (pc),
    .lv_kill       (kill),
    .lv_thr_allow  (thr_allow),
    .lv_ctl_pred_en(pred_en),
    .lv_slot_p1    (slot_p1),
    .lv_hit_p2     (hit_p2),
    .lv_sel_p2     (sel_p2),
    .lv_appl_p2    (appl_p2),
    .lv_tfirst_p2  (tfirst_p2)
);

initial clk = 1'b0;
always #1 clk = !clk;

// =============================================================================
// Stimulus helpers
// =============================================================================

reg [63:0] rng;
string     test_name;
string     first_error;
integer    errors;

function automatic [63:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
endfunction

function automatic integer pick(input integer range);
    return integer'(next_rand() % 64'(range));
endfunction

// Block start as a halfword address. Runs of ones at the bottom of the window
// number put the next window behind a carry over one or more whole bytes.
function automatic [63:0] draw_block();
    reg [63:0] window;
    integer    ones;
    window = next_rand() & (HW_MASK >> LV_FB_HW_W);
    case (pick(4))
        0: ones = 0;
        1: ones = 8 * (1 + pick(3));
        2: ones = pick(PC_W - LV_FB_HW_W + 1);
        default: ones = 1 + pick(7);
    endcase
    if (ones > 0) window = window | ((64'd1 << ones) - 64'd1);
    if (ones > 0 && ones < PC_W - LV_FB_HW_W && pick(2) == 0) window[ones] = 1'b0;
    return ((window << LV_FB_HW_W) | 64'(pick(LV_FB_HW))) & HW_MASK;
endfunction

// =============================================================================
// Reference
// =============================================================================

// An entry is in the block when its guard lies in the 16 halfwords from the
// block start. Its offset is the distance in halfwords.
reg [63:0]       blk_hw    [0:BLOCKS-1];
reg [N-1:0]      blk_drop  [0:BLOCKS-1];
reg [SLOTS_W-1:0] blk_slots[0:BLOCKS-1];

reg [63:0] entry_hw [0:N-1];

integer cover_same;
integer cover_next;
integer cover_carry;
integer cover_appl;
integer cover_drop;
integer cover_miss;
integer cover_other_cfi;

task automatic check_block(input integer b);
    reg [N-1:0] expect_sel;
    reg [N-1:0] ok;
    reg [63:0]  distance;
    reg [LV_SI_W-1:0] slot;
    reg         cond;
    reg         expect_tf;
    integer     s;
    integer     e;
    ok = conf_ok & thr_allow & {N{pred_en}};
    for (s = 0; s < LV_FB_SLOTS; s = s + 1) begin
        slot = blk_slots[b][s*LV_SI_W+:LV_SI_W];
        cond = slot[LV_SI_VALID] && (slot[LV_SI_CFI_HI:LV_SI_CFI_LO] == LV_CFI_BR);
        expect_sel = {N{1'b0}};
        for (e = 0; e < N; e = e + 1) begin
            distance = (entry_hw[e] - blk_hw[b]) & HW_MASK;
            if (cond && valid[e] && distance < LV_FB_HW &&
                distance[LV_FB_HW_W-1:0] == slot[LV_SI_OFF_HI:LV_SI_OFF_LO]) begin
                if (blk_drop[b][e]) begin
                    cover_drop = cover_drop + 1;
                end else begin
                    expect_sel[e] = 1'b1;
                    if ((entry_hw[e] >> LV_FB_HW_W) == (blk_hw[b] >> LV_FB_HW_W)) begin
                        cover_same = cover_same + 1;
                    end else begin
                        cover_next = cover_next + 1;
                        if (blk_hw[b][LV_FB_HW_W+:8] == 8'hff) cover_carry = cover_carry + 1;
                    end
                end
            end
        end
        if (slot[LV_SI_VALID] && !cond) cover_other_cfi = cover_other_cfi + 1;
        if (cond && expect_sel == {N{1'b0}}) cover_miss = cover_miss + 1;
        if (|(expect_sel & ok)) cover_appl = cover_appl + 1;
        expect_tf = |(expect_sel & tfirst);

        if (sel_p2[s*N+:N] !== expect_sel) begin
            report_error($sformatf("block %0h slot %0d: entries %h, expected %h", blk_hw[b] << 1, s,
                            sel_p2[s*N+:N], expect_sel));
        end
        if (hit_p2[s] !== (cond && (|expect_sel))) begin
            report_error($sformatf("block %0h slot %0d: hit %b", blk_hw[b] << 1, s, hit_p2[s]));
        end
        if (appl_p2[s] !== (cond && (|(expect_sel & ok)))) begin
            report_error($sformatf("block %0h slot %0d: apply %b", blk_hw[b] << 1, s, appl_p2[s]));
        end
        if (cond && tfirst_p2[s] !== expect_tf) begin
            report_error($sformatf("block %0h slot %0d: taken-first %b", blk_hw[b] << 1, s, tfirst_p2[s]));
        end
    end
endtask

task automatic report_error(input string text);
    errors = errors + 1;
    if (errors == 1) first_error = text;
    if (errors <= 10) $display("ERROR %s", text);
    if (errors == 200) begin
        $display("FAIL %s: %s", test_name, first_error);
        $finish;
    end
endtask

// =============================================================================
// Batches
// =============================================================================

// The table stays fixed for a batch of blocks on consecutive cycles, so every
// block sees the same entries in p0 to p2. Kills are drawn per cycle.
task automatic draw_table();
    integer e;
    integer b;
    for (b = 0; b < BLOCKS; b = b + 1) blk_hw[b] = draw_block();
    for (e = 0; e < N; e = e + 1) begin
        case (pick(5))
            0: entry_hw[e] = draw_block();
            1: entry_hw[e] = (blk_hw[pick(BLOCKS)] + 64'(LV_FB_HW) + 64'(pick(4))) & HW_MASK;
            2: entry_hw[e] = (blk_hw[pick(BLOCKS)] - 64'd1 - 64'(pick(4))) & HW_MASK;
            default: entry_hw[e] = (blk_hw[pick(BLOCKS)] + 64'(pick(LV_FB_HW))) & HW_MASK;
        endcase
        pc[e*PC_W+:PC_W] = entry_hw[e][PC_W-1:0];
        valid[e]         = pick(8) != 0;
        conf_ok[e]       = pick(2) != 0;
        thr_allow[e]     = pick(4) != 0;
        tfirst[e]        = pick(2) != 0;
    end
    pred_en = pick(6) != 0;
endtask

// Slots aim at a guard of the block three times in four
function automatic [LV_SI_W-1:0] draw_slot(input integer b);
    reg [LV_SI_W-1:0] slot;
    reg [63:0]        distance;
    integer           e;
    slot = LV_SI_W'(next_rand());
    slot[LV_SI_VALID] = pick(6) != 0;
    slot[LV_SI_CFI_HI:LV_SI_CFI_LO] = (pick(5) != 0) ? LV_CFI_BR : 3'(next_rand());
    if (pick(4) != 0) begin
        e = pick(N);
        distance = (entry_hw[e] - blk_hw[b]) & HW_MASK;
        if (distance < LV_FB_HW) slot[LV_SI_OFF_HI:LV_SI_OFF_LO] = distance[LV_FB_HW_W-1:0];
    end
    return slot;
endfunction

integer cycles;
integer cycle;
integer b;
integer e;
reg [N-1:0] kill_now;

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_pred_match";
    if (!$value$plusargs("seed=%d", rng)) rng = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rng = rng * 64'h9e3779b97f4a7c15 + 64'd1;
    errors          = 0;
    cover_same      = 0;
    cover_next      = 0;
    cover_carry     = 0;
    cover_appl      = 0;
    cover_drop      = 0;
    cover_miss      = 0;
    cover_other_cfi = 0;

    rst_n   = 1'b0;
    pc_p0   = {LV_VA_W{1'b0}};
    valid   = {N{1'b0}};
    conf_ok = {N{1'b0}};
    tfirst  = {N{1'b0}};
    pc      = {(N * PC_W) {1'b0}};
    kill    = {N{1'b0}};
    thr_allow = {N{1'b0}};
    pred_en = 1'b0;
    slot_p1 = {SLOTS_W{1'b0}};
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    cycle = 0;
    while (cycle < cycles) begin
        draw_table();
        for (b = 0; b < BLOCKS; b = b + 1) blk_drop[b] = {N{1'b0}};

        // Block b is in p0 in step b, in p1 in step b + 1 and in p2 in step b + 2
        for (b = 0; b < BLOCKS + 2; b = b + 1) begin
            @(negedge clk);
            pc_p0 = (b < BLOCKS) ? LV_VA_W'(blk_hw[b] << 1) : {LV_VA_W{1'b0}};
            if (b < BLOCKS) blk_slots[b] = {draw_slot(b), draw_slot(b)};
            slot_p1 = (b >= 1 && b - 1 < BLOCKS) ? blk_slots[b-1] : {SLOTS_W{1'b0}};
            kill_now = {N{1'b0}};
            if (pick(5) == 0) kill_now[pick(N)] = 1'b1;
            kill = kill_now;

            // A kill drops the entry for the blocks now in p0 and p1
            if (b < BLOCKS) blk_drop[b] = blk_drop[b] | kill_now;
            if (b >= 1 && b - 1 < BLOCKS) blk_drop[b-1] = blk_drop[b-1] | kill_now;

            #0.5;
            if (b >= 2) check_block(b - 2);
            cycle = cycle + 1;
        end

        @(negedge clk);
        kill = {N{1'b0}};
        slot_p1 = {SLOTS_W{1'b0}};
    end

    $display("COVER same=%0d next=%0d carry=%0d apply=%0d drop=%0d miss=%0d other_cfi=%0d",
             cover_same, cover_next, cover_carry, cover_appl, cover_drop, cover_miss,
             cover_other_cfi);
    if (cover_same < 100 || cover_next < 100 || cover_carry < 10 || cover_appl < 100 ||
        cover_drop < 10 || cover_miss < 100 || cover_other_cfi < 100) begin
        $display("FAIL %s: cover point not reached", test_name);
    end else if (errors == 0) begin
        $display("PASS %s", test_name);
    end else begin
        $display("FAIL %s: %0d errors, first %s", test_name, errors, first_error);
    end
    $finish;
end

endmodule
