// =============================================================================
// tb_csr_evt.sv : transfer counts and misprediction classes of lv_csr_evt
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_csr.vh"

localparam D      = LV_DISP_N;
localparam R      = LV_RES_N;
localparam CKPT_N = 1 << LV_CKPT_IDX_W;
localparam CNT_W  = LV_CSR_EVT_UOP_W;
localparam REUSE  = 3;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg                          dis_valid;
reg                          dis_ready;
reg  [D-1:0]                 dis_slot_valid;
reg  [D-1:0]                 dis_ckpt_valid;
reg  [D*LV_CKPT_IDX_W-1:0]   dis_ckpt;
reg  [D*LV_CFI_W-1:0]        dis_cfi;
reg  [R-1:0]                 res_valid;
reg  [R*LV_CKPT_IDX_W-1:0]   res_ckpt;
reg  [R-1:0]                 res_mispredict;
reg  [R-1:0]                 res_diverged;
reg                          bred_valid;
reg                          rgn_valid;
reg                          rgn_ready;
reg                          rgn_diverged;

wire [CNT_W-1:0]             evt_dispatch;
wire [CNT_W-1:0]             evt_retire;
wire                         evt_mis_cond;
wire                         evt_mis_ind;
wire                         evt_mis_ret;
wire [CNT_W-1:0]             evt_false_path;
wire                         evt_rgn_close;
wire                         evt_rgn_div;
wire [8:0]                   evt_other;

lv_csr_evt dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .lv_dis_valid     (dis_valid),
    .lv_dis_ready     (dis_ready),
    .lv_dis_slot_valid(dis_slot_valid),
    .lv_dis_ckpt_valid(dis_ckpt_valid),
    .lv_dis_ckpt      (dis_ckpt),
    .lv_dis_cfi       (dis_cfi),
    .lv_res_valid     (res_valid),
    .lv_res_ckpt      (res_ckpt),
    .lv_res_mispredict(res_mispredict),
    .lv_res_diverged  (res_diverged),
    .lv_bred_valid    (bred_valid),
    .lv_pd_valid_f2   (1'b0),
    .lv_ret_valid     ({LV_RET_N{1'b0}}),
    .lv_ret_false_path({LV_RET_N{1'b0}}),
    .lv_fetch_valid_f0(1'b0),
    .lv_fetch_ready_f0(1'b0),
    .lv_flush_all     (1'b0),
    .lv_axi_arvalid   (1'b0),
    .lv_axi_arready   (1'b0),
    .lv_pf_valid      (1'b0),
    .lv_pf_ready      (1'b0),
    .lv_ptw_req_valid (1'b0),
    .lv_ptw_req_ready (1'b0),
    .lv_rgn_valid     (rgn_valid),
    .lv_rgn_ready     (rgn_ready),
    .lv_rgn_diverged  (rgn_diverged),
    .lv_evt_dispatch  (evt_dispatch),
    .lv_evt_retire    (evt_retire),
    .lv_evt_fetch     (evt_other[0]),
    .lv_evt_mis_cond  (evt_mis_cond),
    .lv_evt_mis_ind   (evt_mis_ind),
    .lv_evt_mis_ret   (evt_mis_ret),
    .lv_evt_rdr_be    (evt_other[1]),
    .lv_evt_rdr_res   (evt_other[2]),
    .lv_evt_rdr_pd    (evt_other[3]),
    .lv_evt_flush     (evt_other[4]),
    .lv_evt_ic_miss   (evt_other[5]),
    .lv_evt_ic_pf     (evt_other[6]),
    .lv_evt_itlb_miss (evt_other[7]),
    .lv_evt_stall_be  (evt_other[8]),
    .lv_evt_rgn_close (evt_rgn_close),
    .lv_evt_rgn_div   (evt_rgn_div),
    .lv_evt_false_path(evt_false_path)
);

initial clk = 1'b0;
always #1 clk = !clk;

// =============================================================================
// Back end model
// =============================================================================

// Checkpoints in dispatch order, each with the type it was dispatched with.
// A freed checkpoint waits REUSE cycles before a group may show it again.
int          live[$];
logic [2:0]  kind_of [0:CKPT_N-1];
int          free_at [0:CKPT_N-1];
bit          in_use  [0:CKPT_N-1];
bit          offered_ckpt;
int          offered_index;

string test_name;
string first_error;
int    errors;
int    cycles;
int    seed;
int    cycle;

// Expected class of the next cycle: 0 none, else the counted type
logic [2:0]  expect_kind;
bit          expect_mis;

int cover_cond;
int cover_ind;
int cover_ret;
int cover_bred;
int cover_slot1;
int cover_zero;
int cover_swap;
int cover_dis_flush;
int cover_dis_bred;
int cover_rgn_flush;

function automatic int urand(input int range);
    return int'($urandom % range);
endfunction

function automatic bit chance(input int per_mille);
    return urand(1000) < per_mille;
endfunction

function automatic logic [2:0] ckpt_kind();
    case (urand(6))
        0: return LV_CFI_JALR;
        1: return LV_CFI_ICALL;
        2: return LV_CFI_RET;
        3: return LV_CFI_SWAP;
        default: return LV_CFI_BR;
    endcase
endfunction

// Returns and swaps take their target from the return stack
function automatic bit ras_kind(input logic [2:0] kind);
    return kind == LV_CFI_RET || kind == LV_CFI_SWAP;
endfunction

function automatic logic [2:0] plain_kind();
    case (urand(4))
        0: return LV_CFI_JAL;
        1: return LV_CFI_CALL;
        default: return LV_CFI_NONE;
    endcase
endfunction

task automatic report_error(input string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
endtask

// Lowest checkpoint free for reuse, so that entry 0 is used often
function automatic int take_free();
    for (int c = 0; c < CKPT_N; c++) begin
        if (!in_use[c] && free_at[c] <= cycle) return c;
    end
    return -1;
endfunction

task automatic free_ckpt(input int c);
    in_use[c] = 1'b0;
    free_at[c] = cycle + REUSE;
endtask

// New group on the dispatch port, unchanged until it transfers
task automatic offer_group();
    int n;
    int at;
    n = 1 + urand(D);
    dis_slot_valid = D'((1 << n) - 1);
    dis_ckpt_valid = '0;
    for (int s = 0; s < D; s++) begin
        dis_ckpt[s*LV_CKPT_IDX_W+:LV_CKPT_IDX_W] = LV_CKPT_IDX_W'(urand(CKPT_N));
        dis_cfi[s*LV_CFI_W+:LV_CFI_W] = (s < n) ? plain_kind() : 3'(urand(8));
    end
    offered_ckpt = 1'b0;
    offered_index = take_free();
    if (offered_index >= 0 && chance(700)) begin
        at = urand(n);
        in_use[offered_index] = 1'b1;
        offered_ckpt = 1'b1;
        dis_ckpt_valid[at] = 1'b1;
        dis_ckpt[at*LV_CKPT_IDX_W+:LV_CKPT_IDX_W] = LV_CKPT_IDX_W'(offered_index);
        dis_cfi[at*LV_CFI_W+:LV_CFI_W] = ckpt_kind();
        kind_of[offered_index] = dis_cfi[at*LV_CFI_W+:LV_CFI_W];
    end
    dis_valid = 1'b1;
endtask

// Drops every checkpoint younger than position keep
task automatic flush_after(input int keep);
    while (live.size() > keep) free_ckpt(live.pop_back());
endtask

// =============================================================================
// Run
// =============================================================================

task automatic step();
    int  pick[R];
    int  count;
    bit  flush0;
    bit  flush_now;
    int  dispatched;
    int  c;

    // Outputs of this cycle against the resolution of the last
    if (evt_mis_cond !== (expect_mis && expect_kind == LV_CFI_BR))
        report_error($sformatf("mis_cond %b, expected type %0d", evt_mis_cond, expect_mis ? expect_kind : 0));
    if (evt_mis_ind !== (expect_mis && (expect_kind == LV_CFI_JALR || expect_kind == LV_CFI_ICALL)))
        report_error($sformatf("mis_ind %b, expected type %0d", evt_mis_ind, expect_mis ? expect_kind : 0));
    if (evt_mis_ret !== (expect_mis && ras_kind(expect_kind)))
        report_error($sformatf("mis_ret %b, expected type %0d", evt_mis_ret, expect_mis ? expect_kind : 0));

    // No dispatch or status transfer in a cycle with a flush on the ports
    flush_now = bred_valid || (res_valid & (res_mispredict | res_diverged)) != '0;
    dispatched = 0;
    if (dis_valid && dis_ready && !flush_now) dispatched = $countones(dis_slot_valid);
    if (evt_dispatch !== CNT_W'(dispatched))
        report_error($sformatf("dispatch %0d, expected %0d (flush %b)", evt_dispatch, dispatched, flush_now));
    if (evt_rgn_close !== (rgn_valid && rgn_ready && !flush_now && !rgn_diverged))
        report_error($sformatf("rgn_close %b, flush %b", evt_rgn_close, flush_now));
    if (evt_rgn_div !== (rgn_valid && rgn_ready && !flush_now && rgn_diverged))
        report_error($sformatf("rgn_div %b, flush %b", evt_rgn_div, flush_now));
    if (dis_valid && dis_ready && flush_now) begin
        cover_dis_flush++;
        if (bred_valid) cover_dis_bred++;
    end
    if (rgn_valid && rgn_ready && flush_now) cover_rgn_flush++;

    // Transfer at the end of this cycle. A group on offer in a flush cycle is
    // younger than the flush, so both sides drop it.
    if (dis_valid && dis_ready && !flush_now) begin
        if (offered_ckpt) live.push_back(offered_index);
        dis_valid = 1'b0;
    end else if (dis_valid && flush_now) begin
        if (offered_ckpt) free_ckpt(offered_index);
        dis_valid = 1'b0;
    end
    if (bred_valid) flush_after(0);

    // Resolutions of the next cycle, oldest first in slot 0
    res_valid = '0;
    res_mispredict = '0;
    res_diverged = '0;
    res_ckpt = '0;
    count = 0;
    for (int i = 0; i < live.size() && count < R; i++) begin
        if (chance(250)) begin
            pick[count] = i;
            res_valid[count] = 1'b1;
            res_ckpt[count*LV_CKPT_IDX_W+:LV_CKPT_IDX_W] = LV_CKPT_IDX_W'(live[i]);
            res_mispredict[count] = chance(350);
            res_diverged[count] = !res_mispredict[count] && chance(40);
            count++;
        end
    end
    bred_valid = chance(30);

    // Counted misprediction, slot 0 first
    flush0 = res_valid[0] && (res_mispredict[0] || res_diverged[0]);
    expect_mis = 1'b0;
    if (!bred_valid && res_valid[0] && res_mispredict[0]) begin
        expect_mis = 1'b1;
        expect_kind = kind_of[live[pick[0]]];
        if (live[pick[0]] == 0) cover_zero++;
    end else if (!bred_valid && !flush0 && res_valid[1] && res_mispredict[1]) begin
        expect_mis = 1'b1;
        expect_kind = kind_of[live[pick[1]]];
        cover_slot1++;
        if (live[pick[1]] == 0) cover_zero++;
    end else if (bred_valid && (res_valid & res_mispredict) != '0) begin
        cover_bred++;
    end
    if (expect_mis && expect_kind == LV_CFI_BR) cover_cond++;
    if (expect_mis && (expect_kind == LV_CFI_JALR || expect_kind == LV_CFI_ICALL)) cover_ind++;
    if (expect_mis && expect_kind == LV_CFI_RET) cover_ret++;
    if (expect_mis && expect_kind == LV_CFI_SWAP) cover_swap++;

    // Free resolved checkpoints, and the younger ones of a flushing slot
    if (flush0) begin
        flush_after(pick[0]);
    end else if (res_valid[1] && (res_mispredict[1] || res_diverged[1])) begin
        c = live[pick[0]];
        flush_after(pick[1]);
        if (res_valid[0]) begin
            live.delete(pick[0]);
            free_ckpt(c);
        end
    end else begin
        for (int k = count - 1; k >= 0; k--) begin
            c = live[pick[k]];
            live.delete(pick[k]);
            free_ckpt(c);
        end
    end

    if (!dis_valid && chance(800)) offer_group();
    dis_ready = chance(600);
    rgn_valid = chance(500);
    rgn_ready = chance(700);
    rgn_diverged = chance(300);
endtask

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_csr_evt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    errors = 0;
    cover_cond = 0;
    cover_ind = 0;
    cover_ret = 0;
    cover_bred = 0;
    cover_slot1 = 0;
    cover_zero = 0;
    cover_swap = 0;
    cover_dis_flush = 0;
    cover_dis_bred = 0;
    cover_rgn_flush = 0;
    for (int c = 0; c < CKPT_N; c++) begin
        kind_of[c] = LV_CFI_NONE;
        free_at[c] = 0;
        in_use[c] = 1'b0;
    end
    expect_mis = 1'b0;
    expect_kind = LV_CFI_NONE;
    offered_ckpt = 1'b0;
    offered_index = 0;

    rst_n = 1'b0;
    dis_valid = 1'b0;
    dis_ready = 1'b0;
    dis_slot_valid = '0;
    dis_ckpt_valid = '0;
    dis_ckpt = '0;
    dis_cfi = '0;
    res_valid = '0;
    res_ckpt = '0;
    res_mispredict = '0;
    res_diverged = '0;
    bred_valid = 1'b0;
    rgn_valid = 1'b0;
    rgn_ready = 1'b0;
    rgn_diverged = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Inputs change just after the edge, outputs are sampled just before it
    for (cycle = 0; cycle < cycles; cycle++) begin
        @(posedge clk);
        #1.5;
        step();
    end

    $display("COVER cond=%0d ind=%0d ret=%0d swap=%0d bred=%0d slot1=%0d zero=%0d dis_flush=%0d dis_bred=%0d rgn_flush=%0d",
             cover_cond, cover_ind, cover_ret, cover_swap, cover_bred, cover_slot1, cover_zero,
             cover_dis_flush, cover_dis_bred, cover_rgn_flush);
    if (cover_cond < 100 || cover_ind < 50 || cover_ret < 30 || cover_swap < 30 || cover_bred < 10 ||
        cover_slot1 < 20 || cover_zero < 50 || cover_dis_flush < 100 || cover_dis_bred < 20 ||
        cover_rgn_flush < 100) begin
        $display("FAIL %s: cover point not reached", test_name);
    end else if (errors == 0) begin
        $display("PASS %s", test_name);
    end else begin
        $display("FAIL %s: %0d errors, first %s", test_name, errors, first_error);
    end
    $finish;
end

endmodule
