// =============================================================================
// tb_icache.sv : lv_icache unit testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_uop.vh"

// =============================================================================
// Settings
// =============================================================================

localparam PAGES      = 24;
localparam HOLD_LIMIT = 4000;
localparam AXI_OKAY   = 2'b00;
localparam AXI_SLVERR = 2'b10;
localparam AXI_DECERR = 2'b11;

string       test_name;
string       mode;
int unsigned seed;
int          run_cycles;

// Stimulus knobs, per mille unless named otherwise
int fetch_idle_pm;
int seq_pm;
int pf_pm;
int ready_pm;
int stall_pm;
int arready_pm;
int rgap_pm;
int lat_min;
int lat_max;
int flush_all_pm;
int fence_pm;
int flush_mask_pm;
int bad_line_pm;
int tlb_evict_pm;

// =============================================================================
// Clock, reset and ports
// =============================================================================

reg clk = 1'b0;
reg rst_n = 1'b1;

always #5 clk = ~clk;

reg                       lv_fetch_valid_f0;
wire                      lv_fetch_ready_f0;
reg  [LV_VA_W-1:0]        lv_fetch_pc_f0;
reg  [LV_FTQ_IDX_W-1:0]   lv_fetch_idx_f0;
reg                       lv_pf_valid;
wire                      lv_pf_ready;
reg  [LV_VA_W-1:0]        lv_pf_vaddr;
reg                       lv_flush_all;
reg  [LV_FTQ_N-1:0]       lv_flush_mask;
reg                       lv_fencei;
wire                      lv_tlb_req_valid_f0;
wire [LV_VA_W-1:0]        lv_tlb_req_vaddr_f0;
wire                      lv_tlb_req_pf_f0;
wire                      lv_tlb_kill_f1;
reg                       lv_tlb_resp_valid_q;
wire                      lv_tlb_resp_valid_f1;
reg  [LV_PPN_W-1:0]       lv_tlb_resp_ppn_f1;
reg  [LV_FLT_W-1:0]       lv_tlb_resp_flt_f1;
reg                       lv_tlb_resp_miss_f1;
wire                      lv_ic_valid_f1;
reg                       lv_ic_ready_f1;
wire [LV_VA_W-1:0]        lv_ic_pc_f1;
wire [LV_FTQ_IDX_W-1:0]   lv_ic_idx_f1;
wire [8*LV_FB_BYTES-1:0]  lv_ic_data_f1;
wire [LV_FLT_W-1:0]       lv_ic_flt_f1;
wire [LV_FB_HW_W-1:0]     lv_ic_flt_hw_f1;
wire                      lv_axi_arvalid;
reg                       lv_axi_arready_q;
wire                      lv_axi_arready;
wire [LV_AXI_ID_W-1:0]    lv_axi_arid;
wire [LV_AXI_ADDR_W-1:0]  lv_axi_araddr;
wire [LV_AXI_LEN_W-1:0]   lv_axi_arlen;
wire [2:0]                lv_axi_arsize;
wire [1:0]                lv_axi_arburst;
wire [2:0]                lv_axi_arprot;
reg                       lv_axi_rvalid_q;
wire                      lv_axi_rvalid;
wire                      lv_axi_rready;
reg  [LV_AXI_ID_W-1:0]    lv_axi_rid;
reg  [LV_AXI_DATA_W-1:0]  lv_axi_rdata;
reg  [1:0]                lv_axi_rresp;
reg                       lv_axi_rlast;

// The partners share rst_n with the block
assign lv_tlb_resp_valid_f1 = lv_tlb_resp_valid_q && rst_n;
assign lv_axi_arready       = lv_axi_arready_q && rst_n;
assign lv_axi_rvalid        = lv_axi_rvalid_q && rst_n;

lv_icache u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lv_fetch_valid_f0    (lv_fetch_valid_f0),
    .lv_fetch_ready_f0    (lv_fetch_ready_f0),
    .lv_fetch_pc_f0       (lv_fetch_pc_f0),
    .lv_fetch_idx_f0      (lv_fetch_idx_f0),
    .lv_pf_valid          (lv_pf_valid),
    .lv_pf_ready          (lv_pf_ready),
    .lv_pf_vaddr          (lv_pf_vaddr),
    .lv_flush_all         (lv_flush_all),
    .lv_flush_mask        (lv_flush_mask),
    .lv_fencei            (lv_fencei),
    .lv_tlb_req_valid_f0  (lv_tlb_req_valid_f0),
    .lv_tlb_req_vaddr_f0  (lv_tlb_req_vaddr_f0),
    .lv_tlb_req_pf_f0     (lv_tlb_req_pf_f0),
    .lv_tlb_kill_f1       (lv_tlb_kill_f1),
    .lv_tlb_resp_valid_f1 (lv_tlb_resp_valid_f1),
    .lv_tlb_resp_ppn_f1   (lv_tlb_resp_ppn_f1),
    .lv_tlb_resp_flt_f1   (lv_tlb_resp_flt_f1),
    .lv_tlb_resp_miss_f1  (lv_tlb_resp_miss_f1),
    .lv_ic_valid_f1       (lv_ic_valid_f1),
    .lv_ic_ready_f1       (lv_ic_ready_f1),
    .lv_ic_pc_f1          (lv_ic_pc_f1),
    .lv_ic_idx_f1         (lv_ic_idx_f1),
    .lv_ic_data_f1        (lv_ic_data_f1),
    .lv_ic_flt_f1         (lv_ic_flt_f1),
    .lv_ic_flt_hw_f1      (lv_ic_flt_hw_f1),
    .lv_axi_arvalid       (lv_axi_arvalid),
    .lv_axi_arready       (lv_axi_arready),
    .lv_axi_arid          (lv_axi_arid),
    .lv_axi_araddr        (lv_axi_araddr),
    .lv_axi_arlen         (lv_axi_arlen),
    .lv_axi_arsize        (lv_axi_arsize),
    .lv_axi_arburst       (lv_axi_arburst),
    .lv_axi_arprot        (lv_axi_arprot),
    .lv_axi_rvalid        (lv_axi_rvalid),
    .lv_axi_rready        (lv_axi_rready),
    .lv_axi_rid           (lv_axi_rid),
    .lv_axi_rdata         (lv_axi_rdata),
    .lv_axi_rresp         (lv_axi_rresp),
    .lv_axi_rlast         (lv_axi_rlast)
);

// =============================================================================
// Random numbers
// =============================================================================

// Own generator, so that every simulator draws the same stimulus for a seed
longint unsigned rng_state;

function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545F4914F6CDD1D) >> 32);
endfunction

// A second generator for the reset schedule, so that the order in which the
// simulator runs processes at one edge never changes the stimulus
longint unsigned ctl_state;

function automatic int ctl_span(input int low, input int high);
    ctl_state = ctl_state ^ (ctl_state >> 12);
    ctl_state = ctl_state ^ (ctl_state << 25);
    ctl_state = ctl_state ^ (ctl_state >> 27);
    return low + int'(32'((ctl_state * 64'h2545F4914F6CDD1D) >> 32) % (high - low + 1));
endfunction

function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
endfunction

function automatic bit chance(input int permille);
    return below(1000) < permille;
endfunction

function automatic int span(input int low, input int high);
    return low + int'(below(high - low + 1));
endfunction

function automatic longint unsigned mix64(input longint unsigned value);
    longint unsigned x;
    x = value ^ 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
endfunction

// =============================================================================
// Memory model
// =============================================================================

// Memory is a pure function of the physical address and of a generation that
// moves on at every FENCE.I, so a stale line can never match by chance.
int unsigned mem_gen;

function automatic logic [7:0] mem_byte(input logic [55:0] pa, input int unsigned gen);
    longint unsigned x;
    x = mix64({8'd0, pa} ^ (64'(gen) * 64'hD6E8FEB86659FD93));
    return x[7:0];
endfunction

function automatic logic [127:0] mem_beat(input logic [55:0] pa, input int unsigned gen);
    logic [127:0] beat;
    for (int i = 0; i < 16; i++) beat[8*i +: 8] = mem_byte(pa + 56'(i), gen);
    return beat;
endfunction

// Lines that always answer with an error, by hash or by name
bit err_always[logic [55:0]];

function automatic bit line_bad(input logic [55:0] line);
    longint unsigned x;
    x = mix64({8'd0, line} ^ 64'h5151_A5A5_0F0F_3C3C);
    return (x % 1000) < longint'(bad_line_pm) || err_always.exists(line);
endfunction

// One-shot errors and the outcome the reference expects from them
bit err_once[logic [55:0]];
bit expect_err_once[logic [55:0]];

// =============================================================================
// Page pool and ITLB model
// =============================================================================

logic [51:0]         page_vpn[PAGES];
logic [LV_PPN_W-1:0] page_ppn[PAGES];
logic [LV_FLT_W-1:0] page_flt[PAGES];
bit                  page_cached[PAGES];

int active_pages;
int active_lines;
int phase_left;

function automatic int page_of(input logic [63:0] va);
    for (int p = 0; p < PAGES; p++) if (page_vpn[p] == va[63:12]) return p;
    return -1;
endfunction

task automatic build_pages();
    for (int p = 0; p < PAGES; p++) begin
        page_vpn[p] = {rand32(), rand32()};
        page_ppn[p] = {rand32(), rand32()};
        page_flt[p] = LV_FLT_NONE;
        page_cached[p] = 0;
    end

    // Synonyms: one pair in sets of both values of VA bit 12, one pair in one set
    page_vpn[3] = page_vpn[1] ^ 52'd1;
    page_ppn[3] = page_ppn[1];
    page_vpn[5] = page_vpn[4] ^ 52'd2;
    page_ppn[5] = page_ppn[4];

    // Translation faults
    page_flt[PAGES-2] = LV_FLT_IPF;
    page_flt[PAGES-1] = LV_FLT_IAF;
endtask

// Lookup state of the f1 answer register
bit                  tlb_busy;
logic [63:0]         tlb_va;
int                  tlb_wait;

// Lines that an ITLB answer allowed the cache to fetch
bit legal_line[logic [55:0]];

task automatic tlb_answer(input int p, input logic [63:0] va, input bit miss);
    lv_tlb_resp_valid_q <= 1'b1;
    lv_tlb_resp_miss_f1 <= miss;
    lv_tlb_resp_flt_f1  <= miss ? LV_FLT_NONE : page_flt[p];
    lv_tlb_resp_ppn_f1  <= miss ? LV_PPN_W'({rand32(), rand32()}) : page_ppn[p];
    if (!miss && page_flt[p] == LV_FLT_NONE) begin
        legal_line[{page_ppn[p], va[11:6], 6'd0}] = 1;
        if (va[11:6] != 6'h3f) legal_line[{page_ppn[p], va[11:6], 6'd0} + 56'd64] = 1;
    end
endtask

task automatic tlb_idle();
    lv_tlb_resp_valid_q <= 1'b0;
    lv_tlb_resp_ppn_f1  <= LV_PPN_W'({rand32(), rand32()});
    lv_tlb_resp_flt_f1  <= LV_FLT_W'(rand32());
    lv_tlb_resp_miss_f1 <= 1'(rand32());
endtask

// =============================================================================
// AXI slave model
// =============================================================================

typedef struct {
    bit            busy;
    bit            live;
    logic [55:0]   addr;
    int unsigned   gen;
    int            beat;
    int            ready_at;
    int            err_beat;
    logic [1:0]    err_resp;
    longint        order;
} burst_t;

burst_t burst[8];
longint ar_count;
int     ar_since;
int     fence_cycle;

// Ends of completed bursts, in order, for the timing-exact error reference
typedef struct {
    logic [55:0] addr;
    int          last;
    bit          failed;
} fill_end_t;

fill_end_t fill_ends[$];
bit        err_track;

// A named line whose beats wait until released, and the error it returns
bit          hold_line[logic [55:0]];
int          hold_id;
bit          hold_seen;
int          hold_end;
int          err_beat_pick;
logic [1:0]  err_resp_pick;

// Lines in flight at a FENCE.I, whose refetch is a cover point
bit refetch_watch[logic [55:0]];

function automatic int count_busy();
    int n = 0;
    for (int i = 0; i < 8; i++) if (burst[i].busy) n++;
    return n;
endfunction

// =============================================================================
// Reference model of the fetch path
// =============================================================================

typedef struct {
    logic [63:0] pc;
    logic [5:0]  idx;
    int          page;
    int unsigned gen;
    int          accepted;
    bit          behind;
    int          lookup;
} fetch_t;

fetch_t expect_q[$];

typedef struct {
    bit          valid;
    logic [63:0] pc;
    logic [5:0]  idx;
    int          since;
} pending_t;

pending_t    fetch_pend;
bit          pf_pend;
logic [63:0] last_pc;
logic [5:0]  next_idx;
int          post_flush;
int          stall_left;
int          idle_left;

int cycle;
int hold_limit;
int last_accept;
int errors;
int deliveries;
int last_delivery;
bit draining;
bit reset_fetch_open;
int since_reset;

// Cover counters
int cv_hit;
int cv_miss;
int cv_cross;
int cv_page_end;
int cv_ooo;
int cv_interleave;
int cv_all_busy;
int cv_err_demand;
int cv_err_second;
int cv_err_other;
int cv_fence_inflight;
int cv_flush_all_held;
int cv_flush_mask_held;
int cv_flush_mask_f1;
int cv_flush_mask_taken;
int cv_tlb_walk;
int cv_tlb_flt;
int cv_tlb_pf_miss;
int cv_reset_traffic;
int cv_first_fetch;
int cv_r_backpressure;
int cv_ar_backpressure;
int cv_ic_backpressure;
int cv_pf_accepted;
int cv_pf_during_miss;
int cv_r_gap;
int cv_refetch_after_fence;

// Error cases run, by kind, error type and lookup offset from the last beat
localparam SWEEP = 8;

int sweep_seen[3][2][2*SWEEP+1];
int sweep_fault_at_end;

// A run stops after 200 errors, because later ones only follow from the first
string first_error;

task automatic fail(input string what);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, what);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    if (errors == 200) begin
        $display("FAIL %s: %0d errors, run stopped, first at %s", test_name, errors, first_error);
        $finish;
    end
endtask

function automatic logic [63:0] random_pc();
    int          p;
    logic [11:0] offset;
    p = int'(below(active_pages));
    if (chance(80)) offset = {6'h3f, 5'(span(16, 31)), 1'b0};
    else offset = {6'(below(active_lines)), 5'(below(32)), 1'b0};
    return {page_vpn[p], offset};
endfunction

function automatic logic [63:0] next_block(input logic [63:0] pc);
    logic [63:0] next;
    next = pc + 64'd32;
    if (next[63:12] != pc[63:12]) next = {pc[63:12] + 52'd1, 12'd0};
    if (page_of(next) < 0) next = random_pc();
    return next;
endfunction

// A lookup in f1 waits for the first burst of its line that has not ended by then,
// and that burst decides the line. A burst ending in the lookup cycle still counts.
function automatic bit fill_failed(input logic [55:0] line, input int lookup);
    foreach (fill_ends[i])
        if (fill_ends[i].addr == line && fill_ends[i].last >= lookup) return fill_ends[i].failed;
    return 0;
endfunction

// Expected fault, first faulting halfword and number of bytes to compare
task automatic reference(input fetch_t f, output logic [1:0] flt, output int flt_hw,
                         output int bytes);
    logic [55:0] line0;
    logic [55:0] line1;
    int          offset;
    int          first;
    bit          crossing;
    bit          bad0;
    bit          bad1;

    offset = int'(f.pc[11:0]);
    bytes  = (4096 - offset < 32) ? 4096 - offset : 32;
    first  = 64 - (offset % 64);
    crossing  = bytes > first;
    line0  = {page_ppn[f.page], f.pc[11:6], 6'd0};
    line1  = line0 + 56'd64;

    bad0 = line_bad(line0) || expect_err_once.exists(line0);
    bad1 = crossing && (line_bad(line1) || expect_err_once.exists(line1));
    if (err_track) begin
        bad0 = line_bad(line0) || fill_failed(line0, f.lookup);
        bad1 = crossing && (line_bad(line1) || fill_failed(line1, f.lookup));
    end
    if (expect_err_once.exists(line0)) expect_err_once.delete(line0);
    if (crossing && expect_err_once.exists(line1)) expect_err_once.delete(line1);

    flt    = LV_FLT_NONE;
    flt_hw = 0;
    if (page_flt[f.page] != LV_FLT_NONE) begin
        flt   = page_flt[f.page];
        bytes = 0;
    end else if (bad0) begin
        flt   = LV_FLT_IAF;
        bytes = 0;
    end else if (bad1) begin
        flt    = LV_FLT_IAF;
        flt_hw = first / 2;
        bytes  = first;
    end
endtask

task automatic check_delivery();
    fetch_t      f;
    logic [1:0]  flt;
    int          flt_hw;
    int          bytes;
    logic [7:0]  want;
    logic [7:0]  seen;
    int          bad_bytes;

    if (expect_q.size() == 0) begin
        fail($sformatf("delivery of pc %h idx %0d with no fetch outstanding",
                       lv_ic_pc_f1, lv_ic_idx_f1));
        return;
    end
    f = expect_q.pop_front();

    // A fetch accepted behind another is looked up only after that one has left f1
    f.lookup = f.accepted + 1;
    if (f.behind && last_delivery + 1 > f.lookup) f.lookup = last_delivery + 1;
    deliveries++;
    last_delivery = cycle;

    if (lv_ic_pc_f1 !== f.pc || lv_ic_idx_f1 !== f.idx) begin
        fail($sformatf("delivery out of order: seen pc %h idx %0d, expected pc %h idx %0d",
                       lv_ic_pc_f1, lv_ic_idx_f1, f.pc, f.idx));
        return;
    end

    reference(f, flt, flt_hw, bytes);
    if (lv_ic_flt_f1 !== flt || (flt != LV_FLT_NONE && lv_ic_flt_hw_f1 !== 4'(flt_hw))) begin
        fail($sformatf("pc %h idx %0d (accepted cycle %0d): fault %0d hw %0d, expected %0d hw %0d",
                       f.pc, f.idx, f.accepted, lv_ic_flt_f1, lv_ic_flt_hw_f1, flt, flt_hw));
    end

    bad_bytes = 0;
    for (int i = 0; i < bytes; i++) begin
        want = mem_byte({page_ppn[f.page], f.pc[11:0]} + 56'(i), f.gen);
        seen = lv_ic_data_f1[8*i +: 8];
        if (seen !== want) begin
            if (bad_bytes == 0)
                fail($sformatf("pc %h idx %0d (accepted cycle %0d): byte %0d is %h, expected %h",
                               f.pc, f.idx, f.accepted, i, seen, want));
            bad_bytes++;
        end
    end

    if (cycle == f.accepted + 1) cv_hit++;
    if (flt == LV_FLT_NONE && bytes > 64 - int'(f.pc[5:0])) cv_cross++;
    if (int'(f.pc[11:0]) > 4064) cv_page_end++;
    if (flt == LV_FLT_IAF && page_flt[f.page] == LV_FLT_NONE) begin
        cv_err_demand++;
        if (flt_hw != 0) cv_err_second++;
    end
    if (page_flt[f.page] != LV_FLT_NONE) cv_tlb_flt++;
endtask

// Drop the fetches a flush removes
task automatic apply_flush(input bit all, input logic [LV_FTQ_N-1:0] mask);
    fetch_t kept[$];
    if (all) begin
        expect_q.delete();
        return;
    end
    foreach (expect_q[i]) if (!mask[expect_q[i].idx]) kept.push_back(expect_q[i]);
    expect_q = kept;
endtask

// =============================================================================
// Next fetch, prefetch and flush
// =============================================================================

task automatic new_fetch(input logic [63:0] pc, input logic [5:0] idx);
    fetch_pend.valid = 1;
    fetch_pend.pc    = pc;
    fetch_pend.idx   = idx;
    fetch_pend.since = cycle;
    next_idx = (idx == 6'd47) ? 6'd0 : idx + 6'd1;
    last_pc  = pc;
endtask

// Directed requests, set on the falling edge and taken by the next cycle
bit          dir_enable;
bit          dir_fetch;
logic [63:0] dir_fetch_pc;
int          dir_fetch_at;
bit          dir_pf;
logic [63:0] dir_pf_va;
bit          dir_flush_all;
bit          dir_fence;
bit          dir_flush_tail;

task automatic plan_inputs();
    bit                  flush;
    bit                  fence;
    logic [LV_FTQ_N-1:0] mask;
    logic [5:0]          order[$];

    flush = 0;
    fence = 0;
    mask  = '0;

    // Flushes
    if (dir_enable) begin
        flush = dir_flush_all;
        fence = dir_fence;
        if (dir_flush_tail) begin
            foreach (expect_q[i]) order.push_back(expect_q[i].idx);
            if (fetch_pend.valid) order.push_back(fetch_pend.idx);
            foreach (order[i]) mask[order[i]] = 1'b1;
        end
        dir_flush_all  = 0;
        dir_fence      = 0;
        dir_flush_tail = 0;
    end else if (!draining && post_flush == 0) begin
        if (chance(flush_all_pm)) begin
            flush = 1;
            fence = chance(fence_pm);
        end else if (chance(flush_mask_pm)) begin
            int first;
            foreach (expect_q[i]) order.push_back(expect_q[i].idx);
            if (fetch_pend.valid) order.push_back(fetch_pend.idx);
            first = int'(below(order.size() + 1));
            for (int i = first; i < order.size(); i++) mask[order[i]] = 1'b1;
            for (int n = int'(below(3)); n > 0; n--) begin
                logic [5:0] noise;
                bit         used;
                noise = 6'(below(LV_FTQ_N));
                used  = (noise == next_idx);
                foreach (order[i]) if (order[i] == noise) used = 1;
                if (!used) mask[noise] = 1'b1;
            end
        end
    end
    lv_flush_all  <= flush;
    lv_fencei     <= flush && fence;
    lv_flush_mask <= mask;

    // Fetch
    if (dir_enable) begin
        if (!fetch_pend.valid && dir_fetch && cycle >= dir_fetch_at) begin
            new_fetch(dir_fetch_pc, next_idx);
            dir_fetch = 0;
        end
    end else if (!fetch_pend.valid && !draining) begin
        if (post_flush > 0) idle_left = 0;
        else if (idle_left == 0 && chance(fetch_idle_pm)) idle_left = span(1, 24);
        if (idle_left > 0) idle_left--;
        else new_fetch(chance(seq_pm) ? next_block(last_pc) : random_pc(), next_idx);
    end
    lv_fetch_valid_f0 <= fetch_pend.valid;
    lv_fetch_pc_f0    <= fetch_pend.valid ? fetch_pend.pc : {rand32(), rand32()};
    lv_fetch_idx_f0   <= fetch_pend.valid ? fetch_pend.idx : 6'(below(LV_FTQ_N));

    // Prefetch
    if (dir_enable) begin
        if (!pf_pend && dir_pf) begin
            pf_pend     = 1;
            dir_pf      = 0;
            lv_pf_vaddr <= dir_pf_va;
        end
    end else if (!pf_pend && !draining && chance(pf_pm)) begin
        logic [63:0] va;
        va = random_pc();
        pf_pend = 1;
        lv_pf_vaddr <= {va[63:6], 6'd0};
    end
    lv_pf_valid <= pf_pend;

    // Aligner ready, with an occasional long stall
    if (stall_left == 0 && chance(stall_pm)) stall_left = span(5, 30);
    if (stall_left > 0) begin
        stall_left--;
        lv_ic_ready_f1 <= 1'b0;
    end else begin
        lv_ic_ready_f1 <= chance(ready_pm);
    end

    if (post_flush > 0) post_flush--;
endtask

// =============================================================================
// Cycle engine
// =============================================================================

task automatic reset_models();
    expect_q.delete();
    for (int i = 0; i < 8; i++) burst[i].busy = 0;
    ar_since    = -1;
    fence_cycle = -1;
    for (int p = 0; p < PAGES; p++) page_cached[p] = 0;
    tlb_busy = 0;
    pf_pend  = 0;
    expect_err_once.delete();
    err_once.delete();
    fill_ends.delete();
    hold_line.delete();
    hold_seen = 0;

    lv_axi_arready_q <= 1'b0;
    lv_axi_rvalid_q  <= 1'b0;
    lv_axi_rid       <= 3'd0;
    lv_axi_rdata     <= '0;
    lv_axi_rresp     <= AXI_OKAY;
    lv_axi_rlast     <= 1'b0;
    tlb_idle();
    lv_flush_all     <= 1'b0;
    lv_flush_mask    <= '0;
    lv_fencei        <= 1'b0;
    lv_pf_valid      <= 1'b0;
    lv_ic_ready_f1   <= 1'b1;

    // Present a fetch in the first cycle after reset
    new_fetch(random_pc(), 6'(below(LV_FTQ_N)));
    lv_fetch_valid_f0 <= 1'b1;
    lv_fetch_pc_f0    <= fetch_pend.pc;
    lv_fetch_idx_f0   <= fetch_pend.idx;
    reset_fetch_open = 1;
    since_reset = 0;
    post_flush = 2;
endtask

task automatic axi_cycle();
    // R beat taken
    if (lv_axi_rvalid && lv_axi_rready) begin
        int id;
        id = int'(lv_axi_rid);
        burst[id].beat++;
        if (lv_axi_rlast) begin
            fill_end_t done;
            done.addr   = burst[id].addr;
            done.last   = cycle;
            done.failed = burst[id].err_beat >= 0;
            if (err_track) fill_ends.push_back(done);
            if (hold_seen && id == hold_id && hold_end < 0) hold_end = cycle;
            burst[id].busy = 0;
            for (int i = 0; i < 8; i++)
                if (burst[i].busy && burst[i].order < burst[id].order) cv_ooo++;
            if (burst[id].err_beat >= 0) begin
                bit demand;
                demand = 0;
                foreach (expect_q[i])
                    if ({page_ppn[expect_q[i].page], expect_q[i].pc[11:6], 6'd0} == burst[id].addr)
                        demand = 1;
                if (!demand) cv_err_other++;
            end
        end
    end
    if (lv_axi_rvalid && !lv_axi_rready) cv_r_backpressure++;
    if (!lv_axi_rvalid && count_busy() > 0) cv_r_gap++;

    // AR accepted
    if (!lv_axi_arvalid) ar_since = -1;
    else if (ar_since < 0) ar_since = cycle;
    if (lv_axi_arvalid && !lv_axi_arready) cv_ar_backpressure++;
    if (lv_axi_arvalid && lv_axi_arready) begin
        int id;
        id = int'(lv_axi_arid);
        if (burst[id].busy) fail($sformatf("AR on busy ID %0d", id));
        if (!legal_line.exists(lv_axi_araddr))
            fail($sformatf("AR for line %h that no ITLB answer allowed", lv_axi_araddr));
        // A request already on the channel at a FENCE.I belongs to a cancelled buffer
        // Buffers match on physical tag and VA set, so only a synonym in the other
        // set may hold the same line at the same time.
        burst[id].live = ar_since > fence_cycle;
        if (burst[id].live) begin
            int same;
            same = 0;
            for (int i = 0; i < 8; i++)
                if (i != id && burst[i].busy && burst[i].live && burst[i].addr == lv_axi_araddr)
                    same++;
            if (same > ((lv_axi_araddr[55:12] == page_ppn[1]) ? 1 : 0))
                fail($sformatf("line %h in %0d live fill buffers", lv_axi_araddr, same + 1));
        end
        burst[id].busy     = 1;
        burst[id].addr     = lv_axi_araddr;
        burst[id].gen      = mem_gen;
        burst[id].beat     = 0;
        burst[id].ready_at = cycle + span(lat_min, lat_max);
        burst[id].order    = ar_count++;
        burst[id].err_beat = -1;
        burst[id].err_resp = AXI_OKAY;
        if (line_bad(lv_axi_araddr) || err_once.exists(lv_axi_araddr)) begin
            burst[id].err_beat = span(0, 3);
            burst[id].err_resp = chance(500) ? AXI_SLVERR : AXI_DECERR;
            if (err_beat_pick >= 0) begin
                burst[id].err_beat = err_beat_pick;
                burst[id].err_resp = err_resp_pick;
            end
            if (err_once.exists(lv_axi_araddr)) err_once.delete(lv_axi_araddr);
        end
        if (hold_line.exists(lv_axi_araddr)) begin
            burst[id].ready_at = 32'h7fff_ffff;
            hold_line.delete(lv_axi_araddr);
            hold_id   = id;
            hold_seen = 1;
            hold_end  = -1;
        end
        ar_since = -1;
        foreach (expect_q[i])
            if ({page_ppn[expect_q[i].page], expect_q[i].pc[11:6], 6'd0} == lv_axi_araddr) begin
                cv_miss++;
                break;
            end
        if (refetch_watch.exists(lv_axi_araddr)) begin
            cv_refetch_after_fence++;
            refetch_watch.delete(lv_axi_araddr);
        end
    end
    if (count_busy() == 8) cv_all_busy++;

    // Next R beat: hold an untaken beat, otherwise pick any ready burst
    if (!(lv_axi_rvalid && !lv_axi_rready)) begin
        int pick[$];
        for (int i = 0; i < 8; i++)
            if (burst[i].busy && burst[i].ready_at <= cycle) pick.push_back(i);
        if (pick.size() > 0 && !chance(rgap_pm)) begin
            int id;
            id = pick[below(pick.size())];
            if (lv_axi_rvalid && int'(lv_axi_rid) != id && burst[lv_axi_rid].busy) cv_interleave++;
            lv_axi_rvalid_q <= 1'b1;
            lv_axi_rid      <= 3'(id);
            lv_axi_rdata    <= mem_beat(burst[id].addr + 56'(16 * burst[id].beat), burst[id].gen);
            lv_axi_rresp    <= (burst[id].beat == burst[id].err_beat) ? burst[id].err_resp : AXI_OKAY;
            lv_axi_rlast    <= burst[id].beat == 3;
        end else begin
            lv_axi_rvalid_q <= 1'b0;
            lv_axi_rdata    <= {4{rand32()}};
            lv_axi_rlast    <= 1'(rand32());
        end
    end

    lv_axi_arready_q <= chance(arready_pm);
endtask

task automatic tlb_cycle();
    // Walks finish whether or not the lookup is still in f1
    if (tlb_busy && tlb_wait > 0) begin
        tlb_wait--;
        if (tlb_wait == 0) begin
            int p;
            p = page_of(tlb_va);
            if (page_flt[p] == LV_FLT_NONE) page_cached[p] = 1;
            tlb_answer(p, tlb_va, 0);
        end
    end

    if (lv_tlb_req_valid_f0) begin
        int p;
        p = page_of(lv_tlb_req_vaddr_f0);
        tlb_busy  = 1;
        tlb_va    = lv_tlb_req_vaddr_f0;
        tlb_wait  = 0;
        if (p < 0) begin
            fail($sformatf("ITLB lookup of %h outside the page pool", lv_tlb_req_vaddr_f0));
            tlb_idle();
        end else if (page_cached[p] || (page_flt[p] != LV_FLT_NONE && chance(500))) begin
            tlb_answer(p, lv_tlb_req_vaddr_f0, 0);
        end else if (lv_tlb_req_pf_f0) begin
            cv_tlb_pf_miss++;
            tlb_answer(p, lv_tlb_req_vaddr_f0, 1);
        end else begin
            cv_tlb_walk++;
            tlb_wait = span(2, 24);
            tlb_idle();
        end
    end else if (lv_tlb_kill_f1) begin
        // The walk of an abandoned lookup still fills the entry
        if (tlb_busy && tlb_wait > 0) begin
            int p;
            p = page_of(tlb_va);
            if (page_flt[p] == LV_FLT_NONE) page_cached[p] = 1;
        end
        tlb_busy = 0;
        tlb_wait = 0;
        tlb_idle();
    end

    // Evictions keep the walk path busy
    if (chance(tlb_evict_pm)) page_cached[below(PAGES)] = 0;
endtask

// Port trace for failing cases, +trace=1
bit trace;

always @(posedge clk) begin
    if (trace && rst_n)
        $display("T %0d f0 %b%b %h/%0d pf %b%b %h fl %b %h fi %b tlb %b%b %h k%b | %b %h %0d m%b | ic %b%b %h/%0d f%0d hw%0d | ar %b%b %0d %h r %b%b %0d %0d %b",
                 cycle + 1, lv_fetch_valid_f0, lv_fetch_ready_f0, lv_fetch_pc_f0, lv_fetch_idx_f0,
                 lv_pf_valid, lv_pf_ready, lv_pf_vaddr, lv_flush_all, lv_flush_mask, lv_fencei,
                 lv_tlb_req_valid_f0, lv_tlb_req_pf_f0, lv_tlb_req_vaddr_f0, lv_tlb_kill_f1,
                 lv_tlb_resp_valid_f1, lv_tlb_resp_ppn_f1, lv_tlb_resp_flt_f1, lv_tlb_resp_miss_f1,
                 lv_ic_valid_f1, lv_ic_ready_f1, lv_ic_pc_f1, lv_ic_idx_f1, lv_ic_flt_f1,
                 lv_ic_flt_hw_f1, lv_axi_arvalid, lv_axi_arready, lv_axi_arid, lv_axi_araddr,
                 lv_axi_rvalid, lv_axi_rready, lv_axi_rid, lv_axi_rresp, lv_axi_rlast);
end

always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
        reset_models();
    end else begin
        bit hold_miss;
        bit taken_flushed;

        // FENCE.I: the stores it orders become visible from this cycle
        if (lv_fencei) begin
            mem_gen++;
            fence_cycle = cycle;
            for (int i = 0; i < 8; i++) burst[i].live = 0;
            if (count_busy() > 0) begin
                cv_fence_inflight++;
                for (int i = 0; i < 8; i++)
                    if (burst[i].busy) refetch_watch[burst[i].addr] = 1;
            end
        end

        axi_cycle();

        // Fetch held on a miss when a flush arrives
        hold_miss = expect_q.size() > 0 && cycle - expect_q[0].accepted > 4 && count_busy() > 0;
        if (lv_flush_all && hold_miss) cv_flush_all_held++;
        if (!lv_flush_all && hold_miss && lv_flush_mask[expect_q[0].idx]) cv_flush_mask_held++;
        if (!lv_flush_all && expect_q.size() > 0 && lv_flush_mask[expect_q[0].idx]) cv_flush_mask_f1++;

        // Delivery. A block that the flush mask of this cycle names can still be
        // taken. It is checked, and the aligner would drop it.
        taken_flushed = 0;
        if (lv_ic_valid_f1 && !lv_ic_ready_f1) cv_ic_backpressure++;
        if (lv_ic_valid_f1 && lv_ic_ready_f1 && !lv_flush_all) begin
            check_delivery();
            if (lv_flush_mask[lv_ic_idx_f1]) begin
                cv_flush_mask_taken++;
                taken_flushed = 1;
            end
        end

        // The fetch presented from the first cycle after reset is refused in the first
        // and must be taken in the second, where a redirect made in the first reaches f0
        since_reset++;
        if (reset_fetch_open) begin
            if (lv_fetch_valid_f0 && lv_fetch_ready_f0) begin
                cv_first_fetch++;
                reset_fetch_open = 0;
            end else if (since_reset >= 2) begin
                fail("fetch presented in the first cycle after reset not taken in the second");
                reset_fetch_open = 0;
            end
        end

        // Fetch and prefetch accepted
        if (lv_fetch_valid_f0 && lv_fetch_ready_f0) begin
            if (!lv_flush_all && !lv_flush_mask[lv_fetch_idx_f0]) begin
                fetch_t f;
                f.pc       = lv_fetch_pc_f0;
                f.idx      = lv_fetch_idx_f0;
                f.page     = page_of(lv_fetch_pc_f0);
                f.gen      = mem_gen;
                f.accepted = cycle;
                f.behind   = expect_q.size() > 0;
                expect_q.push_back(f);
                last_accept = cycle;
            end
            fetch_pend.valid = 0;
        end
        if (lv_pf_valid && lv_pf_ready) begin
            pf_pend = 0;
            cv_pf_accepted++;
            if (count_busy() > 0) cv_pf_during_miss++;
        end

        // Flushes
        if (lv_flush_all || lv_flush_mask != '0) begin
            logic [5:0] restart;
            bit         hit;
            hit     = lv_flush_all || taken_flushed;
            restart = taken_flushed ? lv_ic_idx_f1 : next_idx;
            for (int i = 0; i < expect_q.size() && !hit; i++)
                if (lv_flush_mask[expect_q[i].idx]) begin
                    hit     = 1;
                    restart = expect_q[i].idx;
                end
            if (!hit && fetch_pend.valid && lv_flush_mask[fetch_pend.idx]) begin
                hit     = 1;
                restart = fetch_pend.idx;
            end
            if (!hit && lv_flush_mask[lv_fetch_idx_f0] && lv_fetch_valid_f0 && lv_fetch_ready_f0) begin
                hit     = 1;
                restart = lv_fetch_idx_f0;
            end
            apply_flush(lv_flush_all, lv_flush_mask);
            if (hit) begin
                if (lv_flush_all) begin
                    restart = 6'(below(LV_FTQ_N));
                    if (chance(300)) pf_pend = 0;
                end
                fetch_pend.valid = 0;
                if (!draining && !dir_enable) new_fetch(random_pc(), restart);
                else next_idx = restart;
                post_flush = 2;
            end
        end

        tlb_cycle();

        if (!dir_enable) begin
            phase_left--;
            if (phase_left <= 0) new_phase();
        end

        // Watchdogs
        if (expect_q.size() > 0 && cycle - expect_q[0].accepted > hold_limit &&
            cycle - last_delivery > hold_limit)
            fail($sformatf("no delivery for %0d cycles, pc %h idx %0d waiting", hold_limit,
                           expect_q[0].pc, expect_q[0].idx));
        if (fetch_pend.valid && cycle - fetch_pend.since > hold_limit)
            fail($sformatf("fetch of pc %h not accepted for %0d cycles", fetch_pend.pc, hold_limit));

        plan_inputs();
    end
end

// =============================================================================
// Phases, resets and the end of the run
// =============================================================================

task automatic new_phase();
    case (below(3))
        0: begin
            active_pages = 3;
            active_lines = 8;
        end
        1: begin
            active_pages = 8;
            active_lines = 64;
        end
        default: begin
            active_pages = PAGES;
            active_lines = 64;
        end
    endcase
    phase_left = span(1000, 3000);
endtask


task automatic pulse_reset(input int cycles);
    @(posedge clk);
    #3;
    if (count_busy() > 0 && expect_q.size() > 0) cv_reset_traffic++;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
endtask

task automatic wait_quiet(input int limit);
    int waited;
    waited = 0;
    while ((expect_q.size() > 0 || fetch_pend.valid || count_busy() > 0 || pf_pend) &&
           waited < limit) begin
        @(negedge clk);
        waited++;
    end
    if (waited >= limit)
        fail($sformatf("not quiet after %0d cycles: %0d fetches, %0d bursts outstanding",
                       limit, expect_q.size(), count_busy()));
endtask

// Required cover points of each run
task automatic need(input string what, input int count);
    if (count == 0) fail($sformatf("cover point not reached: %s", what));
endtask

task automatic check_covers();
    $display("cover hit %0d miss %0d crossing %0d page_end %0d ooo %0d interleave %0d all_busy %0d",
             cv_hit, cv_miss, cv_cross, cv_page_end, cv_ooo, cv_interleave, cv_all_busy);
    $display("cover err_demand %0d err_second %0d err_other %0d fence_inflight %0d refetch %0d",
             cv_err_demand, cv_err_second, cv_err_other, cv_fence_inflight, cv_refetch_after_fence);
    $display("cover flush_all_held %0d flush_mask_held %0d flush_mask_f1 %0d flush_mask_taken %0d",
             cv_flush_all_held, cv_flush_mask_held, cv_flush_mask_f1, cv_flush_mask_taken);
    $display("cover tlb_walk %0d tlb_flt %0d", cv_tlb_walk, cv_tlb_flt);
    $display("cover tlb_pf_miss %0d pf %0d pf_with_fills %0d reset_traffic %0d first_fetch %0d",
             cv_tlb_pf_miss, cv_pf_accepted, cv_pf_during_miss, cv_reset_traffic, cv_first_fetch);
    $display("cover rready_low %0d r_gap %0d ar_wait %0d ic_wait %0d", cv_r_backpressure, cv_r_gap,
             cv_ar_backpressure, cv_ic_backpressure);
    $display("deliveries %0d, bursts %0d, cycles %0d", deliveries, ar_count, cycle);

    // The replay of a held head takes the f0 slot in the cycle after the last beat,
    // so a second fetch behind it cannot be looked up two cycles after that beat.
    if (mode == "err") begin
        for (int kind = 0; kind < 3; kind++)
            for (int always_bad = 0; always_bad < 2; always_bad++)
                for (int i = 0; i <= 2 * SWEEP; i++)
                    if (kind != 0 || i != SWEEP + 2)
                        need($sformatf("error kind %0d %s, lookup %0d from the last beat", kind,
                                       always_bad ? "persistent" : "one-shot", i - SWEEP),
                             sweep_seen[kind][always_bad][i]);
        need("one-shot error taken by a lookup in the cycle of the last beat", sweep_fault_at_end);
        need("AXI error on the second line", cv_err_second);
        return;
    end

    need("hit", cv_hit);
    need("demand miss", cv_miss);
    need("block across a line", cv_cross);
    need("ITLB walk", cv_tlb_walk);
    need("ITLB fault", cv_tlb_flt);
    need("aligner backpressure", cv_ic_backpressure);
    if (mode != "dir") begin
        need("block at a page end", cv_page_end);
        need("fills out of order", cv_ooo);
        need("interleaved beats", cv_interleave);
        need("R gaps from the slave", cv_r_gap);
        need("AR backpressure", cv_ar_backpressure);
        need("AXI error on demand", cv_err_demand);
        need("flush mask on the oldest fetch", cv_flush_mask_f1);
        need("block taken in the cycle of the mask that drops it", cv_flush_mask_taken);
    end
    if (mode == "s1" || mode == "s2") begin
        need("AXI error on the second line", cv_err_second);
        need("AXI error on a prefetch or dropped fetch", cv_err_other);
    end
    if (mode == "s1" || mode == "s2" || mode == "dir") begin
        need("FENCE.I with fills in flight", cv_fence_inflight);
        need("refetch of a line in flight at FENCE.I", cv_refetch_after_fence);
        need("flush_all with a miss held", cv_flush_all_held);
        need("flush mask with a miss held", cv_flush_mask_held);
    end
    if (mode == "s1" || mode == "dir") need("prefetch ITLB miss", cv_tlb_pf_miss);
    if (mode == "s2" || mode == "dir") need("all fill buffers busy", cv_all_busy);
    if (mode == "dir") need("AXI error on the second line", cv_err_second);
    if (mode == "rst") begin
        need("reset with traffic", cv_reset_traffic);
        need("fetch presented in the first cycle after reset", cv_first_fetch);
    end
endtask

// =============================================================================
// Directed cases
// =============================================================================

task automatic dir_fetch_and_wait(input logic [63:0] pc);
    @(negedge clk);
    dir_fetch    = 1;
    dir_fetch_pc = pc;
    while (dir_fetch) @(negedge clk);
    wait_quiet(3000);
endtask

function automatic logic [55:0] line_pa(input int p, input logic [11:0] offset);
    return {page_ppn[p], offset[11:6], 6'd0};
endfunction

task automatic dir_prefetch(input logic [63:0] va);
    @(negedge clk);
    dir_pf    = 1;
    dir_pf_va = va;
    while (dir_pf || pf_pend) @(negedge clk);
endtask

task automatic dir_flush(input bit all, input bit fence);
    @(negedge clk);
    dir_flush_all  = all;
    dir_fence      = fence;
    dir_flush_tail = !all;
    while (dir_flush_all || dir_flush_tail) @(negedge clk);
endtask

task automatic run_directed();
    longint count;

    // Translations stay resident unless named, and no line fails unless named
    dir_enable   = 1;
    tlb_evict_pm = 0;
    bad_line_pm  = 0;
    active_pages = 6;
    active_lines = 64;
    lat_min      = 40;
    lat_max      = 80;
    wait_quiet(3000);
    for (int p = 0; p < PAGES; p++) page_cached[p] = 1;
    page_cached[2] = 0;

    // Miss then hit on one line, and a block across two lines
    dir_fetch_and_wait({page_vpn[0], 12'h100});
    dir_fetch_and_wait({page_vpn[0], 12'h108});
    dir_fetch_and_wait({page_vpn[0], 12'h13a});

    // Translation faults, with and without a walk
    page_cached[PAGES-2] = 0;
    dir_fetch_and_wait({page_vpn[PAGES-2], 12'h020});
    dir_fetch_and_wait({page_vpn[PAGES-1], 12'h020});

    // Prefetch of a page the ITLB does not hold starts no fill
    count = ar_count;
    dir_prefetch({page_vpn[2], 12'h0c0});
    repeat (20) @(negedge clk);
    if (ar_count != count) fail("prefetch with an ITLB miss started a fill");
    dir_fetch_and_wait({page_vpn[2], 12'h0c2});

    // Demand miss held, flushed by lv_flush_all: the fill is still installed
    @(negedge clk);
    dir_fetch    = 1;
    dir_fetch_pc = {page_vpn[0], 12'h400};
    repeat (10) @(negedge clk);
    dir_flush(1, 0);
    wait_quiet(3000);
    count = ar_count;
    dir_fetch_and_wait({page_vpn[0], 12'h404});
    if (ar_count != count) fail("line of a flushed demand miss was not installed");

    // Demand miss held, flushed by the mask, and the index reused
    @(negedge clk);
    dir_fetch    = 1;
    dir_fetch_pc = {page_vpn[1], 12'h800};
    repeat (10) @(negedge clk);
    dir_flush(0, 0);
    dir_fetch_and_wait({page_vpn[0], 12'h100});

    // Six prefetches take the buffers open to probes and a block across two
    // lines the last two: every fill buffer busy. Three more prefetches wait
    // for free buffers.
    for (int i = 0; i < 6; i++) dir_prefetch({page_vpn[4], 6'(i + 8), 6'd0});
    dir_fetch_and_wait({page_vpn[4], 12'h7f0});
    for (int i = 6; i < 9; i++) dir_prefetch({page_vpn[4], 6'(i + 8), 6'd0});

    // Prefetch fill with an error installs nothing, and demand fetches again
    count = ar_count;
    err_once[line_pa(5, 12'he00)] = 1;
    dir_prefetch({page_vpn[5], 12'he00});
    repeat (10) @(negedge clk);
    wait_quiet(3000);
    if (ar_count == count || err_once.size() != 0) fail("prefetch of a missing line started no fill");
    count = ar_count;
    dir_fetch_and_wait({page_vpn[5], 12'he10});
    if (ar_count == count) fail("line of a failed prefetch fill was installed");

    // Demand fill with an error, then a clean refetch
    err_once[line_pa(0, 12'hc00)] = 1;
    expect_err_once[line_pa(0, 12'hc00)] = 1;
    dir_fetch_and_wait({page_vpn[0], 12'hc06});
    dir_fetch_and_wait({page_vpn[0], 12'hc06});

    // Error on the second line of a crossing block
    err_once[line_pa(0, 12'hd00)] = 1;
    expect_err_once[line_pa(0, 12'hd00)] = 1;
    dir_fetch_and_wait({page_vpn[0], 12'hcf0});

    // FENCE.I with fills in flight: nothing installed, refetched with new data
    for (int i = 0; i < 4; i++) dir_prefetch({page_vpn[3], 6'(i), 6'd0});
    @(negedge clk);
    dir_fetch    = 1;
    dir_fetch_pc = {page_vpn[3], 12'h100};
    repeat (6) @(negedge clk);
    dir_flush(1, 1);
    for (int i = 0; i < 5; i++) dir_fetch_and_wait({page_vpn[3], 6'(i), 6'd4});

    // The synonym in the other set sees the new data too
    dir_fetch_and_wait({page_vpn[1], 12'h004});
    dir_fetch_and_wait({page_vpn[1], 12'h104});

    dir_enable = 0;
endtask

// =============================================================================
// Error timing sweep
// =============================================================================

int err_line_next;

// Fresh lines on pages 6 to 21, so that no case finds a line an earlier one left
task automatic err_lines(input int count, output int page, output logic [11:0] offset);
    if (err_line_next % 64 + count > 64) err_line_next += 64 - err_line_next % 64;
    page   = 6 + err_line_next / 64;
    offset = {6'(err_line_next % 64), 6'd0};
    err_line_next += count;
endtask

task automatic wait_hold(input string what);
    int waited;
    waited = 0;
    while (!hold_seen && waited < 200) begin
        @(negedge clk);
        waited++;
    end
    if (!hold_seen) fail($sformatf("%s: no burst for the failing line", what));
endtask

// Release the held burst and present the probe fetch so that its f1 lookup falls
// offset cycles after the last beat. The beats are taken in release + 1 to + 4.
task automatic err_probe(input logic [63:0] pc, input int offset, input int lead);
    int fetch_at;
    fetch_at = cycle + lead;
    burst[hold_id].ready_at = fetch_at - 2 - offset;
    dir_fetch_at = fetch_at;
    dir_fetch    = 1;
    dir_fetch_pc = pc;
    while (dir_fetch) @(negedge clk);
endtask

task automatic err_case(input int kind, input int offset, input bit always_bad, input int number);
    int          page;
    logic [11:0] base;
    logic [55:0] line;
    logic [63:0] va;
    int          seen;
    string       what;

    what = $sformatf("error case %0d (kind %0d, offset %0d, %s)", number, kind, offset,
                     always_bad ? "persistent" : "one-shot");
    err_lines(kind == 2 ? 2 : 1, page, base);
    if (kind == 2) base = base + 12'd64;
    line = line_pa(page, base);
    va   = {page_vpn[page], base};

    if (always_bad) err_always[line] = 1;
    else err_once[line] = 1;
    hold_line[line] = 1;
    hold_seen       = 0;
    err_beat_pick   = number % 4;
    err_resp_pick   = (number % 8 < 4) ? AXI_SLVERR : AXI_DECERR;
    @(negedge clk);

    case (kind)
        // Held demand miss, then a second fetch of the line around the last beat
        0: begin
            dir_fetch    = 1;
            dir_fetch_pc = va + 64'(2 * (number % 16));
            while (dir_fetch) @(negedge clk);
            wait_hold(what);
            err_probe(va + 64'h10 + 64'(2 * (number % 9)), offset, 14 + number % 9);
        end

        // Demand miss dropped by lv_flush_all, refetched after the flush
        1: begin
            dir_fetch    = 1;
            dir_fetch_pc = va + 64'h10;
            while (dir_fetch) @(negedge clk);
            wait_hold(what);
            dir_flush(1, 0);
            err_probe(va + 64'(2 * (number % 17)), offset, 16);
        end

        // Block from a resident line into the failing line, allocated by a probe or
        // by a flushed demand miss
        default: begin
            dir_fetch_and_wait(va - 64'd64);
            hold_seen = 0;
            if (number % 2 == 0) begin
                dir_prefetch(va);
            end else begin
                @(negedge clk);
                dir_fetch    = 1;
                dir_fetch_pc = va + 64'h08;
                while (dir_fetch) @(negedge clk);
            end
            wait_hold(what);
            if (number % 2 != 0) dir_flush(1, 0);
            err_probe(va - 64'd64 + 64'h22 + 64'(2 * (number % 15)), offset, 16);
        end
    endcase

    wait_quiet(hold_limit);
    dir_fetch_at = 0;

    seen = last_accept + 1 - hold_end;
    if (hold_end < 0 || seen < -SWEEP || seen > SWEEP)
        fail($sformatf("%s: lookup fell %0d cycles from the last beat", what, seen));
    else begin
        sweep_seen[kind][always_bad][seen + SWEEP]++;
        if (seen == 0 && fill_failed(line, last_accept + 1)) sweep_fault_at_end++;
    end
    if (trace) $display("%s: lookup %0d cycles after the last beat", what, seen);
endtask

task automatic run_err();
    int number;

    // Translations resident, AXI and aligner without gaps so that the offsets are exact
    dir_enable    = 1;
    err_track     = 1;
    tlb_evict_pm  = 0;
    bad_line_pm   = 0;
    arready_pm    = 1000;
    rgap_pm       = 0;
    ready_pm      = 1000;
    stall_pm      = 0;
    lat_min       = 4;
    lat_max       = 12;
    wait_quiet(3000);
    for (int p = 0; p < PAGES; p++) page_cached[p] = 1;

    number = 0;
    for (int kind = 0; kind < 3; kind++)
        for (int always_bad = 0; always_bad < 2; always_bad++)
            for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
                err_case(kind, offset, always_bad, number);
                number++;
            end

    err_beat_pick = -1;
    dir_enable    = 0;
endtask

// =============================================================================
// Main
// =============================================================================

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_icache";
    if (!$value$plusargs("mode=%s", mode)) mode = "s1";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    hold_limit    = (mode == "err") ? 300 : HOLD_LIMIT;
    err_beat_pick = -1;
    dir_fetch_at  = 0;
    rng_state = mix64(64'(seed) + 64'd1);
    ctl_state = mix64(64'(seed) + 64'd2);

    fetch_idle_pm = 100;
    seq_pm        = 600;
    pf_pm         = 150;
    ready_pm      = 850;
    stall_pm      = 5;
    arready_pm    = 700;
    rgap_pm       = 200;
    lat_min       = 4;
    lat_max       = 40;
    flush_all_pm  = 8;
    fence_pm      = 250;
    flush_mask_pm = 15;
    bad_line_pm   = 25;
    tlb_evict_pm  = 20;
    if (mode == "rinit") begin
        pf_pm = 0;
    end
    if (mode == "s2") begin
        ready_pm      = 600;
        stall_pm      = 20;
        arready_pm    = 400;
        rgap_pm       = 400;
        lat_min       = 20;
        lat_max       = 120;
        pf_pm         = 400;
        flush_all_pm  = 15;
        flush_mask_pm = 30;
        bad_line_pm   = 60;
    end

    cycle = 0;
    mem_gen = 0;
    next_idx = 0;
    build_pages();
    new_phase();
    dir_enable = 0;
    draining = 0;

    // A falling edge, so that the asynchronous reset is seen at time zero
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (mode == "dir") begin
        run_directed();
    end else if (mode == "err") begin
        run_err();
    end else if (mode == "rst") begin
        while (cycle < run_cycles) begin
            repeat (ctl_span(100, 1500)) @(posedge clk);
            pulse_reset(ctl_span(1, 5));
        end
    end else begin
        repeat (run_cycles) @(posedge clk);
    end

    draining = 1;
    wait_quiet(hold_limit);
    repeat (5) @(posedge clk);
    check_covers();
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first at %s", test_name, errors, first_error);
    $finish;
end

endmodule
