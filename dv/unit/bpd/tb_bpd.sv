// =============================================================================
// tb_bpd.sv : lv_bpd against the predictor model
// =============================================================================

`timescale 1ns / 1ps

module tb #(
    parameter TAGE_NUM = 8
);

`include "lv_params.vh"

localparam META_W    = 256;
localparam STATE_W   = LV_HIST_W;
localparam MODEL_W   = LV_GHR_STATE_W + LV_LOOP_CKPT_W;
localparam POOL_N    = 48;
localparam LIVE_MAX  = 48;
localparam HOLD_MAX  = 256;

import "DPI-C" function void lv_bpd_unit_attach(input int tage_num);
import "DPI-C" function void lv_bpd_unit_ports(input bit rst_n, input bit resolve_flush, input bit backend_flush,
                                               input int ret_count, input longint ret_pc, input bit ret_tq_valid,
                                               input int ret_tq, input int ret_cond, input int ret_taken);
import "DPI-C" function void lv_bpd_unit_bpd(input bit p0_valid, input longint p0_pc, input int taken_p1,
                                             input int taken_p2, input bit [META_W-1:0] meta_p2,
                                             input bit [MODEL_W-1:0] hist_p2, input bit steal,
                                             input bit upd_valid, input bit upd_ready, input longint upd_pc,
                                             input bit [META_W-1:0] upd_meta, input int upd_cond,
                                             input int upd_taken, input bit upd_lost);
import "DPI-C" function void lv_bpd_unit_step();
import "DPI-C" function int lv_bpd_unit_failed();
import "DPI-C" function void lv_bpd_unit_report();
import "DPI-C" function longint lv_bpd_unit_count(input string name);

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg                 bp_valid;
reg  [63:0]         bp_pc;
wire [15:0]         bp_path;
wire [1:0]          taken_p1;
wire [1:0]          taken_p2;
wire [META_W-1:0]   meta_p2;
wire [STATE_W-1:0]  hist_p2;
wire                steal;
reg                 flush_all;
reg  [1:0]          shift_p2;
reg  [1:0]          bits_p2;
reg                 path_valid_p2;
reg  [63:0]         path_tgt_p2;
reg                 fix_valid;
reg  [STATE_W-1:0]  fix_state;
reg  [1:0]          fix_shift;
reg  [2:0]          fix_bits;
reg                 fix_path_valid;
reg  [63:0]         fix_path_tgt;
reg                 cmt_restore;
reg  [5:0]          cmt_br;
reg  [5:0]          cmt_taken;
reg  [383:0]        cmt_tgt;
reg                 upd_valid;
wire                upd_ready;
reg  [63:0]         upd_pc;
reg  [META_W-1:0]   upd_meta;
reg  [1:0]          upd_cond;
reg  [1:0]          upd_taken;
reg                 upd_lost;

lv_bpd #(
    .TAGE_NUM(TAGE_NUM)
) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lv_bp_valid_p0        (bp_valid),
    .lv_bp_pc_p0           (bp_pc),
    .lv_bp_path_p0         (bp_path),
    .lv_bpd_taken_p1       (taken_p1),
    .lv_bpd_taken_p2       (taken_p2),
    .lv_bpd_meta_p2        (meta_p2),
    .lv_bpd_hist_p2        (hist_p2),
    .lv_bpd_steal_p0       (steal),
    .lv_flush_all          (flush_all),
    .lv_hist_shift_p2      (shift_p2),
    .lv_hist_bits_p2       (bits_p2),
    .lv_hist_path_valid_p2 (path_valid_p2),
    .lv_hist_path_tgt_p2   (path_tgt_p2),
    .lv_hist_fix_valid     (fix_valid),
    .lv_hist_fix_state     (fix_state),
    .lv_hist_fix_shift     (fix_shift),
    .lv_hist_fix_bits      (fix_bits),
    .lv_hist_fix_path_valid(fix_path_valid),
    .lv_hist_fix_path_tgt  (fix_path_tgt),
    .lv_hist_cmt_restore   (cmt_restore),
    .lv_hist_cmt_br        (cmt_br),
    .lv_hist_cmt_taken     (cmt_taken),
    .lv_hist_cmt_tgt       (cmt_tgt),
    .lv_bpd_upd_valid      (upd_valid),
    .lv_bpd_upd_ready      (upd_ready),
    .lv_bpd_upd_pc         (upd_pc),
    .lv_bpd_upd_meta       (upd_meta),
    .lv_bpd_upd_cond       (upd_cond),
    .lv_bpd_upd_taken      (upd_taken),
    .lv_bpd_upd_lost       (upd_lost)
);

initial clk = 1'b0;
always #1 clk = !clk;

// =============================================================================
// FTQ and back end model
// =============================================================================

// A predicted block from p2 until it retires
typedef struct {
    int                 index;
    logic [63:0]        pc;
    logic [META_W-1:0]  meta;
    logic [STATE_W-1:0] ckpt;
    int                 shifts;
    logic [2:0]         bits;
    int                 tq;
} block_t;

typedef struct {
    logic [63:0]       pc;
    logic [META_W-1:0] meta;
    logic [1:0]        cond;
    logic [1:0]        taken;
    int                retired;
    bit                lost;
} update_t;

// A retired block reaches the FTQ's update register three cycles after its
// retirement at the earliest, and a back-end redirect drops every block that
// has not reached it
localparam int REGISTER_CYCLES = 3;

// One block with a conditional slot in eight finds the training queue full
localparam int NO_ENTRY_PM = 125;

// A fixed program of blocks: successor, shifted bits and their directions
logic [63:0] pool       [POOL_N];
int          pool_next  [POOL_N];
int          pool_shift [POOL_N];
logic [2:0]  pool_bits  [POOL_N];
int          current;
block_t      live[$];
update_t     pending[$];

// Blocks in p0, p1 and p2, cleared by a flush
bit          stage_valid [3];
int          stage_index [3];

int          tq_next;
bit          accepted;
bit          resolve_flush;
bit          backend_flush;
int          ret_count;
logic [63:0] ret_pc;
bit          ret_tq_valid;
int          ret_tq;
int          ret_cond;
int          ret_taken;

string test_name;
string mode;
int    cycles;
int    seed;
int    cycle;
int    hold_cycles;
int    repairs;
int    restores;
int    retired;

// Lost flag as the FTQ sets it: for the next update after a block that
// retired without an entry, and for the first update loaded after a restore
bit    lost_retired;
bit    lost_restore;
int    no_entry;
int    lost_updates;

function automatic int urand(input int range);
    return int'($urandom % range);
endfunction

function automatic bit chance(input int per_mille);
    return urand(1000) < per_mille;
endfunction

function automatic logic [63:0] urand64();
    return {$urandom, $urandom};
endfunction

// =============================================================================
// Sampling for the model
// =============================================================================

always @(posedge clk) begin
    accepted = upd_valid && upd_ready;
    lv_bpd_unit_ports(rst_n, resolve_flush, backend_flush, ret_count, ret_pc, ret_tq_valid, ret_tq, ret_cond,
                      ret_taken);
    lv_bpd_unit_bpd(bp_valid, bp_pc, int'(taken_p1), int'(taken_p2), meta_p2, hist_p2[MODEL_W-1:0], steal, upd_valid,
                    upd_ready, upd_pc, upd_meta, int'(upd_cond), int'(upd_taken), upd_lost);
end

always @(negedge clk) lv_bpd_unit_step();

// =============================================================================
// Inputs of one cycle
// =============================================================================

task automatic clear_inputs();
    flush_all = 1'b0;
    shift_p2 = 2'd0;
    bits_p2 = 2'd0;
    path_valid_p2 = 1'b0;
    fix_valid = 1'b0;
    fix_shift = 2'd0;
    fix_bits = 3'd0;
    fix_path_valid = 1'b0;
    cmt_restore = 1'b0;
    cmt_br = 6'd0;
    cmt_taken = 6'd0;
    resolve_flush = 1'b0;
    backend_flush = 1'b0;
    ret_count = 0;
endtask

// Restores the checkpoint of a live block and drops every younger one
task automatic repair();
    int pick;
    pick = urand(live.size());
    fix_valid = 1'b1;
    fix_state = live[pick].ckpt;
    fix_shift = 2'(urand(3));
    fix_bits = 3'($urandom);
    fix_path_valid = chance(500);
    fix_path_tgt = urand64();
    live[pick].shifts = fix_shift;
    live[pick].bits = fix_bits;
    while (live.size() > pick + 1) void'(live.pop_back());
    flush_all = 1'b1;
    resolve_flush = 1'b1;
    repairs++;
endtask

task automatic retire_oldest();
    block_t blk;
    update_t upd;
    blk = live.pop_front();
    for (int s = 0; s < blk.shifts; s++) begin
        cmt_br[s] = 1'b1;
        cmt_taken[s] = blk.bits[s];
        cmt_tgt[s*64+:64] = urand64();
    end

    // The model takes the conditional slots from the retirement port
    ret_count = blk.shifts > 0 ? blk.shifts : 1;
    ret_pc = blk.pc;
    ret_tq_valid = !(blk.shifts > 0 && chance(NO_ENTRY_PM));
    ret_tq = blk.tq;
    ret_cond = (1 << blk.shifts) - 1;
    ret_taken = blk.bits & ret_cond;
    retired++;
    if (blk.shifts > 0 && !ret_tq_valid) begin
        lost_retired = 1'b1;
        no_entry++;
    end else if (blk.shifts > 0 && blk.shifts <= 2) begin
        upd.pc = blk.pc;
        upd.meta = blk.meta;
        upd.cond = 2'(ret_cond);
        upd.taken = 2'(ret_taken);
        upd.retired = cycle;
        upd.lost = lost_retired;
        lost_retired = 1'b0;
        pending.push_back(upd);
    end
endtask

task automatic drive();
    block_t blk;
    int     repair_rate;
    int     restore_rate;
    clear_inputs();
    if (accepted) begin
        if (upd_lost) lost_updates++;
        upd_valid = 1'b0;
    end
    repair_rate = mode == "repair" ? 60 : 15;
    restore_rate = mode == "repair" ? 8 : 2;

    // Pipeline advances, p2 block in stage 2
    stage_valid[2] = stage_valid[1];
    stage_index[2] = stage_index[1];
    stage_valid[1] = stage_valid[0];
    stage_index[1] = stage_index[0];

    if (chance(restore_rate)) begin
        cmt_restore = 1'b1;
        flush_all = 1'b1;
        backend_flush = 1'b1;
        live.delete();
        pending.delete();
        lost_restore = 1'b1;
        restores++;
    end else if (live.size() > 0 && chance(repair_rate)) begin
        repair();
    end else if (stage_valid[2]) begin
        blk.index = stage_index[2];
        blk.pc = pool[blk.index];
        blk.meta = meta_p2;
        blk.ckpt = hist_p2;
        blk.shifts = chance(100) ? urand(3) : pool_shift[blk.index];
        blk.bits = chance(100) ? 3'($urandom) : pool_bits[blk.index];
        blk.tq = tq_next;
        tq_next = (tq_next + 1) % 64;
        shift_p2 = 2'(blk.shifts);
        bits_p2 = blk.bits[1:0];
        path_valid_p2 = chance(400);
        path_tgt_p2 = urand64();
        live.push_back(blk);
        if (live.size() > LIVE_MAX) retire_oldest();
    end
    if (!flush_all && ret_count == 0 && live.size() > 4 && chance(400)) retire_oldest();

    // A flush drops the blocks in p1 and p2, and p0 waits for the next cycle
    if (flush_all) begin
        stage_valid[1] = 1'b0;
        stage_valid[2] = 1'b0;
    end
    bp_valid = !flush_all && !steal && chance(800);
    if (bp_valid) current = chance(100) ? urand(POOL_N) : pool_next[current];
    bp_pc = pool[current];
    stage_valid[0] = bp_valid;
    stage_index[0] = current;

    // Update port, held until accepted
    if (!upd_valid && pending.size() > 0 && pending[0].retired + REGISTER_CYCLES <= cycle &&
        chance(600)) begin
        update_t upd;
        upd = pending.pop_front();
        upd_valid = 1'b1;
        upd_pc = upd.pc;
        upd_meta = upd.meta;
        upd_cond = upd.cond;
        upd_taken = upd.taken;
        upd_lost = upd.lost || lost_restore;
        lost_restore = 1'b0;
    end
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    longint updates;
    longint predictions;
    longint providers;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_bpd_rand1";
    if (!$value$plusargs("mode=%s", mode)) mode = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    lv_bpd_unit_attach(TAGE_NUM);

    // Blocks on a few pages, so that bimodal and tagged sets are shared
    for (int i = 0; i < POOL_N; i++) begin
        pool[i] = {32'h0000_0000, 16'h8000 + 16'(urand(4)), 16'($urandom)};
        pool[i][1:0] = 2'b00;
        pool_next[i] = urand(POOL_N);
        pool_shift[i] = urand(3);
        pool_bits[i] = 3'($urandom);
    end
    current = 0;

    hold_cycles = 0;
    repairs = 0;
    restores = 0;
    retired = 0;
    lost_retired = 1'b0;
    lost_restore = 1'b0;
    no_entry = 0;
    lost_updates = 0;
    tq_next = 0;
    accepted = 1'b0;
    for (int s = 0; s < 3; s++) stage_valid[s] = 1'b0;
    clear_inputs();
    rst_n = 1'b0;
    bp_valid = 1'b0;
    bp_pc = '0;
    path_tgt_p2 = '0;
    fix_state = '0;
    fix_path_tgt = '0;
    cmt_tgt = '0;
    ret_pc = '0;
    ret_tq_valid = 1'b0;
    ret_tq = 0;
    ret_cond = 0;
    ret_taken = 0;
    upd_valid = 1'b0;
    upd_pc = '0;
    upd_meta = '0;
    upd_cond = '0;
    upd_taken = '0;
    upd_lost = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Inputs change just after the edge, the model samples at the edge
    for (cycle = 0; cycle < cycles; cycle++) begin
        @(posedge clk);
        #0.5;
        drive();
        if (lv_bpd_unit_failed() != 0) break;

        // Cycle watchdog of the update handshake
        hold_cycles = (upd_valid && !accepted) ? hold_cycles + 1 : 0;
        if (hold_cycles > HOLD_MAX) begin
            $display("FAIL %s: update not accepted for %0d cycles", test_name, HOLD_MAX);
            $finish;
        end
    end
    @(posedge clk);
    @(negedge clk);

    lv_bpd_unit_report();
    updates = lv_bpd_unit_count("updates checked");
    predictions = lv_bpd_unit_count("p2 predictions checked");
    providers = lv_bpd_unit_count("providers checked");
    $display("COVER updates=%0d predictions=%0d providers=%0d repairs=%0d restores=%0d retired=%0d no_entry=%0d lost=%0d",
             updates, predictions, providers, repairs, restores, retired, no_entry, lost_updates);
    if (lv_bpd_unit_failed() != 0) begin
        $display("FAIL %s: model mismatch", test_name);
    end else if (updates < 1000 || predictions < 5000 || (TAGE_NUM <= 2 && providers < 100) || repairs < 50 ||
                 restores < 5 || lost_updates < 50) begin
        $display("FAIL %s: cover point not reached", test_name);
    end else begin
        $display("PASS %s", test_name);
    end
    $finish;
end

endmodule
