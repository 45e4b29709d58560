// =============================================================================
// flush_monitor.sv : flushes that meet fetches in flight
// =============================================================================

`default_nettype none

module lv_flush_monitor #(
    parameter FTQ_N = 48,
    parameter IDX_W = 6,
    parameter PPN_W = 44
) (
    input wire              clk,
    input wire              rst_n,
    input wire              flush_all,
    input wire [FTQ_N-1:0]  flush_mask,
    input wire              bred_valid,
    input wire [2:0]        bred_kind,
    input wire              pd_valid,
    input wire              evt_p2,
    input wire              evt_p1,
    input wire              fetch_valid,
    input wire              fetch_ready,
    input wire [IDX_W-1:0]  fetch_idx,
    input wire [63:0]       fetch_pc,
    input wire              tlb_valid,
    input wire [PPN_W-1:0]  tlb_ppn,
    input wire [1:0]        tlb_flt,
    input wire              ic_valid,
    input wire              ic_ready,
    input wire [IDX_W-1:0]  ic_idx,
    input wire              take,
    input wire              ptw_req_valid,
    input wire              ptw_req_ready,
    input wire              ptw_resp_valid,
    input wire              ptw_resp_pf,
    input wire              axi_arvalid,
    input wire              axi_arready,
    input wire [2:0]        axi_arid,
    input wire [55:0]       axi_araddr,
    input wire              axi_rvalid,
    input wire              axi_rready,
    input wire [2:0]        axi_rid,
    input wire [1:0]        axi_rresp,
    input wire              axi_rlast,
    input wire              dis_valid,
    input wire              dis_ready
);

import "DPI-C" function void lv_dpi_cover_obs(
    input int point,
    input int value);

localparam POINT_MEET    = 33;
localparam POINT_PAIR    = 34;
localparam PROBE_PRESENT = 32'hffff;

// Flush kinds
localparam KIND_BE    = 0;
localparam KIND_RES   = 1;
localparam KIND_PD    = 2;
localparam KIND_P2    = 3;
localparam KIND_P1    = 4;
localparam KIND_OTHER = 5;
localparam KIND_N     = 6;

// What a flush meets, one bit each
localparam MEET_HIT    = 0;
localparam MEET_OFFER  = 1;
localparam MEET_MISS   = 2;
localparam MEET_FILL   = 3;
localparam MEET_WALK   = 4;
localparam MEET_WRESP  = 5;
localparam MEET_WPF    = 6;
localparam MEET_LATE   = 7;
localparam MEET_LATEPF = 8;
localparam MEET_DIS    = 9;
localparam MEET_F0     = 10;
localparam MEET_FLT    = 11;
localparam MEET_TAKE   = 12;
localparam MEET_N      = 13;

localparam FENCE_I    = 3'd2;
localparam LINE_BYTES = 64;
localparam BLOCK      = 32;

typedef struct {
    int unsigned      idx;
    longint unsigned  pc;
    longint unsigned  accepted;
    bit               answered;
    longint unsigned  answer_cycle;
    longint unsigned  ppn;
    bit               faulted;
    bit               offered;
} fetch_t;

fetch_t          inflight[$];
longint unsigned cycle;
longint unsigned line_done[longint unsigned];
longint unsigned burst_line[8];
bit              burst_error[8];
longint unsigned last_fill_cycle[longint unsigned];
bit              walk_busy;
bit              orphan_walk;
int              orphan_kind;
bit              primed;

// Partial flush without a predecode redirect waits one cycle for the override flops
bit              pending;
bit [MEET_N-1:0] pending_meet;
bit              flushed_prev;
int              kind_prev;

function automatic longint unsigned line_of(longint unsigned ppn, longint unsigned pc, int part);
    longint unsigned pa;
    pa = (ppn << 12) | (pc & 64'hfff);
    return (pa & ~longint'(LINE_BYTES - 1)) + longint'(part * LINE_BYTES);
endfunction

// The block needs the next line too when it runs past its line inside the page
function automatic bit two_lines(longint unsigned pc);
    return (pc % LINE_BYTES) > (LINE_BYTES - BLOCK) && (pc % 4096) + BLOCK <= 4096;
endfunction

// A line counts as present when its fill ended before the lookup read the arrays.
// Replacement is not modelled, so a line stays present until FENCE.I.
function automatic bit present(fetch_t entry);
    longint unsigned line;
    for (int part = 0; part < 2; part++) begin
        if (part == 1 && !two_lines(entry.pc))
            break;
        line = line_of(entry.ppn, entry.pc, part);
        if (!line_done.exists(line) || line_done[line] >= entry.accepted)
            return 0;
    end
    return 1;
endfunction

// The last beat of a line it needs came in this cycle or the three before,
// while the line is still in its buffer (the earliest install is the third
// cycle after the last beat)
function automatic bit fill_near(fetch_t entry);
    longint unsigned line;
    for (int part = 0; part < 2; part++) begin
        if (part == 1 && !two_lines(entry.pc))
            break;
        line = line_of(entry.ppn, entry.pc, part);
        if (last_fill_cycle.exists(line) && last_fill_cycle[line] + 3 >= cycle)
            return 1;
    end
    return 0;
endfunction

function automatic void report(int kind, bit [MEET_N-1:0] meet);
    for (int bit_index = 0; bit_index < MEET_N; bit_index++)
        if (meet[bit_index])
            lv_dpi_cover_obs(POINT_MEET, kind * 16 + bit_index);
    if (flushed_prev)
        lv_dpi_cover_obs(POINT_PAIR, kind_prev * 8 + kind);
    if (meet[MEET_WALK] && !meet[MEET_WRESP]) begin
        orphan_walk = 1;
        orphan_kind = kind;
    end
endfunction

wire walk_owed = walk_busy || ptw_req_valid;

always @(posedge clk) begin
    bit [MEET_N-1:0] meet;
    bit              flushing;
    bit              partial;
    int              kind;
    fetch_t          kept[$];
    fetch_t          entry;

    if (!rst_n) begin
        inflight.delete();
        walk_busy    = 0;
        orphan_walk  = 0;
        pending      = 0;
        flushed_prev = 0;
        primed       = 0;
        cycle        = 0;
        for (int id = 0; id < 8; id++)
            burst_error[id] = 0;
    end else begin
        cycle++;
        if (!primed) begin
            lv_dpi_cover_obs(POINT_MEET, PROBE_PRESENT);
            lv_dpi_cover_obs(POINT_PAIR, PROBE_PRESENT);
            primed = 1;
        end

        // Override of the previous cycle, now told by its event flop
        if (pending) begin
            kind = evt_p2 ? KIND_P2 : evt_p1 ? KIND_P1 : KIND_OTHER;
            report(kind, pending_meet);
            kind_prev    = kind;
            flushed_prev = 1;
            pending      = 0;
        end

        // Translation answer for the youngest fetch in f1
        if (tlb_valid && inflight.size() != 0 && !inflight[$].answered &&
            inflight[$].accepted < cycle) begin
            inflight[$].answered     = 1;
            inflight[$].answer_cycle = cycle;
            inflight[$].ppn          = tlb_ppn;
            inflight[$].faulted      = tlb_flt != 2'd0;
        end

        // Fills, by burst ID
        if (axi_arvalid && axi_arready) begin
            burst_line[axi_arid]  = axi_araddr;
            burst_error[axi_arid] = 0;
        end
        if (axi_rvalid && axi_rready) begin
            if (axi_rresp != 2'd0)
                burst_error[axi_rid] = 1;
            if (axi_rlast) begin
                last_fill_cycle[burst_line[axi_rid]] = cycle;
                if (!burst_error[axi_rid] && !line_done.exists(burst_line[axi_rid]))
                    line_done[burst_line[axi_rid]] = cycle;
            end
        end

        // Late answer of a walk whose fetch a flush dropped
        if (ptw_resp_valid && orphan_walk) begin
            lv_dpi_cover_obs(POINT_MEET, orphan_kind * 16 + MEET_LATE);
            if (ptw_resp_pf)
                lv_dpi_cover_obs(POINT_MEET, orphan_kind * 16 + MEET_LATEPF);
            orphan_walk = 0;
        end

        // Flush of this cycle and the fetches it drops
        flushing = flush_all || (flush_mask != '0);
        meet     = '0;
        if (flushing) begin
            foreach (inflight[position]) begin
                entry = inflight[position];
                if (!flush_all && !flush_mask[entry.idx])
                    continue;
                if (entry.offered)
                    meet[MEET_OFFER] = 1;
                if (!entry.answered) begin
                    if (walk_owed)
                        meet[MEET_WALK] = 1;
                    if (ptw_resp_valid) begin
                        meet[MEET_WRESP] = 1;
                        if (ptw_resp_pf)
                            meet[MEET_WPF] = 1;
                    end
                end else begin
                    // Answer of a walk, registered in the flush cycle
                    if (entry.answer_cycle == cycle && entry.accepted + 1 < cycle) begin
                        meet[MEET_WRESP] = 1;
                        if (entry.faulted)
                            meet[MEET_WPF] = 1;
                    end
                    // A fault answered without a walk would be delivered now
                    if (entry.faulted && entry.accepted + 1 == cycle)
                        meet[MEET_FLT] = 1;
                    if (!entry.faulted) begin
                        if (entry.accepted + 1 == cycle && present(entry))
                            meet[MEET_HIT] = 1;
                        else if (!present(entry))
                            meet[MEET_MISS] = 1;
                        if (fill_near(entry))
                            meet[MEET_FILL] = 1;
                    end
                end
            end
            if (dis_valid && !dis_ready)
                meet[MEET_DIS] = 1;
            if (fetch_valid && fetch_ready && (flush_all || flush_mask[fetch_idx]))
                meet[MEET_F0] = 1;
            if (take && flush_mask[ic_idx])
                meet[MEET_TAKE] = 1;

            partial = !flush_all && !pd_valid;
            if (partial) begin
                pending      = 1;
                pending_meet = meet;
            end else begin
                kind = bred_valid ? KIND_BE : flush_all ? KIND_RES : KIND_PD;
                report(kind, meet);
                kind_prev    = kind;
                flushed_prev = 1;
            end
        end else if (!pending) begin
            flushed_prev = 0;
        end

        // Walk bookkeeping
        if (ptw_req_valid && ptw_req_ready)
            walk_busy = 1;
        if (ptw_resp_valid)
            walk_busy = 0;

        // Fetch queue at the edge: taken, dropped, accepted
        if (take) begin
            foreach (inflight[position])
                if (inflight[position].idx == ic_idx) begin
                    inflight.delete(position);
                    break;
                end
        end
        kept.delete();
        foreach (inflight[position])
            if (!flush_all && !flush_mask[inflight[position].idx]) begin
                entry         = inflight[position];
                entry.offered = entry.offered || (ic_valid && !ic_ready && ic_idx == entry.idx);
                kept.push_back(entry);
            end
        inflight = kept;
        if (fetch_valid && fetch_ready && !flush_all && !flush_mask[fetch_idx]) begin
            entry.idx          = fetch_idx;
            entry.pc           = fetch_pc;
            entry.accepted     = cycle;
            entry.answered     = 0;
            entry.answer_cycle = 0;
            entry.ppn          = 0;
            entry.faulted      = 0;
            entry.offered      = 0;
            inflight.push_back(entry);
        end
        // FENCE.I clears the cache and cancels the bursts in flight
        if (bred_valid && bred_kind == FENCE_I) begin
            line_done.delete();
            for (int id = 0; id < 8; id++)
                burst_error[id] = 1;
        end
    end
end

endmodule

bind lv_fe_top lv_flush_monitor #(
    .FTQ_N(LV_FTQ_N),
    .IDX_W(LV_FTQ_IDX_W),
    .PPN_W(LV_PPN_W)
) u_lv_flush_monitor (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush_all     (lv_flush_all),
    .flush_mask    (lv_flush_mask),
    .bred_valid    (lv_bred_valid),
    .bred_kind     (lv_bred_kind),
    .pd_valid      (lv_pd_valid_f2),
    .evt_p2        (lv_evt_rdr_p2),
    .evt_p1        (lv_evt_rdr_p1),
    .fetch_valid   (lv_fetch_valid_f0),
    .fetch_ready   (lv_fetch_ready_f0),
    .fetch_idx     (lv_fetch_idx_f0),
    .fetch_pc      (lv_fetch_pc_f0),
    .tlb_valid     (lv_tlb_resp_valid_f1),
    .tlb_ppn       (lv_tlb_resp_ppn_f1),
    .tlb_flt       (lv_tlb_resp_flt_f1),
    .ic_valid      (lv_ic_valid_f1),
    .ic_ready      (lv_ic_ready_f1),
    .ic_idx        (lv_ic_idx_f1),
    .take          (lv_al_take_f1),
    .ptw_req_valid (lv_ptw_req_valid),
    .ptw_req_ready (lv_ptw_req_ready),
    .ptw_resp_valid(lv_ptw_resp_valid),
    .ptw_resp_pf   (lv_ptw_resp_pf),
    .axi_arvalid   (lv_axi_arvalid),
    .axi_arready   (lv_axi_arready),
    .axi_arid      (lv_axi_arid),
    .axi_araddr    (lv_axi_araddr),
    .axi_rvalid    (lv_axi_rvalid),
    .axi_rready    (lv_axi_rready),
    .axi_rid       (lv_axi_rid),
    .axi_rresp     (lv_axi_rresp),
    .axi_rlast     (lv_axi_rlast),
    .dis_valid     (lv_dis_valid),
    .dis_ready     (lv_dis_ready)
);

`default_nettype wire
