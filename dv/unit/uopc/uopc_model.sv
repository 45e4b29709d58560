// =============================================================================
// uopc_model.sv : lv_uopc reference model and block generator
// =============================================================================

`timescale 1ns / 1ps

package uopc_ref_pkg;

`include "lv_params.vh"
`include "lv_uop.vh"
`include "lv_uopc.vh"

// =============================================================================
// Types
// =============================================================================

// Operand groups keep the record layout: valid in bit 0, class in bit 1, register above
typedef struct packed {
    logic [63:0] pc;
    logic [3:0]  off;
    logic        rvc;
    logic [31:0] insn;
    logic [3:0]  fu;
    logic [5:0]  op;
    logic [31:0] imm;
    logic        use_imm;
    logic [6:0]  src1;
    logic [6:0]  src2;
    logic [6:0]  src3;
    logic [6:0]  dst;
    logic [2:0]  cfi;
    logic        ckpt;
    logic [5:0]  idx;
    logic        blk_end;
    logic        seg_end;
    logic        pred_taken;
    logic [63:0] pred_target;
    logic [1:0]  br_slot;
    logic        rgn_valid;
    logic [4:0]  rgn_entry;
    logic        rgn_guard;
    logic        rgn_jumper;
    logic        tail;
    logic [1:0]  flt;
    logic        jumper_free;
} uop_t;

typedef struct packed {
    logic        valid;
    logic [53:0] va_hi;
    logic [3:0]  va_lo;
    logic [15:0] asid;
    logic [1:0]  priv;
    logic        tail;
    logic        part;
    logic        two;
    logic [4:0]  lend;
    logic        strad;
} tag_t;

typedef struct {
    uop_t rec [8];
    int   n;
} line_t;

// Block information of one FTQ entry as the FTQ and lv_pred give it
typedef struct packed {
    logic [4:0]  bend;
    logic        taken;
    logic        tslot;
    logic [63:0] target;
    logic [17:0] slot;
    logic        rgn_valid;
    logic [4:0]  rgn_entry;
    logic        rgn_guard;
    logic [3:0]  rgn_goff;
    logic        rgn_jumper;
    logic [3:0]  rgn_joff;
} binfo_t;

typedef struct packed {
    logic [5:0]  idx;
    logic [4:0]  fend;
    logic        taken;
    logic [63:0] target;
    logic        rgn_valid;
    logic [4:0]  rgn_entry;
    logic        rgn_guard;
    logic [3:0]  rgn_goff;
    logic        rgn_jumper;
    logic [3:0]  rgn_joff;
} fix_t;

// Inputs of one cycle, sampled before the clock edge
typedef struct {
    bit          rst;
    bit          en;
    bit          bred_valid;
    logic [2:0]  bred_kind;
    logic [1:0]  bred_priv;
    logic [63:0] bred_satp;
    bit          flush_all;
    logic [47:0] flush_mask;
    bit          fetch_valid;
    logic [63:0] fetch_pc;
    logic [5:0]  fetch_idx;
    bit          uc_ok;
    bit          drop;
    logic [4:0]  base;
    bit          join_;
    bit          ic_ready;
    binfo_t      ubi;
    bit          ufix_valid;
    fix_t        ufix;
    bit          uq_ready;
    int          uo_pop;
    logic [5:0]  de_valid;
    bit          de_ready;
    bit          de_src;
    uop_t        de [6];
} cyc_in_t;

typedef struct {
    int          idx;
    logic [63:0] pc;
    bit          tail;
    bit          two;
    int          way0;
    int          way1;
    int          set;
    logic [4:0]  lend;
    bit          strad;
    longint      t_hit;
    binfo_t      bi;
    line_t       l0;
    line_t       l1;
} hitblk_t;

typedef struct {
    logic [63:0] start;
    int          set;
    tag_t        key;
    bit          two;
    logic [4:0]  lend;
    bit          strad;
    line_t       l0;
    line_t       l1;
} build_t;

typedef struct {
    int  idx;
    bit  path;
} ord_t;

// =============================================================================
// Hashing and block generation
// =============================================================================

function automatic longint unsigned mix64(input longint unsigned value);
    longint unsigned x;
    x = value + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
endfunction

function automatic int page_limit(input logic [63:0] start);
    int left;
    left = (4096 - int'(start[11:0])) / 2;
    return (left < 16) ? left : 16;
endfunction

function automatic logic [4:0] set_of(input logic [63:0] va);
    return va[9:5] ^ {1'b0, va[4:1]} ^ va[14:10];
endfunction

function automatic bit is_jal(input logic [2:0] cfi);
    return cfi == LV_CFI_JAL || cfi == LV_CFI_CALL;
endfunction

function automatic bit is_jalr(input logic [2:0] cfi);
    return cfi == LV_CFI_JALR || cfi == LV_CFI_ICALL || cfi == LV_CFI_RET || cfi == LV_CFI_SWAP;
endfunction

function automatic logic [63:0] enc_target(input uop_t u);
    return u.pc + {{32{u.imm[31]}}, u.imm};
endfunction

// Instructions of the block at start, in a context (code generation, ASID, privilege).
// The straddler at the page or block limit is kept whole.
function automatic int gen_block(input logic [63:0] start, input bit tail, input longint unsigned ctx,
                                 input int cfi_pm, output uop_t list [16]);
    int h, n, lim;
    longint unsigned r;
    uop_t u;
    lim = page_limit(start);
    h = tail ? 1 : 0;
    n = 0;
    while (h < lim) begin
        r = mix64(start ^ (longint'(h) << 56) ^ mix64(ctx) ^ (longint'(tail) << 55));
        u = '0;
        u.off     = 4'(h);
        u.pc      = start + 64'(2 * h);
        u.rvc     = r[0] & r[1] ? 1'b0 : r[2];
        u.insn    = r[63:32];
        u.tail    = tail;
        if (int'(r[13:4] % 1000) < cfi_pm) begin
            case (r[17:14] % 10)
                0, 1, 2, 3: u.cfi = LV_CFI_BR;
                4, 5:       u.cfi = LV_CFI_JAL;
                6:          u.cfi = LV_CFI_CALL;
                7:          u.cfi = LV_CFI_JALR;
                8:          u.cfi = LV_CFI_RET;
                default:    u.cfi = LV_CFI_ICALL;
            endcase
        end
        if (u.cfi != LV_CFI_NONE) begin
            u.fu = LV_FU_BRU;
            u.op = u.cfi == LV_CFI_BR ? 6'(r[20:18]) : (is_jal(u.cfi) ? LV_OP_JAL : LV_OP_JALR);
        end else begin
            u.fu = 4'(1 + r[21:18] % 12);
            u.op = 6'(r[27:22]);
        end
        if (u.cfi == LV_CFI_BR || is_jal(u.cfi))
            u.imm = {{19{r[28]}}, r[40:29], 1'b0};
        else
            u.imm = r[59:28];
        u.use_imm = r[41];
        u.src1    = 7'(r[48:42]);
        u.src2    = 7'(r[55:49]);
        u.src3    = {5'(r[60:56]), 1'b0, r[61] & r[62]};
        u.dst     = 7'(mix64(r) & 64'h7F);
        u.ckpt    = u.cfi == LV_CFI_BR || is_jalr(u.cfi);
        u.br_slot = LV_SLOT_NONE;
        list[n] = u;
        n++;
        h += u.rvc ? 1 : 2;
    end
    return n;
endfunction

// =============================================================================
// Reference model
// =============================================================================

class uopc_model;

    // Cycles a new head entry spends in IDLE before SELECT
    int      sel_delay = 0;

    tag_t    tags [32][8];
    logic [6:0] plru [32];
    line_t   data [32][8];
    logic [15:0] asid_r;
    logic [1:0]  priv_r;

    hitblk_t pipe [$];
    uop_t    q [$];
    fix_t    fixes [$];
    ord_t    ord [$];
    logic [47:0] mask_q;

    // Collector
    bit      col_open;
    int      col_idx;
    bit      col_fetch;
    bit      col_fault;
    bit      col_first;
    logic [3:0] col_last_off;
    uop_t    col_uops [$];
    build_t  col_offers [$];

    // Build queue and writer
    build_t  bq [$];
    int      wr_state;
    int      wr_way0;
    int      wr_way1;

    longint  cyc;
    bit      inval_busy;

    // Expectations of the current cycle
    bit          x_lookup;
    bit          x_hit;
    bit          x_ready;
    bit          x_ready_known;
    bit          x_ic_valid;
    bit          x_ic_valid_known;
    logic [4:0]  x_end;
    bit          x_strad;
    bit          x_u1_first;
    int          x_u1_idx;
    bit          x_u2_out;
    bit          x_u2_known;
    int          x_u2_idx;
    bit          x_upd;
    logic [3:0]  x_upd_off;
    bit          x_upd_rvc;
    logic [2:0]  x_upd_cfi;
    logic [63:0] x_upd_target;
    uop_t        x_u2_uops [$];
    bit          x_group_known;
    int          x_nvalid;
    uop_t        x_group [6];
    bit          x_fix;
    bit          x_fix_known;
    fix_t        x_fix_val;
    bit          x_src_known;
    bit          x_src;
    int          x_run;
    int          x_run_alt;
    bit          x_write;
    int          x_write_set;
    int          x_write_way;
    bit          x_u1_reads;
    int          ev_hit, ev_miss, ev_blk_cache, ev_blk_fetch, ev_build, ev_drop, ev_inval;

    // Cover counts
    int cv_hit, cv_miss, cv_hit2, cv_hit_tail, cv_rest_hit, cv_wr_miss, cv_skip, cv_replace, cv_new;
    int cv_build, cv_drop, cv_inval_inflight, cv_room_wait, cv_fix_applied, cv_fix_dropped, cv_upd;
    int cv_q_max, cv_mask_drop, cv_plru_victim, cv_hit_between;

    function new();
        reset();
    endfunction

    function void reset();
        for (int s = 0; s < 32; s++) begin
            plru[s] = '0;
            for (int w = 0; w < 8; w++) tags[s][w] = '0;
        end
        asid_r = '0;
        priv_r = '0;
        pipe.delete();
        q.delete();
        fixes.delete();
        ord.delete();
        mask_q = '0;
        col_open = 0;
        col_uops.delete();
        bq.delete();
        wr_state = LV_UC_WR_IDLE;
    endfunction

    // =========================================================================
    // Tags and replacement
    // =========================================================================

    function tag_t key_of(input logic [63:0] va, input bit tail, input bit part);
        tag_t k;
        k = '0;
        k.valid = 1;
        k.va_hi = va[63:10];
        k.va_lo = va[4:1];
        k.asid  = asid_r;
        k.priv  = priv_r;
        k.tail  = tail;
        k.part  = part;
        return k;
    endfunction

    function bit key_eq(input tag_t a, input tag_t b);
        return a.valid && b.valid && a.va_hi == b.va_hi && a.va_lo == b.va_lo && a.asid == b.asid &&
               a.priv == b.priv && a.tail == b.tail && a.part == b.part;
    endfunction

    function int find_way(input int set, input tag_t key);
        for (int w = 0; w < 8; w++)
            if (key_eq(tags[set][w], key)) return w;
        return -1;
    endfunction

    function logic [6:0] plru_touch(input logic [6:0] p, input int way);
        logic [2:0] w;
        w = 3'(way);
        p[0] = ~w[2];
        p[1 + w[2]] = ~w[1];
        p[3 + {w[2], w[1]}] = ~w[0];
        return p;
    endfunction

    function int plru_victim(input logic [6:0] p);
        int hi, mid, lo;
        hi  = p[0];
        mid = p[1 + hi];
        lo  = p[3 + 2 * hi + mid];
        return 4 * hi + 2 * mid + lo;
    endfunction

    function int pick_way(input int set, input int avoid);
        logic [6:0] p;
        for (int w = 0; w < 8; w++)
            if (!tags[set][w].valid && w != avoid) return w;
        p = plru[set];
        cv_plru_victim++;
        if (plru_victim(p) == avoid) return avoid ^ 1;
        return plru_victim(p);
    endfunction

    // =========================================================================
    // Predecode check of a cache-path block
    // =========================================================================

    function bit slot_ok(input logic [8:0] s, input uop_t u);
        return s[LV_SI_OFF_HI:LV_SI_OFF_LO] == u.off && s[LV_SI_CFI_HI:LV_SI_CFI_LO] == u.cfi &&
               s[LV_SI_RVC] == u.rvc;
    endfunction

    function void u2_result(input hitblk_t b);
        uop_t recs [$];
        uop_t u;
        int keep, lim, cov_end, rep;
        logic [8:0] s [2];
        bit checked [2];
        bit matched [2];
        int match_at [2];
        bit ending_ok;
        bit subst;
        bit prob;
        int strad_slot;
        logic [2:0] rcfi;
        logic [63:0] rtgt;

        x_u2_uops.delete();
        for (int i = 0; i < b.l0.n; i++) recs.push_back(b.l0.rec[i]);
        if (b.two) for (int i = 0; i < b.l1.n; i++) recs.push_back(b.l1.rec[i]);
        for (int i = 0; i < recs.size(); i++) recs[i].pc = b.pc + 64'(2 * recs[i].off);

        cov_end = int'(b.lend) + int'(b.strad);
        keep  = (int'(b.bi.bend) < cov_end) ? int'(b.bi.bend) : cov_end;
        lim   = page_limit(b.pc);
        while (recs.size() > 0 && int'(recs[recs.size() - 1].off) >= keep) void'(recs.pop_back());

        s[0] = b.bi.slot[8:0];
        s[1] = b.bi.slot[17:9];
        for (int j = 0; j < 2; j++) begin
            checked[j]  = s[j][LV_SI_VALID] && int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) < b.bi.bend &&
                          int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) < lim &&
                          int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) < int'(b.lend) &&
                          !(b.strad && int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) == int'(b.lend) - 1);
            matched[j]  = 0;
            match_at[j] = -1;
            for (int i = 0; i < recs.size(); i++)
                if (checked[j] && slot_ok(s[j], recs[i])) begin
                    matched[j]  = 1;
                    match_at[j] = i;
                end
        end

        // The ending slot of a block with a flagged jumper carries the substituted target
        subst = b.bi.rgn_valid && b.bi.rgn_jumper;

        rep = -1;
        for (int i = 0; i < recs.size() && rep < 0; i++) begin
            u = recs[i];
            ending_ok = b.bi.taken && matched[b.bi.tslot] && match_at[b.bi.tslot] == i;
            prob = 0;
            if (is_jal(u.cfi) && !ending_ok) prob = 1;
            if (ending_ok && !subst && (u.cfi == LV_CFI_BR || is_jal(u.cfi)) && b.bi.target != enc_target(u))
                prob = 1;
            for (int j = 0; j < 2; j++)
                if (checked[j] && !matched[j] && int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) >= int'(u.off) &&
                    int'(s[j][LV_SI_OFF_HI:LV_SI_OFF_LO]) < int'(u.off) + (u.rvc ? 1 : 2))
                    prob = 1;
            if (!u.rvc && int'(u.off) + 2 > int'(b.bi.bend)) prob = 1;
            // A straddler is not wholly in the block, so the check leaves it alone
            if (int'(u.off) + (u.rvc ? 1 : 2) > lim) prob = 0;
            if (prob) rep = i;
        end

        x_upd = rep >= 0;
        if (x_upd) begin
            u = recs[rep];
            if (is_jal(u.cfi)) begin
                rcfi = u.cfi;
                rtgt = enc_target(u);
            end else if (b.bi.taken && match_at[b.bi.tslot] == rep && u.cfi == LV_CFI_BR) begin
                rcfi = LV_CFI_BR;
                rtgt = enc_target(u);
            end else if (b.bi.taken && match_at[b.bi.tslot] == rep && is_jalr(u.cfi)) begin
                rcfi = u.cfi;
                rtgt = b.bi.target;
            end else begin
                rcfi = LV_CFI_NONE;
                rtgt = u.pc + (u.rvc ? 64'd2 : 64'd4);
            end
            x_upd_off    = u.off;
            x_upd_rvc    = u.rvc;
            x_upd_cfi    = rcfi;
            x_upd_target = rtgt;
            while (recs.size() > rep + 1) void'(recs.pop_back());
        end

        for (int i = 0; i < recs.size(); i++) begin
            u = recs[i];
            u.idx         = 6'(b.idx);
            u.tail        = b.tail;
            u.flt         = LV_FLT_NONE;
            u.br_slot     = LV_SLOT_NONE;
            for (int j = 1; j >= 0; j--)
                if (match_at[j] == i) u.br_slot = 2'(j);
            u.pred_taken  = 0;
            u.pred_target = '0;
            u.blk_end     = 0;
            u.seg_end     = 0;
            if (x_upd && i == rep) begin
                u.pred_taken  = rcfi != LV_CFI_NONE;
                u.pred_target = u.pred_taken ? rtgt : '0;
            end else if (!x_upd && b.bi.taken && match_at[b.bi.tslot] == i) begin
                u.pred_taken  = 1;
                u.pred_target = b.bi.target;
            end
            // The held straddler is outside the check but takes its matching slot
            if (b.strad && int'(u.off) == int'(b.lend) - 1 && !u.rvc) begin
                strad_slot = -1;
                for (int j = 1; j >= 0; j--)
                    if (s[j][LV_SI_VALID] && slot_ok(s[j], u)) strad_slot = j;
                if (strad_slot >= 0) u.br_slot = 2'(strad_slot);
                if (b.bi.taken && s[b.bi.tslot][LV_SI_VALID] && slot_ok(s[b.bi.tslot], u)) begin
                    u.pred_taken  = 1;
                    u.pred_target = b.bi.target;
                end
            end
            u.rgn_valid  = b.bi.rgn_valid;
            u.rgn_entry  = b.bi.rgn_entry;
            u.rgn_guard  = b.bi.rgn_guard && b.bi.rgn_goff == u.off;
            u.rgn_jumper = b.bi.rgn_jumper && b.bi.rgn_joff == u.off && !(x_upd && i == rep);
            // A guard that is not a branch, or that is reported, loses its region
            if (u.rgn_guard && ((x_upd && i == rep) || u.cfi != LV_CFI_BR)) begin
                u.rgn_guard = 0;
                u.rgn_valid = 0;
            end
            u.jumper_free = 0;
            if (i == recs.size() - 1) begin
                u.seg_end = 1;
                u.blk_end = x_upd || int'(b.bi.bend) <= cov_end;
            end
            x_u2_uops.push_back(u);
        end
    endfunction

    // =========================================================================
    // Combinational expectations of one cycle
    // =========================================================================

    function bit in_pipe(input int idx);
        foreach (pipe[i]) if (pipe[i].idx == idx) return 1;
        return 0;
    endfunction

    function void comb(input cyc_in_t in);
        int set, w0, w1, lines_lo, lines_hi, avail, caches, ends, ck, u1_last;
        tag_t k0, k1;
        bit room_hi, room_lo, fifo_room, u1_room, block2;
        uop_t src [$];
        ord_t view [$];

        ev_hit = 0; ev_miss = 0; ev_blk_cache = 0; ev_blk_fetch = 0; ev_build = 0; ev_drop = 0;
        ev_inval = 0;

        // Build write of this cycle
        x_u1_reads = 0;
        foreach (pipe[i]) begin
            if (cyc - pipe[i].t_hit == 1) x_u1_reads = 1;
            if (pipe[i].two && cyc - pipe[i].t_hit == 2) x_u1_reads = 1;
        end
        x_write = 0;
        if (bq.size() > 0 && in.en && !x_u1_reads && (wr_state == LV_UC_WR_PART0 || wr_state == LV_UC_WR_PART1)) begin
            x_write     = 1;
            x_write_set = bq[0].set;
            x_write_way = (wr_state == LV_UC_WR_PART0) ? wr_way0 : wr_way1;
        end

        // f0 lookup
        x_lookup = in.fetch_valid && in.uc_ok && in.base == 0 && !in.join_ && in.en;
        x_hit = 0;
        w0 = -1;
        w1 = -1;
        if (x_lookup) begin
            set = set_of(in.fetch_pc);
            k0 = key_of(in.fetch_pc, in.drop, 0);
            k1 = key_of(in.fetch_pc, in.drop, 1);
            w0 = find_way(set, k0);
            if (w0 >= 0) begin
                x_hit = 1;
                if (tags[set][w0].two) begin
                    w1 = find_way(set, k1);
                    if (w1 < 0) x_hit = 0;
                end
                if (x_write && x_write_set == set && (x_write_way == w0 || x_write_way == w1)) begin
                    x_hit = 0;
                    cv_wr_miss++;
                end
            end
        end

        lines_lo = 0;
        lines_hi = 0;
        block2 = 0;
        u1_last = 1;
        foreach (pipe[i]) begin
            if (cyc - pipe[i].t_hit == 1) lines_lo++;
            if (pipe[i].two && cyc - pipe[i].t_hit == 2) lines_lo += 2;
            if (!pipe[i].two && cyc - pipe[i].t_hit == 2) lines_lo++;
            if (pipe[i].two && cyc - pipe[i].t_hit == 3) lines_lo += 2;
            if (pipe[i].two && cyc - pipe[i].t_hit == 1) block2 = 1;
        end
        lines_hi = lines_lo;
        room_hi   = q.size() + 8 * lines_lo + 16 <= 48;
        room_lo   = q.size() + 8 * lines_hi + 16 <= 48;
        fifo_room = ord.size() < 16;
        x_ready_known    = 1;
        x_ic_valid_known = 1;
        if (!in.fetch_valid) begin
            x_ready = 0;
            x_ic_valid = 0;
        end else if (x_hit) begin
            x_ic_valid = 0;
            x_ready = fifo_room && !block2 && room_lo && !in.flush_all;
            if (fifo_room && !block2 && !in.flush_all && room_hi && !room_lo) x_ready_known = 0;
            if (!x_ready && x_ready_known) cv_room_wait++;
        end else begin
            x_ic_valid = fifo_room;
            x_ready = fifo_room && in.ic_ready && !in.flush_all;
        end
        if (in.flush_all) x_ic_valid_known = 0;
        if (x_hit) begin
            x_end   = tags[set][w0].lend;
            x_strad = tags[set][w0].strad;
        end

        // u1 and u2
        x_u1_first = 0;
        x_u2_out   = 0;
        x_u2_known = 1;
        x_upd      = 0;
        x_u2_uops.delete();
        foreach (pipe[i]) begin
            if (cyc - pipe[i].t_hit == 1) begin
                x_u1_first = 1;
                x_u1_idx   = pipe[i].idx;
            end
            if (cyc - pipe[i].t_hit == (pipe[i].two ? 3 : 2)) begin
                if (mask_q[pipe[i].idx]) begin
                    x_u2_known = 0;
                end else begin
                    x_u2_out = 1;
                    x_u2_idx = pipe[i].idx;
                    u2_result(pipe[i]);
                end
            end
        end

        // Fix applied in this cycle
        x_fix = 0;
        foreach (fixes[i])
            if (!mask_q[fixes[i].idx]) begin
                if (!in_pipe(fixes[i].idx)) begin
                    x_fix     = 1;
                    x_fix_val = fixes[i];
                end
                break;
            end
        if (x_fix) apply_fix(x_fix_val);
        x_fix_known = !in.flush_all;

        // Order FIFO head, without the entries the registered mask drops
        foreach (ord[i]) if (!mask_q[ord[i].idx]) view.push_back(ord[i]);
        x_src_known = view.size() > 0 && mask_q == '0;
        x_src = view.size() > 0 ? view[0].path : LV_UC_PATH_FETCH;
        x_run = 0;
        while (x_run < ord.size() && ord[x_run].path == LV_UC_PATH_FETCH) x_run++;
        if (x_run == ord.size() || x_run > 7) x_run = 7;
        x_run_alt = x_run;
        if (ord.size() == 0) x_src_known = 1;

        // Decode group
        caches = 0;
        while (caches < view.size() && view[caches].path == LV_UC_PATH_CACHE) caches++;
        if (q.size() > 0) src = q;
        else if (x_u2_out) src = x_u2_uops;
        x_group_known = mask_q == '0 && x_u2_known;
        if (view.size() == 0 || view[0].path != LV_UC_PATH_CACHE) caches = 0;
        x_nvalid = 0;
        ends = 0;
        ck = 0;
        for (int k = 0; k < 6 && k < src.size(); k++) begin
            if (ends >= caches) break;
            if (src[k].idx != view[ends].idx) break;
            if (src[k].ckpt && ck > 0) break;
            x_group[k] = src[k];
            x_nvalid++;
            if (src[k].ckpt) ck++;
            if (src[k].seg_end) ends++;
        end
        if (in.flush_all) x_group_known = 0;
        if (!x_group_known) x_nvalid = 0;
    endfunction

    function void apply_fix(input fix_t f);
        int last;
        for (int i = q.size() - 1; i >= 0; i--)
            if (q[i].idx == f.idx && q[i].off >= f.fend) q.delete(i);
        last = -1;
        for (int i = 0; i < q.size(); i++)
            if (q[i].idx == f.idx) begin
                q[i].rgn_valid  = f.rgn_valid;
                q[i].rgn_entry  = f.rgn_entry;
                q[i].rgn_guard  = f.rgn_guard && f.rgn_goff == q[i].off;
                q[i].rgn_jumper = f.rgn_jumper && f.rgn_joff == q[i].off;
                q[i].jumper_free = 0;
                last = i;
            end
        if (last >= 0 && int'(q[last].off) + (q[last].rvc ? 1 : 2) >= int'(f.fend)) begin
            q[last].blk_end     = 1;
            q[last].seg_end     = 1;
            q[last].pred_taken  = f.taken;
            q[last].pred_target = f.taken ? f.target : '0;
        end
    endfunction

    // =========================================================================
    // Clock edge
    // =========================================================================

    function void clock_edge(input cyc_in_t in);
        build_t b;
        int set, w, taken, inv, n_start;
        bit hit_touch, wr;
        int hit_set;
        tag_t k;

        if (in.rst) begin
            reset();
            cyc++;
            return;
        end

        inv = in.bred_valid && (in.bred_kind == LV_BRK_FENCEI || in.bred_kind == LV_BRK_SFENCE ||
                                in.bred_kind == LV_BRK_SATP);
        inval_busy = inv && (bq.size() > 0 || col_open);
        if (inv) ev_inval = 1;
        if (inval_busy) cv_inval_inflight++;

        n_start = bq.size();
        wr = x_write && !inv;

        // The registered mask drops only what was there before this edge
        for (int i = ord.size() - 1; i >= 0; i--)
            if (mask_q[ord[i].idx]) begin
                ord.delete(i);
                cv_mask_drop++;
            end
        for (int i = pipe.size() - 1; i >= 0; i--)
            if (mask_q[pipe[i].idx] && cyc - pipe[i].t_hit < (pipe[i].two ? 3 : 2)) pipe.delete(i);

        // Accepted fetch
        hit_touch = 0;
        if (in.fetch_valid && x_ready && !in.flush_all) begin
            if (x_hit) begin
                hitblk_t h;
                ev_hit = 1;
                cv_hit++;
                set = set_of(in.fetch_pc);
                h.idx   = in.fetch_idx;
                h.pc    = in.fetch_pc;
                h.tail  = in.drop;
                h.set   = set;
                h.way0  = find_way(set, key_of(in.fetch_pc, in.drop, 0));
                h.two   = tags[set][h.way0].two;
                h.way1  = h.two ? find_way(set, key_of(in.fetch_pc, in.drop, 1)) : -1;
                h.lend  = tags[set][h.way0].lend;
                h.strad = tags[set][h.way0].strad;
                h.t_hit = cyc;
                if (h.two) cv_hit2++;
                if (h.tail) cv_hit_tail++;
                if (wr_state == LV_UC_WR_PART0 && h.two && bq.size() > 0 && bq[0].set == set &&
                    key_eq(bq[0].key, key_of(in.fetch_pc, in.drop, 0)) &&
                    int'(bq[0].lend) + int'(bq[0].strad) > int'(h.lend) + int'(h.strad))
                    cv_hit_between++;
                pipe.push_back(h);
                hit_touch = 1;
                hit_set = set;
            end else if (x_lookup) begin
                ev_miss = 1;
                cv_miss++;
            end
            if (!in.join_) begin
                ord_t o;
                o.idx  = in.fetch_idx;
                o.path = x_hit ? LV_UC_PATH_CACHE : LV_UC_PATH_FETCH;
                ord.push_back(o);
            end
        end

        // u1 reads, captured from the RAM image of this cycle
        foreach (pipe[i]) begin
            if (cyc - pipe[i].t_hit == 1) begin
                pipe[i].bi = in.ubi;
                pipe[i].l0 = data[pipe[i].set][pipe[i].way0];
            end
            if (pipe[i].two && cyc - pipe[i].t_hit == 2) pipe[i].l1 = data[pipe[i].set][pipe[i].way1];
        end

        // Group taken, queue write from u2
        taken = (in.uq_ready && x_group_known) ? x_nvalid : 0;
        if (taken > 0) begin
            for (int k = 0; k < taken; k++) if (x_group[k].blk_end) ev_blk_cache++;
        end
        if (in.uo_pop > 0 && x_src == LV_UC_PATH_FETCH) ev_blk_fetch = in.uo_pop;
        if (q.size() > 0) begin
            for (int k = 0; k < taken; k++) void'(q.pop_front());
            if (x_u2_out) foreach (x_u2_uops[i]) q.push_back(x_u2_uops[i]);
        end else if (x_u2_out) begin
            for (int i = taken; i < x_u2_uops.size(); i++) q.push_back(x_u2_uops[i]);
        end
        if (q.size() > cv_q_max) cv_q_max = q.size();

        // Order FIFO pop, the new entry stays behind the popped ones
        for (int k = 0; k < in.uo_pop && ord.size() > 0; k++) void'(ord.pop_front());

        // Fix registers, the queue already holds the applied change
        if (x_fix) begin
            foreach (fixes[i]) if (fixes[i].idx == x_fix_val.idx) begin
                fixes.delete(i);
                break;
            end
            cv_fix_applied++;
        end
        if (x_upd) begin
            for (int i = fixes.size() - 1; i >= 0; i--)
                if (fixes[i].idx == x_u2_idx) begin
                    fixes.delete(i);
                    cv_fix_dropped++;
                end
            cv_upd++;
        end
        if (in.ufix_valid && !(x_upd && in.ufix.idx == x_u2_idx)) fixes.push_back(in.ufix);
        else if (in.ufix_valid) cv_fix_dropped++;
        for (int i = fixes.size() - 1; i >= 0; i--) if (mask_q[fixes[i].idx]) fixes.delete(i);
        for (int i = q.size() - 1; i >= 0; i--) if (mask_q[q[i].idx]) q.delete(i);

        // u1 and u2 advance
        for (int i = pipe.size() - 1; i >= 0; i--)
            if (cyc - pipe[i].t_hit >= (pipe[i].two ? 3 : 2)) pipe.delete(i);

        // Collector
        col_offers.delete();
        if (in.de_ready && !in.flush_all)
            for (int k = 0; k < 6; k++)
                if (in.de_valid[k]) collect(in, in.de[k]);
        if (col_open && mask_q[col_idx]) col_open = 0;

        // Blocks of the group go in order while the queue had room at the start of the cycle
        foreach (col_offers[i]) begin
            if (n_start + i < 2) begin
                bq.push_back(col_offers[i]);
            end else begin
                ev_drop = 1;
                cv_drop++;
            end
        end

        // Build writer
        if (wr) begin
            b = bq[0];
            w = x_write_way;
            set = b.set;
            k = b.key;
            k.part  = wr_state == LV_UC_WR_PART1;
            k.two   = b.two;
            k.lend  = b.lend;
            k.strad = b.strad;
            tags[set][w] = k;
            data[set][w] = (wr_state == LV_UC_WR_PART1) ? b.l1 : b.l0;
            plru[set] = plru_touch(plru[set], w);
            if (wr_state == LV_UC_WR_PART1) begin
                wr_state = LV_UC_WR_PART0;
            end else begin
                ev_build = 1;
                cv_build++;
                void'(bq.pop_front());
                wr_state = LV_UC_WR_IDLE;
            end
        end else if (wr_state == LV_UC_WR_SELECT) begin
            select_ways();
        end else if (wr_state == LV_UC_WR_IDLE && sel_delay > 0 && n_start > 0) begin
            wr_state = LV_UC_WR_SELECT;
        end

        // The head entry is in SELECT in its first cycle at the head
        if (sel_delay == 0 && wr_state == LV_UC_WR_IDLE && bq.size() > 0) wr_state = LV_UC_WR_SELECT;

        // A write to the set wins over the hit
        if (hit_touch && !(wr && x_write_set == hit_set)) begin
            hitblk_t h;
            h = pipe[pipe.size() - 1];
            if (h.two) plru[h.set] = plru_touch(plru[h.set], h.way1);
            plru[h.set] = plru_touch(plru[h.set], h.way0);
        end

        // Enable, invalidation and flush
        if (!in.en) begin
            bq.delete();
            wr_state = LV_UC_WR_IDLE;
        end
        if (inv) begin
            for (int s = 0; s < 32; s++) for (int v = 0; v < 8; v++) tags[s][v].valid = 0;
            bq.delete();
            wr_state = LV_UC_WR_IDLE;
            col_open = 0;
        end
        if (in.flush_all) begin
            pipe.delete();
            q.delete();
            fixes.delete();
            ord.delete();
            col_open = 0;
        end
        if (in.bred_valid) begin
            asid_r = in.bred_satp[59:44];
            priv_r = in.bred_priv;
        end
        mask_q = in.flush_all ? '0 : in.flush_mask;
        cyc++;
    endfunction

    function void select_ways();
        build_t b;
        int w0, w1, cover_old, cover_new;
        tag_t k1;
        b = bq[0];
        k1 = b.key;
        k1.part = 1;
        cover_new = int'(b.lend) + int'(b.strad);
        w0 = find_way(b.set, b.key);
        if (w0 >= 0) begin
            cover_old = int'(tags[b.set][w0].lend) + int'(tags[b.set][w0].strad);
            if (cover_old >= cover_new) begin
                cv_skip++;
                void'(bq.pop_front());
                wr_state = LV_UC_WR_IDLE;
                return;
            end
            cv_replace++;
            w1 = -1;
            if (b.two) begin
                w1 = find_way(b.set, k1);
                if (w1 < 0) w1 = pick_way(b.set, w0);
            end
        end else begin
            cv_new++;
            // A valid part 1 line of the key is reused and never taken by part 0
            w1 = b.two ? find_way(b.set, k1) : -1;
            w0 = pick_way(b.set, find_way(b.set, k1));
            if (b.two && w1 < 0) w1 = pick_way(b.set, w0);
        end
        wr_way0  = w0;
        wr_way1  = w1;
        wr_state = b.two ? LV_UC_WR_PART1 : LV_UC_WR_PART0;
    endfunction

    function void collect(input cyc_in_t in, input uop_t u);
        build_t b;
        logic [63:0] start;
        int lim, last_end;
        if (!col_open || col_idx != u.idx || u.off <= col_last_off) begin
            col_open  = 1;
            col_idx   = u.idx;
            col_fetch = 0;
            col_fault = 0;
            col_first = u.off == (u.tail ? 1 : 0);
            col_uops.delete();
        end
        if (in.de_src == LV_UC_PATH_FETCH) col_fetch = 1;
        if (u.flt != LV_FLT_NONE) col_fault = 1;
        col_uops.push_back(u);
        col_last_off = u.off;
        if (!u.blk_end) return;
        col_open = 0;
        if (!in.en || !col_fetch || col_fault || !col_first || col_uops.size() > 16) return;

        start = col_uops[0].pc - 64'(2 * col_uops[0].off);
        lim = page_limit(start);
        b.start = start;
        b.set   = set_of(start);
        b.key   = key_of(start, col_uops[0].tail, 0);
        b.two   = col_uops.size() > 8;
        last_end = int'(u.off) + (u.rvc ? 1 : 2);
        b.strad = !u.rvc && int'(u.off) == lim - 1;
        b.lend  = 5'((last_end > lim) ? lim : last_end);
        b.l0.n = 0;
        b.l1.n = 0;
        foreach (col_uops[i]) begin
            uop_t r;
            r = '0;
            r.off = col_uops[i].off;     r.rvc = col_uops[i].rvc;     r.insn = col_uops[i].insn;
            r.fu = col_uops[i].fu;       r.op = col_uops[i].op;       r.imm = col_uops[i].imm;
            r.use_imm = col_uops[i].use_imm;
            r.src1 = col_uops[i].src1;   r.src2 = col_uops[i].src2;   r.src3 = col_uops[i].src3;
            r.dst = col_uops[i].dst;     r.cfi = col_uops[i].cfi;     r.ckpt = col_uops[i].ckpt;
            if (i < 8) begin
                b.l0.rec[b.l0.n] = r;
                b.l0.n++;
            end else begin
                b.l1.rec[b.l1.n] = r;
                b.l1.n++;
            end
        end
        col_offers.push_back(b);
    endfunction

endclass

endpackage
