// ============================================================================
// ahs_tf_seed_scan.v : middle-layer seeds against all window entries
// ============================================================================
module ahs_tf_seed_scan #(
    parameter H = 32
) (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [ 1:0] cfg_wt,
    input wire [15:0] cfg_wp_in,
    input wire [15:0] cfg_wz_in,
    input wire [15:0] cfg_wp_out,
    input wire [15:0] cfg_wz_out,
    input wire [ 3:0] cfg_cand_max,
    input wire [15:0] cfg_wp_pair,
    input wire [15:0] cfg_wz_pair,

    // step queue of the store
    input  wire               sq_valid,
    input  wire [        1:0] sq_slot,
    input  wire [        1:0] sq_prev_slot,
    input  wire               sq_adjacent,
    input  wire [$clog2(H):0] sq_seeds_prev,
    input  wire [$clog2(H):0] sq_seeds_cur,
    output wire               sq_take,

    // window fields of the store
    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [ 4*H*2-1:0] win_in_tick,
    input wire [   4*H-1:0] win_in_valid,
    input wire [4*H*16-1:0] win_mid_phi,
    input wire [4*H*16-1:0] win_mid_z,
    input wire [ 4*H*2-1:0] win_mid_tick,
    input wire [   4*H-1:0] win_mid_valid,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,
    input wire [ 4*H*2-1:0] win_out_tick,
    input wire [   4*H-1:0] win_out_valid,

    // seed records to the enumerator
    output wire                 sr_valid,
    output wire [          1:0] sr_kind,
    output wire [          1:0] sr_cur_slot,
    output wire [          1:0] sr_prev_slot,
    output wire                 sr_seed_prev,
    output wire [$clog2(H)-1:0] sr_seed_index,
    output wire [      2*H-1:0] sr_inner,
    output wire [      2*H-1:0] sr_outer,
    output wire [      2*H-1:0] sr_first_outer,
    output wire [          3:0] sr_count,
    output wire [  $clog2(H):0] sr_inner_prev_count,
    output wire [  $clog2(H):0] sr_inner_cur_count,
    output wire [  $clog2(H):0] sr_outer_prev_count,
    output wire [  $clog2(H):0] sr_outer_cur_count,
    output wire [         15:0] sr_seeds,
    input  wire                 sr_pop,

    output reg  ev_seed,
    output wire scan_idle
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes and codes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W    = $clog2(H);
    localparam FILL_W     = INDEX_W + 1;
    localparam ZB_W       = AHS_TF_COORD_W + 2;
    localparam FIFO_DEPTH = 16;
    localparam FIFO_AW    = 4;
    localparam RESERVE_W  = FIFO_AW + 1;
    localparam REC_W      = 2 + 2 + 2 + 1 + INDEX_W + 3 * 2 * H + 4 + 4 * FILL_W + 16;

    localparam [RESERVE_W-1:0] RESERVE_FULL = FIFO_DEPTH;

    localparam [1:0] SCAN_IDLE    = 2'd0;
    localparam [1:0] SCAN_PREV    = 2'd1;
    localparam [1:0] SCAN_CUR     = 2'd2;
    localparam [1:0] SCAN_TRAILER = 2'd3;
    // verilog_format: on

    genvar gk;
    genvar gh;
    genvar ge;

    // ------------------------------------------------------------------------
    // Step control, one record per clock
    // ------------------------------------------------------------------------
    // The last-seed flags and the fetch entry are registered ahead, because
    // they select the seed fetched for the following clock.
    reg  [          1:0] state_q;
    reg  [          1:0] step_cur_q;
    reg  [          1:0] step_prev_q;
    reg  [          3:0] cur_select_q;
    reg  [          3:0] prev_select_q;
    reg                  step_adjacent_q;
    reg  [   FILL_W-1:0] seeds_prev_q;
    reg  [   FILL_W-1:0] seeds_cur_q;
    reg  [  INDEX_W-1:0] seed_index_q;
    reg  [          1:0] wt_q;
    reg  [         15:0] wp_in_q;
    reg  [         15:0] wz_in_q;
    reg  [         15:0] wp_out_q;
    reg  [         15:0] wz_out_q;
    reg  [          3:0] cand_max_q;
    reg  [RESERVE_W-1:0] reserved_q;

    reg  [          1:0] state_next;
    reg  [  INDEX_W-1:0] index_next;
    wire                 idle;
    reg                  room;
    wire [RESERVE_W-1:0] reserved_next;
    wire                 issue;
    wire                 issue_seed;
    wire                 room_next;
    reg                  last_prev_q;
    reg                  last_cur_q;
    wire                 last_prev_next;
    wire                 last_cur_next;
    wire [   FILL_W-1:0] seeds_prev_next;
    wire [   FILL_W-1:0] seeds_cur_next;
    wire [          1:0] issue_kind;
    wire [          1:0] issue_cur;
    wire [          1:0] issue_prev;
    wire                 push;
    wire                 drop;
    wire                 bypass;

    assign idle = (state_q == SCAN_IDLE);
    assign sq_take = room && idle && sq_valid;
    assign issue = sq_take || (room && !idle);
    assign issue_seed = room && ((state_q == SCAN_PREV) || (state_q == SCAN_CUR));
    assign seeds_prev_next = idle ? sq_seeds_prev : seeds_prev_q;
    assign seeds_cur_next = idle ? sq_seeds_cur : seeds_cur_q;
    assign issue_kind     = idle ? AHS_TF_KIND_HEADER : (state_q == SCAN_TRAILER) ? AHS_TF_KIND_TRAILER : AHS_TF_KIND_TRACK;
    assign issue_cur = idle ? sq_slot : step_cur_q;
    assign issue_prev = idle ? sq_prev_slot : step_prev_q;

    always @(*) begin
        state_next = state_q;
        index_next = seed_index_q;
        case (state_q)
            SCAN_IDLE: begin
                if (sq_take) begin
                    index_next = {INDEX_W{1'b0}};
                    if (sq_seeds_prev != {FILL_W{1'b0}}) begin
                        state_next = SCAN_PREV;
                    end else if (sq_seeds_cur != {FILL_W{1'b0}}) begin
                        state_next = SCAN_CUR;
                    end else begin
                        state_next = SCAN_TRAILER;
                    end
                end
            end
            SCAN_PREV: begin
                if (room) begin
                    index_next = seed_index_q + 1'b1;
                    if (last_prev_q) begin
                        index_next = {INDEX_W{1'b0}};
                        state_next = (seeds_cur_q != {FILL_W{1'b0}}) ? SCAN_CUR : SCAN_TRAILER;
                    end
                end
            end
            SCAN_CUR: begin
                if (room) begin
                    index_next = seed_index_q + 1'b1;
                    if (last_cur_q) begin
                        index_next = {INDEX_W{1'b0}};
                        state_next = SCAN_TRAILER;
                    end
                end
            end
            default: begin
                if (room) begin
                    state_next = SCAN_IDLE;
                end
            end
        endcase
    end

    // The step registers follow the queue head while idle, so they hold the
    // settings of the clock in which the step is taken
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state_q         <= SCAN_IDLE;
            step_cur_q      <= 2'd0;
            step_prev_q     <= 2'd0;
            cur_select_q    <= 4'b0001;
            prev_select_q   <= 4'b0001;
            step_adjacent_q <= 1'b0;
            seeds_prev_q    <= {FILL_W{1'b0}};
            seeds_cur_q     <= {FILL_W{1'b0}};
            seed_index_q    <= {INDEX_W{1'b0}};
            last_prev_q     <= 1'b0;
            last_cur_q      <= 1'b0;
            wt_q            <= 2'd0;
            wp_in_q         <= 16'd0;
            wz_in_q         <= 16'd0;
            wp_out_q        <= 16'd0;
            wz_out_q        <= 16'd0;
            cand_max_q      <= 4'd1;
            ev_seed         <= 1'b0;
        end else begin
            ev_seed      <= issue_seed;
            state_q      <= state_next;
            seed_index_q <= index_next;
            last_prev_q  <= last_prev_next;
            last_cur_q   <= last_cur_next;
            if (idle) begin
                step_cur_q      <= sq_slot;
                step_prev_q     <= sq_prev_slot;
                cur_select_q    <= 4'b0001 << sq_slot;
                prev_select_q   <= 4'b0001 << sq_prev_slot;
                step_adjacent_q <= sq_adjacent;
                seeds_prev_q    <= sq_seeds_prev;
                seeds_cur_q     <= sq_seeds_cur;
                wt_q            <= cfg_wt;
                wp_in_q         <= cfg_wp_in;
                wz_in_q         <= cfg_wz_in;
                wp_out_q        <= cfg_wp_out;
                wz_out_q        <= cfg_wz_out;
                cand_max_q      <= (cfg_cand_max == 4'd0) ? 4'd1 : cfg_cand_max;
            end
        end
    end

    // Entries reserved in the record FIFO, one per record in the pipeline or
    // in the FIFO, so the pipeline never has to stall
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reserved_q <= {RESERVE_W{1'b0}};
            room       <= 1'b1;
        end else begin
            reserved_q <= reserved_next;
            room       <= room_next;
        end
    end

    assign reserved_next = reserved_q + {{(RESERVE_W - 1) {1'b0}}, issue} - {{(RESERVE_W - 1) {1'b0}}, drop}
        - {{(RESERVE_W - 1) {1'b0}}, sr_pop};
    assign room_next = (reserved_next != RESERVE_FULL);
    assign last_prev_next = ({1'b0, index_next} == seeds_prev_next - 1'b1);
    assign last_cur_next = ({1'b0, index_next} == seeds_cur_next - 1'b1);

    // ------------------------------------------------------------------------
    // Window bounds of the next seed, formed one clock ahead of its issue
    // ------------------------------------------------------------------------
    localparam BOUNDS_W = 8 + 2 + 2 + 2 * 16 + 2 * 16 + 2 * ZB_W + 2 * ZB_W;

    reg  [BOUNDS_W-1:0] bounds_q;
    reg  [BOUNDS_W-1:0] first_q          [0:AHS_TF_SLOTS-1];
    reg  [         7:0] first_time_prev_q[0:AHS_TF_SLOTS-1];
    reg                 first_issue_q;
    wire [BOUNDS_W-1:0] first_bounds;
    wire [BOUNDS_W-1:0] seed_bounds_now;
    wire [         7:0] b_time_ok_q;
    wire [         1:0] b_phi_all_q;
    wire [         1:0] b_phi_wrap_q;
    wire [    2*16-1:0] b_phi_lo_q;
    wire [    2*16-1:0] b_phi_hi_q;
    wire [  2*ZB_W-1:0] b_z_lo_q;
    wire [  2*ZB_W-1:0] b_z_hi_q;

    reg                 fetch_prev_q;
    reg  [ INDEX_W+1:0] fetch_entry_q;
    wire                fetch_last;
    wire                fetch_prev;
    wire                first_prev;
    wire [ INDEX_W-1:0] fetch_index;
    wire [BOUNDS_W-1:0] step_bounds;

    // Inside a step the next seed follows the step registers. The first
    // seed of a step is entry 0 of one slot, so the bounds of entry 0 of
    // every slot are formed each clock with the settings of that clock, and
    // the first seed after a take picks its own. The compare reads the step
    // registers alone, which follow the queue head while idle.
    //
    // The fetch entry is decided from the next state and registered, so the
    // wide window multiplexer is selected straight from flops and only the
    // adders follow it.
    assign fetch_last = ((state_next == SCAN_PREV) && last_prev_next) || ((state_next == SCAN_CUR) && last_cur_next);
    assign fetch_prev = (state_next == SCAN_PREV) && !(room_next && last_prev_next);
    assign fetch_index = !room_next ? index_next : fetch_last ? {INDEX_W{1'b0}} : index_next + 1'b1;
    assign first_prev = (seeds_prev_q != {FILL_W{1'b0}});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fetch_prev_q  <= 1'b0;
            fetch_entry_q <= {{(INDEX_W + 1) {1'b0}}, 1'b1};
        end else begin
            fetch_prev_q  <= fetch_prev;
            fetch_entry_q <= {fetch_prev ? issue_prev : issue_cur, fetch_index};
        end
    end

    assign step_bounds = seed_bounds(
        field16(
            win_mid_phi, fetch_entry_q
        ),
        field16(
            win_mid_z, fetch_entry_q
        ),
        {
            !fetch_prev_q, field2(win_mid_tick, fetch_entry_q)
        },
        wt_q,
        wp_in_q,
        wz_in_q,
        wp_out_q,
        wz_out_q
    );

    generate
        for (gk = 0; gk < AHS_TF_SLOTS; gk = gk + 1) begin : g_first
            wire [15:0] phi;
            wire [15:0] z;
            wire [ 1:0] tick;

            assign phi = win_mid_phi[16*H*gk+:16];
            assign z = win_mid_z[16*H*gk+:16];
            assign tick = win_mid_tick[2*H*gk+:2];

            always @(posedge clk) begin
                first_q[gk] <= seed_bounds(
                    phi, z, {1'b1, tick}, cfg_wt, cfg_wp_in, cfg_wz_in, cfg_wp_out, cfg_wz_out
                );
                first_time_prev_q[gk] <= time_window({1'b0, tick}, cfg_wt);
            end
        end
    endgenerate

    assign first_bounds = first_prev ? {first_time_prev_q[step_prev_q], first_q[step_prev_q][BOUNDS_W-9:0]}
                                     : first_q[step_cur_q];
    assign seed_bounds_now = first_issue_q ? first_bounds : bounds_q;
    assign {b_time_ok_q, b_phi_all_q, b_phi_wrap_q, b_phi_lo_q, b_phi_hi_q, b_z_lo_q, b_z_hi_q} = seed_bounds_now;

    // Seeds are taken by count, so the middle valid bits are not read
    wire unused_mid_valid = ^win_mid_valid;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            first_issue_q <= 1'b0;
        end else begin
            first_issue_q <= sq_take;
        end
    end

    always @(posedge clk) begin
        bounds_q <= step_bounds;
    end

    // Bounds of a seed: time window, then azimuth and z intervals, outer in
    // the upper half of each field
    // Ticks of B - 1 and B, numbered 0 to 7, within the time window of a
    // seed
    function [7:0] time_window;
        input [2:0] seed_time;
        input [1:0] wt;
        reg [2:0] time_diff;
        integer tick;
        begin
            for (tick = 0; tick < 8; tick = tick + 1) begin
                time_diff         = (tick[2:0] >= seed_time) ? tick[2:0] - seed_time : seed_time - tick[2:0];
                time_window[tick] = ({1'b0, time_diff} <= {2'b00, wt});
            end
        end
    endfunction

    function [BOUNDS_W-1:0] seed_bounds;
        input [15:0] phi;
        input [15:0] z;
        input [2:0] seed_time;
        input [1:0] wt;
        input [15:0] wp_in;
        input [15:0] wz_in;
        input [15:0] wp_out;
        input [15:0] wz_out;
        begin
            seed_bounds = {
                time_window(seed_time, wt),
                wp_out[15],
                wp_in[15],
                phi_wraps(phi, wp_out),
                phi_wraps(phi, wp_in),
                phi - wp_out,
                phi - wp_in,
                phi + wp_out,
                phi + wp_in,
                z_extend(z) - {2'b00, wz_out},
                z_extend(z) - {2'b00, wz_in},
                z_extend(z) + {2'b00, wz_out},
                z_extend(z) + {2'b00, wz_in}
            };
        end
    endfunction

    function [15:0] field16;
        input [4*H*16-1:0] bus;
        input [INDEX_W+1:0] entry;
        begin
            field16 = bus[{entry, 4'd0}+:16];
        end
    endfunction

    function [1:0] field2;
        input [4*H*2-1:0] bus;
        input [INDEX_W+1:0] entry;
        begin
            field2 = bus[{entry, 1'b0}+:2];
        end
    endfunction

    // The azimuth interval crosses zero when phi - w or phi + w leaves the
    // 16-bit range. A window of half a turn or more takes every azimuth.
    function phi_wraps;
        input [15:0] phi;
        input [15:0] window;
        begin
            phi_wraps = (phi < window) || (phi > ~window);
        end
    endfunction

    function [ZB_W-1:0] z_extend;
        input [15:0] z;
        begin
            z_extend = {{2{z[15]}}, z};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1 : every inner and outer entry of slots B - 1 and B at once
    // ------------------------------------------------------------------------
    reg                r1_valid_q;
    reg  [        1:0] r1_kind_q;
    reg                r1_seed_prev_q;
    reg  [INDEX_W-1:0] r1_seed_index_q;
    reg  [        1:0] r1_cur_q;
    reg  [        1:0] r1_prev_q;
    reg  [        3:0] r1_cand_max_q;
    reg  [       31:0] r1_pair_window_q;
    reg  [       15:0] r1_seeds_q;
    reg  [    2*H-1:0] r1_inner_q;
    reg  [    2*H-1:0] r1_outer_q;

    wire [    2*H-1:0] match            [0:1];

    generate
        for (gk = 0; gk < 2; gk = gk + 1) begin : g_side
            wire [4*H*16-1:0] phi_bus;
            wire [4*H*16-1:0] z_bus;
            wire [ 4*H*2-1:0] tick_bus;
            wire [   4*H-1:0] valid_bus;
            wire              phi_all;
            wire              phi_wrap;
            wire [      15:0] phi_lo;
            wire [      15:0] phi_hi;
            wire [  ZB_W-1:0] z_lo;
            wire [  ZB_W-1:0] z_hi;

            if (gk == 0) begin : g_inner
                assign phi_bus   = win_in_phi;
                assign z_bus     = win_in_z;
                assign tick_bus  = win_in_tick;
                assign valid_bus = win_in_valid;
            end else begin : g_outer
                assign phi_bus   = win_out_phi;
                assign z_bus     = win_out_z;
                assign tick_bus  = win_out_tick;
                assign valid_bus = win_out_valid;
            end

            assign phi_all  = b_phi_all_q[gk];
            assign phi_wrap = b_phi_wrap_q[gk];
            assign phi_lo   = b_phi_lo_q[16*gk+:16];
            assign phi_hi   = b_phi_hi_q[16*gk+:16];
            assign z_lo     = b_z_lo_q[ZB_W*gk+:ZB_W];
            assign z_hi     = b_z_hi_q[ZB_W*gk+:ZB_W];

            for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
                wire [3:0] slot;
                wire       half_open;
                wire [3:0] time_ok_half;

                assign slot         = (gh == 1) ? cur_select_q : prev_select_q;
                assign half_open    = (gh == 1) || step_adjacent_q;
                assign time_ok_half = b_time_ok_q[4*gh+:4];

                for (ge = 0; ge < H; ge = ge + 1) begin : g_entry
                    wire [    15:0] phi;
                    wire [ZB_W-1:0] z;
                    wire [     1:0] tick;
                    wire            valid;
                    wire            phi_above;
                    wire            phi_below;
                    wire            phi_ok;
                    wire            z_ok;

                    assign phi = pick16(phi_bus, slot, ge);
                    assign z = z_extend(pick16(z_bus, slot, ge));
                    assign tick = pick2(tick_bus, slot, ge);
                    assign valid = pick1(valid_bus, slot, ge);

                    assign phi_above = (phi >= phi_lo);
                    assign phi_below = (phi <= phi_hi);
                    assign phi_ok    = phi_all || (phi_wrap ? (phi_above || phi_below) : (phi_above && phi_below));
                    assign z_ok = ($signed(z) >= $signed(z_lo)) && ($signed(z) <= $signed(z_hi));

                    assign match[gk][H*gh+ge] = valid && half_open && phi_ok && z_ok && time_ok_half[tick];
                end
            end
        end
    endgenerate

    // Slot select in front of the compare, from a one-hot slot
    function [15:0] pick16;
        input [4*H*16-1:0] bus;
        input [3:0] slot;
        input integer entry;
        integer k;
        begin
            pick16 = 16'd0;
            for (k = 0; k < 4; k = k + 1) begin
                pick16 = pick16 | (bus[16*(k*H+entry)+:16] & {16{slot[k]}});
            end
        end
    endfunction

    function [1:0] pick2;
        input [4*H*2-1:0] bus;
        input [3:0] slot;
        input integer entry;
        integer k;
        begin
            pick2 = 2'd0;
            for (k = 0; k < 4; k = k + 1) begin
                pick2 = pick2 | (bus[2*(k*H+entry)+:2] & {2{slot[k]}});
            end
        end
    endfunction

    function pick1;
        input [4*H-1:0] bus;
        input [3:0] slot;
        input integer entry;
        integer k;
        begin
            pick1 = 1'b0;
            for (k = 0; k < 4; k = k + 1) begin
                pick1 = pick1 | (bus[k*H+entry] & slot[k]);
            end
        end
    endfunction

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            r1_valid_q <= 1'b0;
        end else begin
            r1_valid_q <= issue;
        end
    end

    always @(posedge clk) begin
        r1_kind_q <= issue_kind;
        r1_seed_prev_q <= (state_q == SCAN_PREV);
        r1_seed_index_q <= seed_index_q;
        r1_cur_q <= issue_cur;
        r1_prev_q <= issue_prev;
        r1_cand_max_q <= !idle ? cand_max_q : (cfg_cand_max == 4'd0) ? 4'd1 : cfg_cand_max;
        r1_pair_window_q <= {cfg_wz_pair, cfg_wp_pair};
        r1_seeds_q      <= {{(16 - FILL_W) {1'b0}}, seeds_prev_q} + {{(16 - FILL_W) {1'b0}}, seeds_cur_q};
        r1_inner_q <= match[0];
        r1_outer_q <= match[1];
    end

    // ------------------------------------------------------------------------
    // Stage 2 : exactly-once mask, match counts and candidates of the seed
    // ------------------------------------------------------------------------
    // A seed in B - 1 pairs an inner hit of B - 1 only with an outer hit of
    // B. Inner hits of B - 1 that find no such outer hit are removed here, so
    // every inner hit left yields at least one pair in the enumerator.
    reg                r2_valid_q;
    reg  [        1:0] r2_kind_q;
    reg                r2_seed_prev_q;
    reg  [INDEX_W-1:0] r2_seed_index_q;
    reg  [        1:0] r2_cur_q;
    reg  [        1:0] r2_prev_q;
    reg  [       15:0] r2_seeds_q;
    reg  [    2*H-1:0] r2_inner_q;
    reg  [    2*H-1:0] r2_outer_q;
    reg  [    2*H-1:0] r2_first_outer_q;
    reg  [ FILL_W-1:0] r2_inner_prev_q;
    reg  [ FILL_W-1:0] r2_inner_cur_q;
    reg  [ FILL_W-1:0] r2_outer_prev_q;
    reg  [ FILL_W-1:0] r2_outer_cur_q;
    reg  [        3:0] r2_count_q;

    wire [    2*H-1:0] cur_half;
    wire [    2*H-1:0] inner_kept;
    wire [    2*H-1:0] first_outer;
    wire [ FILL_W-1:0] inner_prev_count;
    wire [ FILL_W-1:0] inner_cur_count;
    wire [ FILL_W-1:0] outer_prev_count;
    wire [ FILL_W-1:0] outer_cur_count;
    wire [   FILL_W:0] outer_all_count;
    wire [        3:0] inner_prev_low;
    wire [        3:0] inner_cur_low;
    wire [        3:0] outer_all_low;
    wire [        3:0] outer_cur_low;
    wire [        3:0] outer_prev_side;
    wire [        8:0] pairs_low;
    wire [        3:0] pairs_capped;

    assign cur_half = {{H{1'b1}}, {H{1'b0}}};
    assign inner_kept  = (r1_seed_prev_q && !(|r1_outer_q[2*H-1:H])) ? (r1_inner_q & cur_half) : r1_inner_q;
    assign first_outer = (r1_seed_prev_q && (|inner_kept[H-1:0])) ? (r1_outer_q & cur_half) : r1_outer_q;

    ahs_tf_popcount #(
        .N(H)
    ) u_count_inner_prev (
        .bits (r1_inner_q[H-1:0]),
        .count(inner_prev_count)
    );

    ahs_tf_popcount #(
        .N(H)
    ) u_count_inner_cur (
        .bits (r1_inner_q[2*H-1:H]),
        .count(inner_cur_count)
    );

    ahs_tf_popcount #(
        .N(H)
    ) u_count_outer_prev (
        .bits (r1_outer_q[H-1:0]),
        .count(outer_prev_count)
    );

    ahs_tf_popcount #(
        .N(H)
    ) u_count_outer_cur (
        .bits (r1_outer_q[2*H-1:H]),
        .count(outer_cur_count)
    );

    // Candidates of the seed, min(pairs, CAND_MAX). Every count is clamped to
    // 15 first, which leaves any product of 15 or more at 15 or more, so the
    // small products give the same minimum as the exact pair count.
    assign outer_all_count = {1'b0, outer_prev_count} + {1'b0, outer_cur_count};
    assign inner_prev_low = clamp15({1'b0, inner_prev_count});
    assign inner_cur_low = clamp15({1'b0, inner_cur_count});
    assign outer_all_low = clamp15(outer_all_count);
    assign outer_cur_low = clamp15({1'b0, outer_cur_count});
    assign outer_prev_side = r1_seed_prev_q ? outer_cur_low : outer_all_low;
    assign pairs_low = {1'b0, product8(
        inner_cur_low, outer_all_low
    )} + {1'b0, product8(
        inner_prev_low, outer_prev_side
    )};
    assign pairs_capped = (pairs_low > {5'd0, r1_cand_max_q}) ? r1_cand_max_q : pairs_low[3:0];

    function [7:0] product8;
        input [3:0] a;
        input [3:0] b;
        begin
            product8 = {4'd0, a} * {4'd0, b};
        end
    endfunction

    function [3:0] clamp15;
        input [FILL_W:0] count;
        begin
            clamp15 = (count > 15) ? 4'd15 : count[3:0];
        end
    endfunction

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            r2_valid_q <= 1'b0;
        end else begin
            r2_valid_q <= r1_valid_q;
        end
    end

    always @(posedge clk) begin
        r2_kind_q       <= r1_kind_q;
        r2_seed_prev_q  <= r1_seed_prev_q;
        r2_seed_index_q <= r1_seed_index_q;
        r2_cur_q        <= r1_cur_q;
        r2_prev_q       <= r1_prev_q;
        r2_seeds_q      <= r1_seeds_q;
        r2_inner_q      <= inner_kept;
        r2_outer_q      <= r1_outer_q;

        // A header record carries the pair windows in the low bits of its
        // vectors
        if (r1_kind_q == AHS_TF_KIND_HEADER) begin
            r2_inner_q       <= {2 * H{1'b0}};
            r2_inner_q[15:0] <= r1_pair_window_q[15:0];
            r2_outer_q       <= {2 * H{1'b0}};
            r2_outer_q[15:0] <= r1_pair_window_q[31:16];
        end
        r2_first_outer_q <= first_outer;
        r2_inner_prev_q  <= inner_prev_count;
        r2_inner_cur_q   <= inner_cur_count;
        r2_outer_prev_q  <= outer_prev_count;
        r2_outer_cur_q   <= outer_cur_count;
        r2_count_q       <= (r1_kind_q == AHS_TF_KIND_HEADER) ? r1_cand_max_q : pairs_capped;
    end

    // ------------------------------------------------------------------------
    // Record FIFO
    // ------------------------------------------------------------------------
    // A seed without a pair leaves the pipeline here and costs the
    // enumerator no clock. A record that finds the FIFO empty goes straight
    // to the enumerator.
    reg  [FIFO_AW-1:0] fifo_wr_q;
    reg  [FIFO_AW-1:0] fifo_rd_q;
    reg  [  FIFO_AW:0] fifo_used_q;

    wire [  REC_W-1:0] push_record;
    wire [  REC_W-1:0] head_record;
    wire               fifo_empty;
    wire               fifo_write;
    wire               fifo_read;

    assign push = r2_valid_q && ((r2_kind_q != AHS_TF_KIND_TRACK) || (r2_count_q != 4'd0));
    assign drop = r2_valid_q && !push;

    assign push_record = {
        r2_kind_q,
        r2_cur_q,
        r2_prev_q,
        r2_seed_prev_q,
        r2_seed_index_q,
        r2_inner_q,
        r2_outer_q,
        r2_first_outer_q,
        r2_count_q,
        r2_inner_prev_q,
        r2_inner_cur_q,
        r2_outer_prev_q,
        r2_outer_cur_q,
        r2_seeds_q
    };

    assign fifo_empty = (fifo_used_q == {(FIFO_AW + 1) {1'b0}});
    assign bypass = push && fifo_empty && sr_pop;
    assign fifo_write = push && !bypass;
    assign fifo_read = sr_pop && !fifo_empty;

    ahs_dc_ram #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(REC_W)
    ) u_records (
        .wr_clk (clk),
        .wr_en  (fifo_write),
        .wr_addr(fifo_wr_q),
        .wr_data(push_record),
        .rd_addr(fifo_rd_q),
        .rd_data(head_record)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fifo_wr_q   <= {FIFO_AW{1'b0}};
            fifo_rd_q   <= {FIFO_AW{1'b0}};
            fifo_used_q <= {(FIFO_AW + 1) {1'b0}};
        end else begin
            if (fifo_write) begin
                fifo_wr_q <= fifo_wr_q + 1'b1;
            end
            if (fifo_read) begin
                fifo_rd_q <= fifo_rd_q + 1'b1;
            end
            fifo_used_q <= fifo_used_q + {{FIFO_AW{1'b0}}, fifo_write} - {{FIFO_AW{1'b0}}, fifo_read};
        end
    end

    assign sr_valid = !fifo_empty || push;
    assign {sr_kind, sr_cur_slot, sr_prev_slot, sr_seed_prev, sr_seed_index, sr_inner, sr_outer, sr_first_outer,
            sr_count, sr_inner_prev_count, sr_inner_cur_count, sr_outer_prev_count, sr_outer_cur_count,
            sr_seeds} = fifo_empty ? push_record : head_record;

    assign scan_idle = idle && (reserved_q == {RESERVE_W{1'b0}});

endmodule
