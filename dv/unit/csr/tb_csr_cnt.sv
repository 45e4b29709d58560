// =============================================================================
// tb_csr_cnt.sv : lv_csr counters and control registers
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"
`include "lv_csr.vh"
`include "lv_ctl.vh"

localparam CTL_N    = 8;
localparam CNT_N    = 33;
localparam CNT_BASE = 12'h100;

// Counter indices of the register map
localparam C_CYCLES       = 0;
localparam C_UC_HIT       = 26;
localparam C_UC_INVAL     = 32;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg         req_valid;
wire        req_ready;
reg  [11:0] req_addr;
reg         req_write;
reg  [63:0] req_wdata;
wire        resp_valid;
wire [63:0] resp_rdata;
wire        resp_err;

// Event inputs by counter index, CYCLES has none
reg  [5:0]  evt [0:CNT_N-1];

wire                             ctl_pred_en;
wire [LV_CTL_BODY_MAX_W-1:0]     ctl_body_max;
wire [LV_CTL_LEARN_WIN_W-1:0]    ctl_learn_win;
wire [LV_CTL_CRIT_WIN_W-1:0]     ctl_crit_win;
wire [LV_CTL_EPOCH_W-1:0]        ctl_epoch_len;
wire [LV_CTL_THR_SHIFT_W-1:0]    ctl_thr_shift;
wire [LV_CTL_THR_PERIOD_W-1:0]   ctl_thr_period;
wire                             ctl_uopc_en;

lv_csr dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .lv_csr_req_valid   (req_valid),
    .lv_csr_req_ready   (req_ready),
    .lv_csr_req_addr    (req_addr),
    .lv_csr_req_write   (req_write),
    .lv_csr_req_wdata   (req_wdata),
    .lv_csr_resp_valid  (resp_valid),
    .lv_csr_resp_rdata  (resp_rdata),
    .lv_csr_resp_err    (resp_err),
    .lv_evt_dispatch    (evt[1][2:0]),
    .lv_evt_retire      (evt[2][2:0]),
    .lv_evt_fetch       (evt[3][0]),
    .lv_evt_mis_cond    (evt[4][0]),
    .lv_evt_mis_ind     (evt[5][0]),
    .lv_evt_mis_ret     (evt[6][0]),
    .lv_evt_rdr_be      (evt[7][0]),
    .lv_evt_rdr_res     (evt[8][0]),
    .lv_evt_rdr_pd      (evt[9][0]),
    .lv_evt_rdr_p2      (evt[10][0]),
    .lv_evt_rdr_p1      (evt[11][0]),
    .lv_evt_flush       (evt[12][0]),
    .lv_evt_ic_miss     (evt[13][0]),
    .lv_evt_ic_pf       (evt[14][0]),
    .lv_evt_itlb_miss   (evt[15][0]),
    .lv_evt_stall_be    (evt[16][0]),
    .lv_evt_stall_preg  (evt[17][0]),
    .lv_evt_stall_ckpt  (evt[18][0]),
    .lv_evt_stall_gtag  (evt[19][0]),
    .lv_evt_rgn_open    (evt[20][0]),
    .lv_evt_rgn_close   (evt[21][0]),
    .lv_evt_rgn_div     (evt[22][0]),
    .lv_evt_false_path  (evt[23][2:0]),
    .lv_evt_flush_avoid (evt[24][0]),
    .lv_evt_thr_move    (evt[25][5:0]),
    .lv_evt_uc_hit      (evt[26][0]),
    .lv_evt_uc_miss     (evt[27][0]),
    .lv_evt_uc_blk_cache(evt[28][2:0]),
    .lv_evt_uc_blk_fetch(evt[29][2:0]),
    .lv_evt_uc_build    (evt[30][0]),
    .lv_evt_uc_drop     (evt[31][0]),
    .lv_evt_uc_inval    (evt[32][0]),
    .lv_ctl_pred_en     (ctl_pred_en),
    .lv_ctl_body_max    (ctl_body_max),
    .lv_ctl_learn_win   (ctl_learn_win),
    .lv_ctl_crit_win    (ctl_crit_win),
    .lv_ctl_epoch_len   (ctl_epoch_len),
    .lv_ctl_thr_shift   (ctl_thr_shift),
    .lv_ctl_thr_period  (ctl_thr_period),
    .lv_ctl_uopc_en     (ctl_uopc_en)
);

initial clk = 1'b0;
always #1 clk = !clk;

// =============================================================================
// Register-map model
// =============================================================================

typedef struct {
    int              due;
    logic [11:0]     addr;
    bit              write;
    bit              err;
    longint unsigned value;
} expect_t;

// Reset value, lowest and highest legal value, by address
longint unsigned ctl_reset [0:CTL_N-1] = '{1, 32, 32, 14, 2, 5, 8, 1};
longint unsigned ctl_low   [0:CTL_N-1] = '{0, 8, 8, 10, 0, 1, 1, 0};
longint unsigned ctl_high  [0:CTL_N-1] = '{1, 32, 32, 20, 4, 7, 15, 1};
int              evt_width [0:CNT_N-1] = '{0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
                                           1, 1, 1, 1, 3, 1, 6, 1, 1, 3, 3, 1, 1, 1};

longint unsigned control [0:CTL_N-1];
longint unsigned visible [0:CTL_N-1];
longint unsigned counter [0:CNT_N-1];
expect_t         expects[$];
expect_t         ctl_due[$];
logic [11:0]     script[$];

string test_name;
string first_error;
int    errors;
int    cycles;
int    seed;
int    cycle;
int    phase;
int    busy;

logic [11:0]     last_write_addr;
bit              last_was_write;

// Cover counts
int cover_uc_exact;
int cover_uc_write;
int cover_uc_events;
int cover_wrap_lo;
int cover_wrap_hi;
int cover_back_to_back;
int cover_uopc_toggle;
int cover_unmapped;
int cover_reset_reads;

function automatic int urand(input int range);
    return int'($urandom % range);
endfunction

function automatic bit chance(input int per_mille);
    return urand(1000) < per_mille;
endfunction

function automatic longint unsigned urand64();
    return {$urandom, $urandom};
endfunction

function automatic bit is_control(input logic [11:0] addr);
    return addr < CTL_N;
endfunction

function automatic bit is_counter(input logic [11:0] addr);
    return addr >= CNT_BASE && addr < CNT_BASE + CNT_N;
endfunction

function automatic longint unsigned clamp(input int addr, input longint unsigned value);
    if (ctl_low[addr] == 0 && ctl_high[addr] == 1) return value & 64'd1;
    if (value < ctl_low[addr]) return ctl_low[addr];
    if (value > ctl_high[addr]) return ctl_high[addr];
    return value;
endfunction

task automatic report_error(input string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
endtask

task automatic model_reset();
    for (int a = 0; a < CTL_N; a++) begin
        control[a] = ctl_reset[a];
        visible[a] = ctl_reset[a];
    end
    for (int i = 0; i < CNT_N; i++) counter[i] = 0;
    expects.delete();
    ctl_due.delete();
    script.delete();
    last_was_write = 1'b0;

    // Every register read first, then the random traffic
    for (int a = 0; a < CTL_N; a++) script.push_back(12'(a));
    for (int i = 0; i < CNT_N; i++) script.push_back(12'(CNT_BASE + i));
endtask

// =============================================================================
// Stimulus
// =============================================================================

// Dense, sparse and idle stretches of events, with the cache events on their own
task automatic drive_events();
    int density;
    int uc_density;
    density = (cycle / 700) % 3 == 0 ? 900 : (cycle / 700) % 3 == 1 ? 150 : 0;
    uc_density = (cycle / 500) % 4 == 3 ? 0 : (cycle / 500) % 4 == 0 ? 950 : 300;
    for (int i = 1; i < CNT_N; i++) begin
        if (chance(i >= C_UC_HIT ? uc_density : density))
            evt[i] = 6'(urand(1 << evt_width[i]));
        else
            evt[i] = '0;
    end
endtask

function automatic longint unsigned write_value();
    case (urand(6))
        0: return 64'hFFFF_FFF0 + urand(16);
        1: return 64'hFFFF_FFFF_FFFF_FFF0 + urand(16);
        2: return 0;
        3: return urand64();
        4: return urand(64);
        default: return 64'h0000_0001_FFFF_FFE0 + urand(32);
    endcase
endfunction

// Next request, or none
task automatic drive_request();
    int kind;
    req_valid = 1'b0;
    req_write = 1'b0;
    req_wdata = '0;
    req_addr  = '0;
    if (script.size() != 0) begin
        req_valid = 1'b1;
        req_addr  = script.pop_front();
        return;
    end
    if (!chance(busy)) return;

    req_valid = 1'b1;
    kind = urand(100);
    if (last_was_write && chance(300)) begin
        req_addr = last_write_addr;
    end else if (kind < 35) begin
        req_addr = 12'(CNT_BASE + C_UC_HIT + urand(C_UC_INVAL - C_UC_HIT + 1));
        req_write = chance(350);
    end else if (kind < 65) begin
        req_addr = 12'(CNT_BASE + urand(CNT_N));
        req_write = chance(300);
    end else if (kind < 85) begin
        req_addr = 12'(urand(CTL_N));
        req_write = chance(500);
    end else begin
        // Addresses that a short decode could alias onto a register
        case (urand(7))
            0: req_addr = 12'h008 + 12'(urand(8));
            1: req_addr = 12'h121 + 12'(urand(31));
            2: req_addr = 12'h140 + 12'(urand(64));
            3: req_addr = 12'h300 + 12'(urand(CNT_N));
            4: req_addr = 12'h800 + 12'(urand(CTL_N));
            5: req_addr = 12'h0FF;
            default: req_addr = 12'(urand(4096));
        endcase
        req_write = chance(500);
    end
    if (req_write) req_wdata = is_control(req_addr) ? (chance(500) ? 64'(urand(2)) : urand64()) : write_value();
endtask

// =============================================================================
// Cycle
// =============================================================================

task automatic check_response();
    expect_t e;
    string   what;
    if (expects.size() != 0 && expects[0].due == cycle) begin
        e = expects.pop_front();
        what = $sformatf("%s 0x%03h", e.write ? "write" : "read", e.addr);
        if (resp_valid !== 1'b1) begin
            report_error({what, ": no response"});
        end else if (resp_err !== e.err) begin
            report_error($sformatf("%s: lv_csr_resp_err %b, expected %b", what, resp_err, e.err));
        end else if (resp_rdata !== e.value) begin
            report_error($sformatf("%s: read data 0x%016h, expected 0x%016h", what, resp_rdata, e.value));
        end
    end else if (resp_valid !== 1'b0) begin
        report_error("response without a request");
    end
endtask

task automatic check_fields();
    logic [63:0] seen [0:CTL_N-1];

    // Writes reach the units two cycles after their acceptance
    while (ctl_due.size() != 0 && ctl_due[0].due == cycle) begin
        if (ctl_due[0].addr == 7 && visible[7] != ctl_due[0].value) cover_uopc_toggle++;
        visible[ctl_due[0].addr] = ctl_due[0].value;
        void'(ctl_due.pop_front());
    end

    seen[0] = 64'(ctl_pred_en);
    seen[1] = 64'(ctl_body_max);
    seen[2] = 64'(ctl_learn_win);
    seen[3] = 64'(ctl_crit_win);
    seen[4] = 64'(ctl_epoch_len);
    seen[5] = 64'(ctl_thr_shift);
    seen[6] = 64'(ctl_thr_period);
    seen[7] = 64'(ctl_uopc_en);
    for (int a = 0; a < CTL_N; a++) begin
        if (seen[a] !== visible[a])
            report_error($sformatf("control field of 0x%03h is %0d, expected %0d", a, seen[a], visible[a]));
    end
endtask

task automatic accept();
    expect_t e;
    int      index;
    e.due   = cycle + 2;
    e.addr  = req_addr;
    e.write = req_write;
    e.err   = !is_control(req_addr) && !is_counter(req_addr);
    e.value = 0;
    if (e.err) cover_unmapped++;
    if (!e.err && !req_write) begin
        if (is_control(req_addr)) begin
            e.value = control[req_addr];
        end else begin
            index = req_addr - CNT_BASE;
            e.value = counter[index];
            if (index >= C_UC_HIT && counter[index] != 0) cover_uc_exact++;
            if (phase == 0 && cycle < CTL_N + CNT_N + 2) cover_reset_reads++;
            if (last_was_write && last_write_addr == req_addr) cover_back_to_back++;
        end
    end
    expects.push_back(e);

    last_was_write = req_write && !e.err;
    last_write_addr = req_addr;
endtask

// Counters add the events of this cycle, except one written in it
task automatic count_events(input bit written, input int written_index);
    longint unsigned previous;
    for (int i = 0; i < CNT_N; i++) begin
        if (!(written && written_index == i)) begin
            previous = counter[i];
            counter[i] += (i == C_CYCLES) ? 1 : evt[i];
            if (counter[i][31:0] < previous[31:0]) cover_wrap_lo++;
            if (counter[i] < previous) cover_wrap_hi++;
            if (i >= C_UC_HIT && evt[i] != 0) cover_uc_events++;
        end
    end
endtask

task automatic step();
    bit      written;
    int      index;
    expect_t e;

    check_response();
    if (req_ready !== (cycle != 0))
        report_error($sformatf("lv_csr_req_ready %b in cycle %0d after reset", req_ready, cycle));
    check_fields();

    // Request and events of this cycle
    if (cycle == 0) begin
        req_valid = 1'b1;
        req_addr  = 12'h007;
        req_write = 1'b1;
        req_wdata = 64'd0;
    end else begin
        drive_request();
    end
    drive_events();

    written = 1'b0;
    index = 0;
    if (req_valid && cycle != 0) begin
        accept();
        if (req_write && is_control(req_addr)) begin
            control[req_addr] = clamp(req_addr, req_wdata);
            e.due = cycle + 2;
            e.addr = req_addr;
            e.value = control[req_addr];
            ctl_due.push_back(e);
        end else if (req_write && is_counter(req_addr)) begin
            written = 1'b1;
            index = req_addr - CNT_BASE;
            counter[index] = req_wdata;
            if (index >= C_UC_HIT) cover_uc_write++;
        end
    end
    count_events(written, index);
endtask

task automatic hold_reset();
    rst_n <= 1'b0;
    req_valid = 1'b0;
    for (int i = 0; i < CNT_N; i++) evt[i] = '0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
endtask

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_csr_cnt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    errors = 0;
    cover_uc_exact = 0;
    cover_uc_write = 0;
    cover_uc_events = 0;
    cover_wrap_lo = 0;
    cover_wrap_hi = 0;
    cover_back_to_back = 0;
    cover_uopc_toggle = 0;
    cover_unmapped = 0;
    cover_reset_reads = 0;
    req_addr = '0;
    req_write = 1'b0;
    req_wdata = '0;
    rst_n = 1'b0;

    // Two runs, each from a reset, the second at full request rate
    for (phase = 0; phase < 2; phase++) begin
        busy = phase == 0 ? 600 : 1000;
        @(posedge clk);
        hold_reset();

        // Inputs change and outputs are sampled just before the next edge
        for (cycle = 0; cycle < cycles / 2; cycle++) begin
            #1.5;
            step();
            @(posedge clk);
        end
    end

    $display("COVER uc_exact=%0d uc_write=%0d uc_events=%0d wrap_lo=%0d wrap_hi=%0d back_to_back=%0d",
             cover_uc_exact, cover_uc_write, cover_uc_events, cover_wrap_lo, cover_wrap_hi,
             cover_back_to_back);
    $display("COVER uopc_toggle=%0d unmapped=%0d reset_reads=%0d", cover_uopc_toggle, cover_unmapped,
             cover_reset_reads);
    if (cover_uc_exact < 500 || cover_uc_write < 200 || cover_uc_events < 1000 || cover_wrap_lo < 20 ||
        cover_wrap_hi < 5 || cover_back_to_back < 50 || cover_uopc_toggle < 20 || cover_unmapped < 100 ||
        cover_reset_reads < CNT_N) begin
        $display("FAIL %s: cover point not reached", test_name);
    end else if (errors == 0) begin
        $display("PASS %s", test_name);
    end else begin
        $display("FAIL %s: %0d errors, first %s", test_name, errors, first_error);
    end
    $finish;
end

endmodule
