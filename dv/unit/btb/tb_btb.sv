// =============================================================================
// tb_btb.sv : L0 and main BTB of lv_btb against a model
// =============================================================================

`timescale 1ns / 1ps

module tb;

`include "lv_params.vh"

localparam L0_N      = 16;
localparam SETS      = 1024;
localparam WAYS      = 4;
localparam QUEUE_N   = 2;
localparam RECENT_N  = 4;
localparam SLOTS_W   = 2 * LV_SI_W;
localparam HOT_SETS  = 3;
localparam MAIN_POOL = 22;
localparam L0_POOL   = 24;
localparam HOLD_MAX  = 64;

// =============================================================================
// Design
// =============================================================================

reg clk;
reg rst_n;

reg                bp_valid;
reg  [63:0]        bp_pc;
wire               l0_hit;
wire [SLOTS_W-1:0] l0_slot;
wire [1:0]         l0_taken;
wire [63:0]        l0_target;
wire               btb_hit;
wire [SLOTS_W-1:0] btb_slot;
wire [127:0]       btb_target;
wire [7:0]         btb_meta;
wire [63:0]        ras_top;
wire               ind_hit;
wire [63:0]        ind_target;
wire [68:0]        ras_ckpt;
reg                l0_wr_valid;
reg  [63:0]        l0_wr_pc;
reg  [SLOTS_W-1:0] l0_wr_slot;
reg  [1:0]         l0_wr_taken;
reg  [63:0]        l0_wr_target;
reg                upd_valid;
wire               upd_ready;
reg  [63:0]        upd_pc;
reg  [SLOTS_W-1:0] upd_slot;
reg  [127:0]       upd_target;
reg  [7:0]         upd_meta;
wire               steal;

lv_btb dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .lv_bp_valid_p0    (bp_valid),
    .lv_bp_pc_p0       (bp_pc),
    .lv_bp_path_p0     (16'h0),
    .lv_l0_hit_p0      (l0_hit),
    .lv_l0_slot_p0     (l0_slot),
    .lv_l0_taken_p0    (l0_taken),
    .lv_l0_target_p0   (l0_target),
    .lv_btb_hit_p1     (btb_hit),
    .lv_btb_slot_p1    (btb_slot),
    .lv_btb_target_p1  (btb_target),
    .lv_btb_meta_p1    (btb_meta),
    .lv_ras_top_p2     (ras_top),
    .lv_ind_hit_p2     (ind_hit),
    .lv_ind_target_p2  (ind_target),
    .lv_ras_push_p2    (1'b0),
    .lv_ras_pop_p2     (1'b0),
    .lv_ras_addr_p2    (64'h0),
    .lv_ras_ckpt_p2    (ras_ckpt),
    .lv_ras_fix_valid  (1'b0),
    .lv_ras_fix_ckpt   (69'h0),
    .lv_ras_fix_push   (1'b0),
    .lv_ras_fix_pop    (1'b0),
    .lv_ras_fix_addr   (64'h0),
    .lv_ras_cmt_restore(1'b0),
    .lv_ras_cmt_valid  (6'h0),
    .lv_ras_cmt_push   (6'h0),
    .lv_ras_cmt_pop    (6'h0),
    .lv_ras_cmt_addr   (384'h0),
    .lv_l0_wr_valid    (l0_wr_valid),
    .lv_l0_wr_pc       (l0_wr_pc),
    .lv_l0_wr_slot     (l0_wr_slot),
    .lv_l0_wr_taken    (l0_wr_taken),
    .lv_l0_wr_target   (l0_wr_target),
    .lv_btb_upd_valid  (upd_valid),
    .lv_btb_upd_ready  (upd_ready),
    .lv_btb_upd_pc     (upd_pc),
    .lv_btb_upd_slot   (upd_slot),
    .lv_btb_upd_target (upd_target),
    .lv_btb_upd_meta   (upd_meta),
    .lv_ind_upd_valid  (1'b0),
    .lv_ind_upd_pc     (64'h0),
    .lv_ind_upd_path   (16'h0),
    .lv_ind_upd_target (64'h0),
    .lv_btb_steal_p0   (steal)
);

initial clk = 1'b0;
always #1 clk = !clk;

// =============================================================================
// L0 model
// =============================================================================

bit                 l0_valid  [L0_N];
logic [62:0]        l0_pc     [L0_N];
logic [SLOTS_W-1:0] l0_slots  [L0_N];
logic [1:0]         l0_takens [L0_N];
logic [63:0]        l0_tgt    [L0_N];
logic [15:0]        lfsr;

function automatic int l0_find(input logic [63:0] pc);
    for (int e = 0; e < L0_N; e++) begin
        if (l0_valid[e] && l0_pc[e] == pc[63:1]) return e;
    end
    return -1;
endfunction

// =============================================================================
// Main BTB model
// =============================================================================

typedef struct {
    logic [63:0]        pc;
    logic [SLOTS_W-1:0] slot;
    logic [127:0]       target;
    logic [7:0]         meta;
} update_t;

bit                 m_valid [SETS][WAYS];
logic [15:0]        m_tag   [SETS][WAYS];
logic [SLOTS_W-1:0] m_slots [SETS][WAYS];
logic [19:0]        m_low   [SETS][WAYS][2];
logic [1:0]         m_code  [SETS][WAYS][2];
logic [2:0]         plru    [SETS];

bit                 recent_valid [RECENT_N];
logic [9:0]         recent_set   [RECENT_N];
logic [15:0]        recent_tag   [RECENT_N];
logic [1:0]         recent_way   [RECENT_N];
int                 recent_next;

update_t            queue[$];

function automatic logic [9:0] set_of(input logic [63:0] pc);
    return pc[10:1] ^ pc[20:11];
endfunction

function automatic logic [15:0] tag_of(input logic [63:0] pc);
    return pc[26:11] ^ pc[42:27];
endfunction

function automatic logic [1:0] code_of(input logic [63:0] pc, input logic [63:0] target);
    if (target[63:21] == pc[63:21]) return 2'd0;
    if (target[63:21] == pc[63:21] + 43'd1) return 2'd1;
    if (target[63:21] == pc[63:21] - 43'd1) return 2'd2;
    return 2'd0;
endfunction

function automatic logic [63:0] rebuild(input logic [63:0] pc, input logic [1:0] code,
                                        input logic [19:0] low);
    logic [42:0] high;
    high = pc[63:21];
    if (code == 2'd1) high = high + 43'd1;
    if (code == 2'd2) high = high - 43'd1;
    return {high, low, 1'b0};
endfunction

function automatic int hit_way(input logic [63:0] pc);
    logic [9:0] set;
    set = set_of(pc);
    for (int w = 0; w < WAYS; w++) begin
        if (m_valid[set][w] && m_tag[set][w] == tag_of(pc)) return w;
    end
    return -1;
endfunction

function automatic logic [2:0] touched(input logic [2:0] bits, input int way);
    logic [1:0] w;
    w = way[1:0];
    bits[2] = !w[1];
    if (w[1]) bits[1] = !w[0];
    else bits[0] = !w[0];
    return bits;
endfunction

function automatic int victim(input logic [2:0] bits);
    return bits[2] ? (2 + bits[1]) : bits[0];
endfunction

// =============================================================================
// Stimulus pools
// =============================================================================

logic [63:0] main_pool [MAIN_POOL];
logic [7:0]  main_meta [MAIN_POOL];
logic [63:0] l0_pool   [L0_POOL];
logic [9:0]  hot_set   [HOT_SETS];

string test_name;
string mode;
string first_error;
int    errors;
int    cycles;
int    seed;
int    cycle;
int    hold_cycles;

// State of the design as the model expects it in the current cycle
bit          p1_valid;
logic [63:0] p1_pc;
int          p1_index;
int          p1_way;
bit          in_reset;

// Directed script of lookups and updates in order, and of L0 writes
typedef struct {
    bit          lookup;
    logic [63:0] pc;
    update_t     upd;
} action_t;

action_t     script[$];
logic [63:0] script_l0[$];
bit          upd_taken;

int cover_l0_hit;
int cover_l0_random;
int cover_main_hit;
int cover_meta_way;
int cover_recent;
int cover_invalid_way;
int cover_plru;
int cover_clear;
int cover_steal;
int cover_code[3];

function automatic int urand(input int range);
    return int'($urandom % range);
endfunction

function automatic bit chance(input int per_mille);
    return urand(1000) < per_mille;
endfunction

function automatic logic [63:0] urand64();
    return {$urandom, $urandom};
endfunction

task automatic report_error(input string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
endtask

// Block PC in a given main BTB set, with random upper bits
function automatic logic [63:0] pc_in_set(input logic [9:0] set);
    logic [63:0] pc;
    pc = urand64();
    pc[63:43] = urand(4) == 0 ? 21'h1fffff : 21'h0;
    pc[10:1] = set ^ pc[20:11];
    pc[0] = 1'b0;
    return pc;
endfunction

function automatic logic [63:0] target_near(input logic [63:0] pc);
    logic [63:0] target;
    case (urand(5))
        0: target = pc + 64'(urand(4096));
        1: target = pc - 64'(urand(4096));
        2: target = pc + 64'h20_0000 + 64'(urand(65536));
        3: target = pc - 64'h20_0000 - 64'(urand(65536));
        default: target = urand64();
    endcase
    target[0] = 1'b0;
    return target;
endfunction

function automatic logic [LV_SI_W-1:0] random_slot(input bit valid);
    logic [LV_SI_W-1:0] slot;
    slot = LV_SI_W'($urandom);
    slot[LV_SI_VALID] = valid;
    return slot;
endfunction

function automatic update_t random_update();
    update_t upd;
    int      index;
    bit      valid0;
    bit      valid1;
    index = urand(MAIN_POOL);
    upd.pc = main_pool[index];
    case (urand(10))
        0, 1, 2: upd.meta = 8'h00;
        3: upd.meta = {5'b0, 2'(urand(WAYS)), 1'b1};
        default: upd.meta = main_meta[index];
    endcase
    valid0 = chance(700);
    valid1 = chance(500);
    if (chance(80)) begin
        valid0 = 1'b0;
        valid1 = 1'b0;
    end else if (!valid0 && !valid1) begin
        valid0 = 1'b1;
    end
    upd.slot = {random_slot(valid1), random_slot(valid0)};
    upd.target = {target_near(upd.pc), target_near(upd.pc)};
    return upd;
endfunction

// =============================================================================
// Model steps
// =============================================================================

task automatic write_l0(input logic [63:0] pc, input logic [SLOTS_W-1:0] slots,
                        input logic [1:0] takens, input logic [63:0] target);
    int e;
    e = l0_find(pc);
    if (e < 0) begin
        for (int k = L0_N - 1; k >= 0; k--) begin
            if (!l0_valid[k]) e = k;
        end
    end
    if (e < 0) begin
        e = lfsr[3:0];
        lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
        cover_l0_random++;
    end
    l0_valid[e] = 1'b1;
    l0_pc[e] = pc[63:1];
    l0_slots[e] = slots;
    l0_takens[e] = takens;
    l0_tgt[e] = target;
endtask

// Writes one queued update with the state of the cycle. Returns the touched
// way, or -1 when the write sets no valid bit.
function automatic int write_main(input update_t upd);
    logic [9:0]  set;
    logic [15:0] tag;
    int          way;
    bit          alloc;
    set = set_of(upd.pc);
    tag = tag_of(upd.pc);
    way = -1;
    alloc = 1'b0;

    // Way order of the datasheet
    if (upd.meta[0]) begin
        way = upd.meta[2:1];
        cover_meta_way++;
    end
    if (way < 0) begin
        for (int r = RECENT_N - 1; r >= 0; r--) begin
            if (recent_valid[r] && recent_set[r] == set && recent_tag[r] == tag) way = recent_way[r];
        end
        if (way >= 0) cover_recent++;
    end
    if (!upd.slot[LV_SI_VALID] && !upd.slot[LV_SI_W+LV_SI_VALID]) begin
        if (way >= 0) begin
            m_valid[set][way] = 1'b0;
            cover_clear++;
        end
        return -1;
    end
    if (way < 0) begin
        alloc = 1'b1;
        for (int w = WAYS - 1; w >= 0; w--) begin
            if (!m_valid[set][w]) way = w;
        end
        if (way >= 0) cover_invalid_way++;
    end
    if (way < 0) begin
        way = victim(plru[set]);
        cover_plru++;
    end

    // Entry and allocation list
    m_valid[set][way] = 1'b1;
    m_tag[set][way] = tag;
    m_slots[set][way] = upd.slot;
    for (int s = 0; s < 2; s++) begin
        m_low[set][way][s] = upd.target[s*64+1+:20];
        m_code[set][way][s] = code_of(upd.pc, upd.target[s*64+:64]);
        cover_code[m_code[set][way][s]]++;
    end
    if (alloc) begin
        recent_valid[recent_next] = 1'b1;
        recent_set[recent_next] = set;
        recent_tag[recent_next] = tag;
        recent_way[recent_next] = way[1:0];
        recent_next = (recent_next + 1) % RECENT_N;
    end
    return way;
endfunction

task automatic model_reset();
    for (int e = 0; e < L0_N; e++) l0_valid[e] = 1'b0;
    lfsr = 16'hACE1;
    for (int s = 0; s < SETS; s++) begin
        plru[s] = 3'b000;
        for (int w = 0; w < WAYS; w++) m_valid[s][w] = 1'b0;
    end
    for (int r = 0; r < RECENT_N; r++) recent_valid[r] = 1'b0;
    recent_next = 0;
    queue.delete();
    p1_valid = 1'b0;
endtask

// =============================================================================
// Checks of one cycle
// =============================================================================

task automatic check_l0();
    int e;
    e = l0_find(bp_pc);
    if (e >= 0) begin
        cover_l0_hit++;
        if (l0_hit !== 1'b1 || l0_slot !== l0_slots[e] || l0_taken !== l0_takens[e] ||
            l0_target !== l0_tgt[e])
            report_error($sformatf("L0 pc %h: hit %b slot %h taken %b target %h, expected entry %0d (%h %b %h)",
                                   bp_pc, l0_hit, l0_slot, l0_taken, l0_target, e, l0_slots[e],
                                   l0_takens[e], l0_tgt[e]));
    end else if (l0_hit !== 1'b0 || l0_slot !== '0 || l0_taken !== 2'b00 || l0_target !== 64'h0) begin
        report_error($sformatf("L0 pc %h: hit %b slot %h taken %b target %h, expected a miss", bp_pc,
                               l0_hit, l0_slot, l0_taken, l0_target));
    end
endtask

task automatic check_main();
    logic [9:0] set;
    logic [63:0] want;
    if (!p1_valid) begin
        if (btb_hit !== 1'b0) report_error("main BTB hit without a p0 lookup in the cycle before");
        return;
    end
    set = set_of(p1_pc);
    if (p1_way < 0) begin
        if (btb_hit !== 1'b0 || btb_slot !== '0 || btb_meta[0] !== 1'b0 || btb_meta[7:3] !== 5'b0)
            report_error($sformatf("main BTB pc %h: hit %b slot %h meta %h, expected a miss", p1_pc,
                                   btb_hit, btb_slot, btb_meta));
        if (p1_index >= 0) main_meta[p1_index] = 8'h00;
        return;
    end
    cover_main_hit++;
    if (btb_hit !== 1'b1 || btb_slot !== m_slots[set][p1_way] || btb_meta !== {5'b0, 2'(p1_way), 1'b1})
        report_error($sformatf("main BTB pc %h: hit %b slot %h meta %h, expected way %0d slot %h", p1_pc,
                               btb_hit, btb_slot, btb_meta, p1_way, m_slots[set][p1_way]));
    for (int s = 0; s < 2; s++) begin
        want = rebuild(p1_pc, m_code[set][p1_way][s], m_low[set][p1_way][s]);
        if (m_slots[set][p1_way][s*LV_SI_W+LV_SI_VALID] && btb_target[s*64+:64] !== want)
            report_error($sformatf("main BTB pc %h slot %0d: target %h, expected %h", p1_pc, s,
                                   btb_target[s*64+:64], want));
    end
    if (p1_index >= 0) main_meta[p1_index] = {5'b0, 2'(p1_way), 1'b1};
endtask

task automatic check_queue();
    bit want_ready;
    want_ready = !in_reset && queue.size() < QUEUE_N;
    if (upd_ready !== want_ready)
        report_error($sformatf("upd_ready %b with %0d queued, expected %b", upd_ready, queue.size(), want_ready));
    if (steal !== (queue.size() == QUEUE_N))
        report_error($sformatf("steal %b with %0d queued", steal, queue.size()));
    if (steal === 1'b1) cover_steal++;
endtask

// =============================================================================
// Edge of the cycle
// =============================================================================

task automatic advance();
    int          hit;
    int          touch;
    logic [9:0]  write_set;
    bit          write_now;
    update_t     head;

    // Table write of the oldest update, way chosen before this cycle's touches
    write_now = !bp_valid && queue.size() > 0;
    touch = -1;
    if (write_now) begin
        head = queue.pop_front();
        write_set = set_of(head.pc);
        touch = write_main(head);
    end

    // Replacement state, the write's touch last
    if (p1_valid && p1_way >= 0) plru[set_of(p1_pc)] = touched(plru[set_of(p1_pc)], p1_way);
    if (touch >= 0) plru[write_set] = touched(plru[write_set], touch);

    upd_taken = upd_valid && upd_ready;
    if (upd_taken) queue.push_back('{upd_pc, upd_slot, upd_target, upd_meta});
    if (l0_wr_valid) write_l0(l0_wr_pc, l0_wr_slot, l0_wr_taken, l0_wr_target);

    // Lookup seen in p1 of the next cycle
    p1_valid = bp_valid;
    p1_pc = bp_pc;
    p1_way = bp_valid ? hit_way(bp_pc) : -1;
    p1_index = -1;
    for (int i = 0; i < MAIN_POOL; i++) begin
        if (bp_valid && main_pool[i] == bp_pc) p1_index = i;
    end
endtask

// =============================================================================
// Inputs of one cycle
// =============================================================================

// A lookup never meets a queued or offered update of its own set, because the
// datasheet leaves open which replacement state a same-cycle victim reads
function automatic bit set_busy(input logic [9:0] set);
    if (upd_valid && set_of(upd_pc) == set) return 1'b1;
    foreach (queue[i]) begin
        if (set_of(queue[i].pc) == set) return 1'b1;
    end
    return 1'b0;
endfunction

task automatic drive_random();
    update_t upd;

    // Update, held until accepted
    if (!upd_valid && chance(mode == "burst" ? 600 : 250)) begin
        upd = random_update();
        upd_valid = 1'b1;
        upd_pc = upd.pc;
        upd_slot = upd.slot;
        upd_target = upd.target;
        upd_meta = upd.meta;
    end

    // Lookup from either pool, so that the L0 is looked up too
    bp_pc = chance(500) ? main_pool[urand(MAIN_POOL)] : l0_pool[urand(L0_POOL)];
    bp_valid = chance(mode == "burst" ? 500 : 700);
    if (queue.size() == QUEUE_N || set_busy(set_of(bp_pc))) bp_valid = 1'b0;

    l0_wr_valid = chance(150);
    l0_wr_pc = chance(800) ? l0_pool[urand(L0_POOL)] : main_pool[urand(MAIN_POOL)];
    l0_wr_slot = {random_slot(chance(500)), random_slot(chance(800))};
    l0_wr_taken = 2'($urandom);
    l0_wr_target = target_near(l0_wr_pc);
endtask

task automatic drive_script();
    action_t next;

    // Idle cycles look up the L0 blocks, because the L0 ignores bp_valid
    bp_valid = 1'b0;
    bp_pc = l0_pool[cycle % L0_POOL];
    if (script.size() > 0 && !upd_valid) begin
        next = script[0];
        if (!next.lookup) begin
            void'(script.pop_front());
            upd_valid = 1'b1;
            upd_pc = next.upd.pc;
            upd_slot = next.upd.slot;
            upd_target = next.upd.target;
            upd_meta = next.upd.meta;
        end else if (queue.size() == 0) begin
            void'(script.pop_front());
            bp_pc = next.pc;
            bp_valid = 1'b1;
        end
    end
    l0_wr_valid = 1'b0;
    if (script_l0.size() > 0) begin
        l0_wr_valid = 1'b1;
        l0_wr_pc = script_l0.pop_front();
        l0_wr_slot = {random_slot(1'b1), random_slot(1'b1)};
        l0_wr_taken = 2'($urandom);
        l0_wr_target = target_near(l0_wr_pc);
    end
endtask

// Fills one hot set past its four ways twice, looking blocks up between the
// allocations, and writes 20 blocks into the L0, then 16 of them again
task automatic build_script();
    action_t     next;
    logic [63:0] block [8];
    for (int b = 0; b < 8; b++) block[b] = pc_in_set(hot_set[0]);
    for (int round = 0; round < 2; round++) begin
        for (int b = 0; b < 8; b++) begin
            next.lookup = 1'b0;
            next.upd.pc = block[b];
            next.upd.meta = 8'h00;
            next.upd.slot = {random_slot(1'b0), random_slot(1'b1)};
            next.upd.target = {target_near(block[b]), target_near(block[b])};
            script.push_back(next);
            next.lookup = 1'b1;
            for (int k = 0; k <= b; k++) begin
                next.pc = block[(b + round + k) % 8];
                script.push_back(next);
            end
        end
    end
    for (int e = 0; e < 20; e++) script_l0.push_back(l0_pool[e]);
    for (int e = 0; e < 16; e++) script_l0.push_back(l0_pool[e]);
endtask

task automatic drive();
    if (upd_taken) upd_valid = 1'b0;
    if (mode == "dir") drive_script();
    else drive_random();
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_btb_rand1";
    if (!$value$plusargs("mode=%s", mode)) mode = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    errors = 0;
    hold_cycles = 0;
    upd_taken = 1'b0;
    cover_l0_hit = 0;
    cover_l0_random = 0;
    cover_main_hit = 0;
    cover_meta_way = 0;
    cover_recent = 0;
    cover_invalid_way = 0;
    cover_plru = 0;
    cover_clear = 0;
    cover_steal = 0;
    for (int c = 0; c < 3; c++) cover_code[c] = 0;

    // Pools: most main BTB blocks share a few sets, L0 blocks outnumber its entries
    for (int h = 0; h < HOT_SETS; h++) hot_set[h] = 10'($urandom);
    for (int i = 0; i < MAIN_POOL; i++) begin
        main_pool[i] = pc_in_set(i < 18 ? hot_set[i % HOT_SETS] : 10'($urandom));
        main_meta[i] = 8'h00;
    end
    for (int i = 0; i < L0_POOL; i++) begin
        l0_pool[i] = urand64();
        l0_pool[i][0] = 1'b0;
    end
    if (mode == "dir") build_script();

    model_reset();
    in_reset = 1'b1;
    rst_n = 1'b0;
    bp_valid = 1'b0;
    bp_pc = '0;
    l0_wr_valid = 1'b0;
    l0_wr_pc = '0;
    l0_wr_slot = '0;
    l0_wr_taken = '0;
    l0_wr_target = '0;
    upd_valid = 1'b0;
    upd_pc = '0;
    upd_slot = '0;
    upd_target = '0;
    upd_meta = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Two quiet cycles after reset, in which the update port is not ready
    repeat (2) begin
        @(posedge clk);
        #1.5;
        check_l0();
        cycle++;
    end
    in_reset = 1'b0;

    // Inputs change just after the edge, outputs are sampled just before it
    for (cycle = 2; cycle < cycles; cycle++) begin
        @(posedge clk);
        #0.5;
        drive();
        #1.0;
        check_l0();
        check_main();
        check_queue();
        advance();

        // Cycle watchdog of the update handshake
        hold_cycles = (upd_valid && !upd_ready) ? hold_cycles + 1 : 0;
        if (hold_cycles > HOLD_MAX) begin
            $display("FAIL %s: update not accepted for %0d cycles", test_name, HOLD_MAX);
            $finish;
        end
        if (mode == "dir" && script.size() == 0 && script_l0.size() == 0 &&
            !upd_valid && queue.size() == 0 && !p1_valid)
            break;
    end

    $display("COVER l0_hit=%0d l0_random=%0d main_hit=%0d meta_way=%0d recent=%0d invalid_way=%0d plru=%0d clear=%0d steal=%0d code=%0d/%0d/%0d",
             cover_l0_hit, cover_l0_random, cover_main_hit, cover_meta_way, cover_recent,
             cover_invalid_way, cover_plru, cover_clear, cover_steal, cover_code[0], cover_code[1],
             cover_code[2]);
    if (cover_l0_hit < 10 || cover_l0_random < 4 || cover_main_hit < 20 || cover_plru < 8 ||
        cover_invalid_way < 4 || cover_code[1] == 0 || cover_code[2] == 0 ||
        (mode != "dir" && (cover_meta_way < 20 || cover_recent == 0 || cover_clear == 0 || cover_steal == 0))) begin
        $display("FAIL %s: cover point not reached", test_name);
    end else if (errors == 0) begin
        $display("PASS %s", test_name);
    end else begin
        $display("FAIL %s: %0d errors, first %s", test_name, errors, first_error);
    end
    $finish;
end

endmodule
