// =============================================================================
// cover_monitor.sv : cover events from observation points in the block
// =============================================================================

`default_nettype none

module lv_cover_monitor (
    input wire clk,
    input wire rst_n
);

`include "lv_params.vh"
`include "lv_pred.vh"
`include "lv_ctl.vh"

import "DPI-C" function void lv_dpi_cover_obs(
    input int point,
    input int value);

import "DPI-C" function void lv_dpi_cover_entry(
    input longint pc,
    input longint reconv);

localparam ENTRIES        = 32;
localparam POINT_LEARN    = 18;
localparam POINT_BODY_MAX = 29;
localparam POINT_ADOPT    = 30;
localparam POINT_THROTTLE = 31;
localparam POINT_KILL     = 35;
localparam PROBE_PRESENT  = 32'hffff;

reg [ENTRIES*LV_THR_W-1:0] state_seen;
reg                        primed;
integer                    entry;

// Throttle state moves, from lv_thr_state_q one cycle apart
always @(posedge clk) begin
    if (!rst_n) begin
        primed <= 1'b0;
    end else begin
        if (primed && u_thr.lv_thr_state_q !== state_seen) begin
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                if (u_thr.lv_thr_state_q[entry*LV_THR_W+:LV_THR_W] != state_seen[entry*LV_THR_W+:LV_THR_W])
                    lv_dpi_cover_obs(POINT_THROTTLE,
                                     int'(state_seen[entry*LV_THR_W+:LV_THR_W]) * 8 +
                                     int'(u_thr.lv_thr_state_q[entry*LV_THR_W+:LV_THR_W]));
            end
        end
        if (!primed) begin
            lv_dpi_cover_obs(POINT_THROTTLE, PROBE_PRESENT);
            lv_dpi_cover_obs(POINT_ADOPT, PROBE_PRESENT);
            lv_dpi_cover_obs(POINT_LEARN, PROBE_PRESENT);
            lv_dpi_cover_obs(POINT_KILL, PROBE_PRESENT);
        end
        state_seen <= u_thr.lv_thr_state_q;
        primed     <= 1'b1;
    end
end

// Jumper adoption in f2, from the predecode redirect at the lv_pred ports.
// A redirect in a flush cycle is dropped, so it is not counted.
always @(posedge clk) begin
    if (rst_n && u_pred.lv_pd_valid_f2 && u_pred.lv_pd_jumper_f2 && !u_pred.lv_flush_all)
        lv_dpi_cover_obs(POINT_ADOPT, 0);
end

// Candidates the learner confirms, by type, with bit 2 for the backward transform.
// The descriptor it writes gives the reconvergence PC of the guard's regions.
always @(posedge clk) begin
    if (rst_n && u_conv.lv_conv_wr_valid) begin
        lv_dpi_cover_obs(POINT_LEARN, int'(u_conv.lv_conv_wr_type) + (u_conv.lv_conv_wr_backward ? 4 : 0));
        lv_dpi_cover_entry(longint'(u_conv.lv_conv_wr_pc), longint'(u_conv.lv_conv_wr_reconv));
    end
end

// Learner write that ends an open region on the fetch side. A kill in the
// cycle after the region's p2 open is counted apart, and so is a jumper whose
// flag the kill drops, by region type: the jumper of the p2 block written at
// the same edge, or a cleared FTQ row outside a guard block.
localparam KILL_ANY      = 0;
localparam KILL_AFTER    = 1;
localparam KILL_AFTER_J2 = 2;
localparam KILL_AFTER_J3 = 3;
localparam KILL_JUMPER   = 4;

reg     opened_last;
reg     kill_row_jumper;
integer row;

always @(*) begin
    kill_row_jumper = 1'b0;
    for (row = 0; row < LV_FTQ_N; row = row + 1) begin
        if (u_pred.u_rgn.u_ftq.lv_a_jv_q[row] && !u_pred.u_rgn.u_ftq.lv_a_gv_q[row] &&
            u_pred.u_rgn.lv_kill_q[u_pred.u_rgn.u_ftq.lv_a_entry_q[row]])
            kill_row_jumper = 1'b1;
    end
end

wire kill_open   = u_pred.u_rgn.lv_open_kill && !u_pred.u_rgn.lv_pd_act && !u_pred.lv_flush_all;
wire kill_p2_jmp = u_pred.u_rgn.lv_live_p2 && u_pred.u_rgn.lv_upd && u_pred.u_rgn.lv_jump;

always @(posedge clk) begin
    if (!rst_n) begin
        opened_last <= 1'b0;
    end else begin
        if (kill_open) begin
            lv_dpi_cover_obs(POINT_KILL, KILL_ANY);
            if (kill_p2_jmp || kill_row_jumper)
                lv_dpi_cover_obs(POINT_KILL, KILL_JUMPER);
            if (opened_last) begin
                lv_dpi_cover_obs(POINT_KILL, KILL_AFTER);
                if (kill_p2_jmp)
                    lv_dpi_cover_obs(POINT_KILL, u_pred.u_rgn.lv_type3_q ? KILL_AFTER_J3 : KILL_AFTER_J2);
            end
        end
        opened_last <= u_pred.u_rgn.lv_open_now;
    end
end

// Body limit of region marking, sent when the control field changes
reg [LV_CTL_BODY_MAX_W-1:0] body_max_seen;
reg                         body_max_sent;

always @(posedge clk) begin
    if (!rst_n) begin
        body_max_sent <= 1'b0;
    end else begin
        if (!body_max_sent || u_dec.lv_ctl_body_max != body_max_seen)
            lv_dpi_cover_obs(POINT_BODY_MAX, int'(u_dec.lv_ctl_body_max));
        body_max_seen <= u_dec.lv_ctl_body_max;
        body_max_sent <= 1'b1;
    end
end

endmodule

bind lv_fe_top lv_cover_monitor u_lv_cover_monitor (
    .clk  (clk),
    .rst_n(rst_n)
);

// =============================================================================
// FTQ occupancy at flushing resolutions
// =============================================================================

module lv_cover_ftq #(
    parameter ENTRIES = 48,
    parameter IDX_W   = 6,
    parameter RES_N   = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [IDX_W:0]   keep,
    input wire [IDX_W:0]   tail,
    input wire [RES_N-1:0] res_valid,
    input wire [RES_N-1:0] res_mispredict,
    input wire [RES_N-1:0] res_diverged
);

import "DPI-C" function void lv_dpi_cover_obs(
    input int point,
    input int value);

localparam POINT_FTQ_FULL = 10;
localparam PROBE_PRESENT  = 32'hffff;

reg primed;

// Entries held from the keep pointer to the tail, as the pointer wrap bit gives it
wire [IDX_W:0] held = (keep[IDX_W] == tail[IDX_W]) ? {1'b0, tail[IDX_W-1:0]} - {1'b0, keep[IDX_W-1:0]} :
                      ENTRIES[IDX_W:0] + {1'b0, tail[IDX_W-1:0]} - {1'b0, keep[IDX_W-1:0]};
wire           flushing = |(res_valid & (res_mispredict | res_diverged));

always @(posedge clk) begin
    if (!rst_n) begin
        primed <= 1'b0;
    end else begin
        if (!primed)
            lv_dpi_cover_obs(POINT_FTQ_FULL, PROBE_PRESENT);
        if (flushing && held == ENTRIES[IDX_W:0])
            lv_dpi_cover_obs(POINT_FTQ_FULL, 0);
        primed <= 1'b1;
    end
end

endmodule

bind lv_ftq_core lv_cover_ftq #(
    .ENTRIES(LV_FTQ_N),
    .IDX_W  (LV_FTQ_IDX_W),
    .RES_N  (LV_RES_N)
) u_lv_cover_ftq (
    .clk           (clk),
    .rst_n         (rst_n),
    .keep          (lv_keep_ptr),
    .tail          (lv_tail),
    .res_valid     (lv_res_valid),
    .res_mispredict(lv_res_mispredict),
    .res_diverged  (lv_res_diverged)
);

`default_nettype wire
