// ============================================================================
// ahs_readout_seq.v : bucket close, barriers and read scheduling
// ============================================================================
// SLOTS is taken for a uniform parameter list, and the shared include holds
// the codes of every unit.
/* verilator lint_off UNUSEDPARAM */
module ahs_readout_seq #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire clk,
    input wire rst_n,
    input wire xing_clear,

    // time base
    input wire [31:0] tick,
    input wire        tick_valid,
    input wire        tick_jump,
    input wire        link_in_reset,
    input wire [ 9:0] cfg_lateness,

    // time and window to the extenders
    output wire [31:0] ref_time,
    output wire        time_valid,
    output wire [29:0] seq_base,
    output wire [29:0] close_seq,
    output wire [29:0] read_seq,
    output wire [29:0] window_end,

    // run markers
    input  wire [   LINKS-1:0] mk_valid,
    input  wire [ LINKS*2-1:0] mk_cmd,
    input  wire [LINKS*32-1:0] mk_offset,
    output wire                mk_release,
    output wire                barrier_toggle,

    // tokens to the routers
    output wire             tok_valid,
    output wire [      1:0] tok_kind,
    output wire [     29:0] tok_seq,
    input  wire [BANKS-1:0] tok_ready,

    // store results
    input wire [   BANKS-1:0] close_valid,
    input wire [BANKS*30-1:0] close_seq_in,
    input wire [   BANKS-1:0] probe_valid,
    input wire [   BANKS-1:0] newest_valid,
    input wire [BANKS*30-1:0] newest_seq,
    input wire [   BANKS-1:0] occupied,

    // read commands
    output wire               rd_cmd_valid,
    output wire [       29:0] rd_cmd_seq,
    input  wire [  BANKS-1:0] rd_cmd_ready,
    input  wire [  BANKS-1:0] rd_count_valid,
    input  wire [BANKS*7-1:0] rd_count,
    input  wire [  BANKS-1:0] rd_lost,
    input  wire [  BANKS-1:0] rd_done,

    // slice descriptors to the packer
    output wire               desc_valid,
    output wire [       29:0] desc_seq,
    output wire [       29:0] desc_bucket,
    output wire [        7:0] desc_epoch,
    output wire [       31:0] desc_skipped,
    output wire [BANKS*7-1:0] desc_count,
    output wire               desc_lost,
    input  wire               desc_ready,

    // status
    output wire       running,
    output wire       flushing,
    output wire       barrier_busy,
    output wire [7:0] epoch
);

    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Sizes and codes
    // ------------------------------------------------------------------------
    localparam FILL_W = $clog2(BUCKETS) + 1;
    localparam SCAN_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam SETTLE_W = 3;

    localparam integer FLUSH_MAX_I = BUCKETS - 1;
    localparam [FILL_W-1:0] FLUSH_MAX = FLUSH_MAX_I[FILL_W-1:0];
    localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd5;
    localparam integer SCAN_LAST_I = BANKS - 1;
    localparam [SCAN_W-1:0] SCAN_LAST = SCAN_LAST_I[SCAN_W-1:0];

    localparam STATE_W = 5;
    localparam [STATE_W-1:0] ST_IDLE = 5'd0;
    localparam [STATE_W-1:0] ST_RUN = 5'd1;
    localparam [STATE_W-1:0] ST_SKIP_WAIT = 5'd2;
    localparam [STATE_W-1:0] ST_SKIP_CHECK = 5'd3;
    localparam [STATE_W-1:0] ST_SKIP_LOAD = 5'd4;
    localparam [STATE_W-1:0] ST_SKIP_RESULT = 5'd5;
    localparam [STATE_W-1:0] ST_SKIP_DECIDE = 5'd6;
    localparam [STATE_W-1:0] ST_SKIP_UNDO = 5'd7;
    localparam [STATE_W-1:0] ST_FLUSH_PROBE = 5'd8;
    localparam [STATE_W-1:0] ST_FLUSH_RESULT = 5'd9;
    localparam [STATE_W-1:0] ST_FLUSH_SCAN = 5'd10;
    localparam [STATE_W-1:0] ST_FLUSH_COUNT = 5'd11;
    localparam [STATE_W-1:0] ST_FLUSH_CLOSE = 5'd12;
    localparam [STATE_W-1:0] ST_FLUSH_EMPTY = 5'd13;
    localparam [STATE_W-1:0] ST_EPOCH = 5'd14;
    localparam [STATE_W-1:0] ST_ADOPT = 5'd15;
    localparam [STATE_W-1:0] ST_SETTLE = 5'd16;
    localparam [STATE_W-1:0] ST_LOAD = 5'd17;
    localparam [STATE_W-1:0] ST_RELEASE = 5'd18;

    localparam FLUSH_W = 2;
    localparam [1:0] FLUSH_TS = 2'd0;
    localparam [1:0] FLUSH_DRAIN = 2'd1;
    localparam [1:0] FLUSH_LINK = 2'd2;

    // Link 0 speaks for the barrier, because every link stops at a marker of
    // the same command. Closes are tracked by count per store, so the close
    // numbers the stores report are only checked by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_inputs = ^{mk_cmd[LINKS*AHS_CMD_W-1:AHS_CMD_W], mk_offset[LINKS*32-1:32], close_seq_in};

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg  [    STATE_W-1:0] state_q;
    reg                    running_q;
    reg                    fresh_q;
    reg                    link_reset_pending_q;

    reg  [  AHS_SEQ_W-1:0] close_q;
    reg                    close_cool_q;

    reg                    tok_request_q;
    reg  [  AHS_TOK_W-1:0] tok_kind_q;
    reg  [  AHS_SEQ_W-1:0] tok_seq_q;

    reg  [  AHS_CMD_W-1:0] barrier_cmd_q;
    reg  [           31:0] barrier_offset_q;
    reg                    barrier_active_q;
    reg                    barrier_link_reset_q;
    reg                    release_q;
    reg                    release_cool_q;
    reg                    toggle_q;
    reg  [   SETTLE_W-1:0] settle_q;

    reg  [    FLUSH_W-1:0] flush_mode_q;
    reg                    flush_any_q;
    reg                    flush_more_q;
    reg                    flush_empty_q;
    reg  [  AHS_SEQ_W-1:0] flush_last_q;
    reg  [     FILL_W-1:0] flush_left_q;
    reg  [     SCAN_W-1:0] scan_q;

    reg  [  AHS_SEQ_W-1:0] skip_target_q;
    reg  [  AHS_SEQ_W-1:0] skip_lead_q;

    reg  [      BANKS-1:0] probe_done_q;
    reg  [      BANKS-1:0] probe_occupied_q;
    reg  [      BANKS-1:0] probe_ahead_q;
    reg  [  AHS_SEQ_W-1:0] probe_newest_q       [0:BANKS-1];

    // ------------------------------------------------------------------------
    // Time and read side
    // ------------------------------------------------------------------------
    wire                   tick_steady;
    wire                   offset_stale;
    wire [  AHS_SEQ_W-1:0] close_target;
    wire [  AHS_SEQ_W-1:0] target_lead;
    wire                   target_ahead;
    wire [  AHS_SEQ_W-1:0] ahead_target;
    wire                   epoch_young;
    wire [  AHS_SEQ_W-1:0] target_base;
    wire                   epoch_room;
    wire [  AHS_SEQ_W-1:0] slice_base;
    wire [AHS_EPOCH_W-1:0] slice_epoch;
    wire                   ring_full;
    wire                   ring_empty;
    wire                   read_busy;
    wire                   rd_issue;

    // ------------------------------------------------------------------------
    // Conditions
    // ------------------------------------------------------------------------
    wire                   tok_ready_all;
    wire                   tok_idle;
    wire                   time_ok;
    wire                   release_block;
    wire                   barrier_seen;
    wire                   link_cancel;
    wire [  AHS_SEQ_W-1:0] scan_lead;
    wire [  AHS_SEQ_W-1:0] flush_lead;

    // Observed by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    wire                   flush_count;
    /* verilator lint_on UNUSEDSIGNAL */

    wire [  AHS_SEQ_W-1:0] start_fresh;
    wire [  AHS_SEQ_W-1:0] start_seq;
    wire                   start_moves;
    wire                   probe_all;
    wire                   skip_ok;

    assign tok_ready_all = &tok_ready;
    assign tok_idle      = !tok_request_q;
    assign time_ok       = time_valid && tick_steady;
    assign release_block = release_q || release_cool_q;
    assign barrier_seen  = (&mk_valid) && !link_in_reset && !release_block;
    assign scan_lead     = probe_newest_q[scan_q] - flush_last_q;
    assign flush_lead    = flush_last_q - close_q;
    assign flush_count   = (state_q == ST_FLUSH_COUNT);
    assign probe_all     = &probe_done_q;
    assign skip_ok       = !(|probe_occupied_q) && !(|probe_ahead_q);

    // Straight after a sort-domain reset C is loaded rather than compared.
    // While R < L the close target lies below the epoch start, and the
    // start itself is taken. The flag and that start come from the stage of
    // the close target. Otherwise C moves only to the target that was found
    // ahead of it.
    assign start_moves   = (barrier_cmd_q == AHS_CMD_RUN_START) && !running_q;
    assign start_fresh   = epoch_young ? target_base : close_target;
    assign start_seq     = fresh_q ? start_fresh : (target_ahead ? ahead_target : close_q);

    // A link-domain reset cancels the barrier in progress
    assign link_cancel   = barrier_link_reset_q || link_in_reset;

    // ------------------------------------------------------------------------
    // Tokens
    // ------------------------------------------------------------------------
    // Closes go out directly from the pointer, other tokens from the request
    // register. A close is never wanted while a request is waiting.
    wire time_close_want;
    wire flush_close_want;
    wire close_want;
    wire close_fire;
    wire request_fire;

    assign time_close_want = (state_q == ST_RUN) && time_ok && target_ahead && !close_cool_q &&
        !ring_full && tok_idle;

    assign flush_close_want = (state_q == ST_FLUSH_CLOSE) && flush_more_q && !ring_full && tok_idle;
    assign close_want = time_close_want || flush_close_want;
    assign close_fire = close_want && tok_ready_all;
    assign request_fire = tok_request_q && tok_ready_all;

    assign tok_valid = close_fire || request_fire;
    assign tok_kind = tok_request_q ? tok_kind_q : AHS_TOK_CLOSE;
    assign tok_seq = tok_request_q ? tok_seq_q : close_q;

    // ------------------------------------------------------------------------
    // Pointer loads
    // ------------------------------------------------------------------------
    wire                 follow_on;
    wire                 follow_now;
    wire                 start_load;
    wire                 skip_commit;
    wire                 ring_load;
    wire [AHS_SEQ_W-1:0] ring_load_seq;

    assign follow_on     = (state_q == ST_IDLE) && !fresh_q && !offset_stale && tick_steady;
    assign follow_now    = follow_on && target_ahead && !close_cool_q && ring_empty;
    assign start_load    = (state_q == ST_LOAD) && tok_idle && start_moves;
    assign skip_commit   = (state_q == ST_SKIP_DECIDE) && skip_ok;
    assign ring_load     = follow_now || start_load || skip_commit;
    assign ring_load_seq = skip_commit ? skip_target_q : start_seq;

    // ------------------------------------------------------------------------
    // Reference time, close target and epoch starts
    // ------------------------------------------------------------------------
    wire epoch_step;
    wire run_adopt;

    assign epoch_step = (state_q == ST_EPOCH) && !close_cool_q && epoch_room;
    assign run_adopt  = (state_q == ST_ADOPT);

    ahs_seq_time u_time (
        .clk           (clk),
        .rst_n         (rst_n),
        .tick          (tick),
        .tick_valid    (tick_valid),
        .tick_jump     (tick_jump),
        .link_in_reset (link_in_reset),
        .cfg_lateness  (cfg_lateness),
        .close_seq     (close_q),
        .read_seq      (read_seq),
        .ring_empty    (ring_empty),
        .ring_load     (ring_load),
        .epoch_start   (epoch_step),
        .run_adopt     (run_adopt),
        .barrier_offset(barrier_offset_q),
        .slice_issue   (rd_issue),
        .ref_time      (ref_time),
        .time_valid    (time_valid),
        .tick_steady   (tick_steady),
        .offset_stale  (offset_stale),
        .close_target  (close_target),
        .target_lead   (target_lead),
        .target_ahead  (target_ahead),
        .ahead_target  (ahead_target),
        .epoch_young   (epoch_young),
        .target_base   (target_base),
        .seq_base      (seq_base),
        .epoch         (epoch),
        .epoch_room    (epoch_room),
        .slice_base    (slice_base),
        .slice_epoch   (slice_epoch)
    );

    // ------------------------------------------------------------------------
    // Close pointer
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_q      <= {AHS_SEQ_W{1'b0}};
            close_cool_q <= 1'b0;
        end else begin
            close_cool_q <= close_fire || ring_load;

            if (ring_load) begin
                close_q <= ring_load_seq;
            end else if (close_fire) begin
                close_q <= close_q + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read pointer, read commands and descriptors
    // ------------------------------------------------------------------------
    ahs_seq_read #(
        .BANKS  (BANKS),
        .BUCKETS(BUCKETS)
    ) u_read (
        .clk           (clk),
        .rst_n         (rst_n),
        .close_fire    (close_fire),
        .ring_load     (ring_load),
        .ring_load_seq (ring_load_seq),
        .skip_commit   (skip_commit),
        .skip_count    (skip_lead_q),
        .read_seq      (read_seq),
        .window_end    (window_end),
        .ring_full     (ring_full),
        .ring_empty    (ring_empty),
        .read_busy     (read_busy),
        .slice_base    (slice_base),
        .slice_epoch   (slice_epoch),
        .slice_issue   (rd_issue),
        .close_valid   (close_valid),
        .rd_cmd_valid  (rd_cmd_valid),
        .rd_cmd_seq    (rd_cmd_seq),
        .rd_cmd_ready  (rd_cmd_ready),
        .rd_count_valid(rd_count_valid),
        .rd_count      (rd_count),
        .rd_lost       (rd_lost),
        .rd_done       (rd_done),
        .desc_valid    (desc_valid),
        .desc_seq      (desc_seq),
        .desc_bucket   (desc_bucket),
        .desc_epoch    (desc_epoch),
        .desc_skipped  (desc_skipped),
        .desc_count    (desc_count),
        .desc_lost     (desc_lost),
        .desc_ready    (desc_ready)
    );

    // ------------------------------------------------------------------------
    // Probe results
    // ------------------------------------------------------------------------
    wire probe_clear;
    genvar g;

    assign probe_clear = tok_idle && ((state_q == ST_SKIP_LOAD) || (state_q == ST_FLUSH_PROBE));

    generate
        for (g = 0; g < BANKS; g = g + 1) begin : g_probe
            wire [AHS_SEQ_W-1:0] newest_lead;

            assign newest_lead = newest_seq[g*AHS_SEQ_W+:AHS_SEQ_W] - close_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    probe_done_q[g]     <= 1'b0;
                    probe_occupied_q[g] <= 1'b0;
                    probe_ahead_q[g]    <= 1'b0;
                    probe_newest_q[g]   <= {AHS_SEQ_W{1'b0}};
                end else if (probe_clear) begin
                    probe_done_q[g]     <= 1'b0;
                    probe_occupied_q[g] <= 1'b0;
                    probe_ahead_q[g]    <= 1'b0;
                end else if (probe_valid[g] && !probe_done_q[g]) begin
                    probe_done_q[g]     <= 1'b1;
                    probe_occupied_q[g] <= occupied[g];
                    probe_ahead_q[g]    <= newest_valid[g] && !newest_lead[AHS_SEQ_W-1];
                    probe_newest_q[g]   <= newest_seq[g*AHS_SEQ_W+:AHS_SEQ_W];
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state_q              <= ST_IDLE;
            running_q            <= 1'b0;
            fresh_q              <= 1'b1;
            link_reset_pending_q <= 1'b0;
            tok_request_q        <= 1'b0;
            tok_kind_q           <= AHS_TOK_LOAD;
            tok_seq_q            <= {AHS_SEQ_W{1'b0}};
            barrier_cmd_q        <= AHS_CMD_NONE;
            barrier_offset_q     <= 32'd0;
            barrier_active_q     <= 1'b0;
            barrier_link_reset_q <= 1'b0;
            release_q            <= 1'b0;
            release_cool_q       <= 1'b0;
            settle_q             <= {SETTLE_W{1'b0}};
            flush_mode_q         <= FLUSH_TS;
            flush_any_q          <= 1'b0;
            flush_more_q         <= 1'b0;
            flush_empty_q        <= 1'b0;
            flush_last_q         <= {AHS_SEQ_W{1'b0}};
            flush_left_q         <= {FILL_W{1'b0}};
            scan_q               <= {SCAN_W{1'b0}};
            skip_target_q        <= {AHS_SEQ_W{1'b0}};
            skip_lead_q          <= {AHS_SEQ_W{1'b0}};
        end else begin
            release_q      <= 1'b0;
            release_cool_q <= release_q;

            if (request_fire) begin
                tok_request_q <= 1'b0;
            end

            if (link_in_reset) begin
                link_reset_pending_q <= 1'b1;
                if (barrier_active_q) begin
                    barrier_link_reset_q <= 1'b1;
                end
            end

            case (state_q)

                // Idle and running
                ST_IDLE: begin
                    link_reset_pending_q <= 1'b0;
                    if (barrier_seen && tok_idle) begin
                        barrier_cmd_q        <= mk_cmd[AHS_CMD_W-1:0];
                        barrier_offset_q     <= mk_offset[31:0];
                        barrier_active_q     <= 1'b1;
                        barrier_link_reset_q <= 1'b0;
                        state_q              <= barrier_state(mk_cmd[AHS_CMD_W-1:0]);
                        flush_mode_q         <= barrier_flush(mk_cmd[AHS_CMD_W-1:0]);
                    end
                end

                ST_RUN: begin
                    if (link_reset_pending_q) begin
                        link_reset_pending_q <= 1'b0;
                        flush_mode_q         <= FLUSH_LINK;
                        state_q              <= ST_FLUSH_PROBE;
                    end else if (barrier_seen && tok_idle) begin
                        barrier_cmd_q        <= mk_cmd[AHS_CMD_W-1:0];
                        barrier_offset_q     <= mk_offset[31:0];
                        barrier_active_q     <= 1'b1;
                        barrier_link_reset_q <= 1'b0;
                        state_q              <= barrier_state(mk_cmd[AHS_CMD_W-1:0]);
                        flush_mode_q         <= barrier_flush(mk_cmd[AHS_CMD_W-1:0]);
                    end else if (ring_full && time_ok && target_ahead && !close_cool_q) begin
                        state_q <= ST_SKIP_WAIT;
                    end
                end

                // Full ring and skip. The routers take the new close pointer
                // before the probe, so a hit that races the probe is either
                // seen by it or dropped as late, and never stranded below C.
                ST_SKIP_WAIT: begin
                    if (link_reset_pending_q || barrier_seen || !time_ok) begin
                        state_q <= ST_RUN;
                    end else if (ring_empty) begin
                        skip_target_q <= close_target;
                        skip_lead_q   <= target_lead;
                        state_q       <= ST_SKIP_CHECK;
                    end
                end

                ST_SKIP_CHECK: begin
                    if (skip_lead_q[AHS_SEQ_W-1] || (skip_lead_q == {AHS_SEQ_W{1'b0}})) begin
                        state_q <= ST_RUN;
                    end else if (tok_idle) begin
                        tok_request_q <= 1'b1;
                        tok_kind_q    <= AHS_TOK_LOAD;
                        tok_seq_q     <= skip_target_q;
                        state_q       <= ST_SKIP_LOAD;
                    end
                end

                ST_SKIP_LOAD: begin
                    if (tok_idle) begin
                        tok_request_q <= 1'b1;
                        tok_kind_q    <= AHS_TOK_PROBE;
                        state_q       <= ST_SKIP_RESULT;
                    end
                end

                ST_SKIP_RESULT: begin
                    if (tok_idle && probe_all) begin
                        state_q <= ST_SKIP_DECIDE;
                    end
                end

                ST_SKIP_DECIDE: begin
                    if (skip_ok) begin
                        state_q <= ST_RUN;
                    end else begin
                        tok_request_q <= 1'b1;
                        tok_kind_q    <= AHS_TOK_LOAD;
                        tok_seq_q     <= close_q;
                        state_q       <= ST_SKIP_UNDO;
                    end
                end

                ST_SKIP_UNDO: begin
                    if (tok_idle) begin
                        state_q <= ST_RUN;
                    end
                end

                // Flush
                ST_FLUSH_PROBE: begin
                    if (tok_idle) begin
                        tok_request_q <= 1'b1;
                        tok_kind_q    <= AHS_TOK_PROBE;
                        flush_empty_q <= ring_empty;
                        state_q       <= ST_FLUSH_RESULT;
                    end
                end

                ST_FLUSH_RESULT: begin
                    if (tok_idle && probe_all) begin
                        flush_any_q <= 1'b0;
                        scan_q      <= {SCAN_W{1'b0}};
                        if (|probe_ahead_q) begin
                            state_q <= ST_FLUSH_SCAN;
                        end else if (flush_mode_q == FLUSH_TS) begin
                            state_q <= ST_EPOCH;
                        end else if (flush_empty_q) begin
                            if (flush_mode_q == FLUSH_DRAIN) begin
                                state_q <= ST_RELEASE;
                            end else begin
                                running_q <= 1'b0;
                                state_q   <= ST_IDLE;
                            end
                        end else begin
                            state_q <= ST_FLUSH_EMPTY;
                        end
                    end
                end

                ST_FLUSH_SCAN: begin
                    if (probe_ahead_q[scan_q] && (!flush_any_q || !scan_lead[AHS_SEQ_W-1])) begin
                        flush_last_q <= probe_newest_q[scan_q];
                        flush_any_q  <= 1'b1;
                    end
                    scan_q <= scan_q + 1'b1;
                    if (scan_q == SCAN_LAST) begin
                        state_q <= ST_FLUSH_COUNT;
                    end
                end

                // A flush never reaches past the ring, so the clamp only
                // bounds the counter
                ST_FLUSH_COUNT: begin
                    if (flush_lead[AHS_SEQ_W-1:FILL_W-1] != {(AHS_SEQ_W - FILL_W + 1) {1'b0}}) begin
                        flush_left_q <= FLUSH_MAX;
                    end else begin
                        flush_left_q <= flush_lead[FILL_W-1:0];
                    end
                    flush_more_q <= 1'b1;
                    state_q      <= ST_FLUSH_CLOSE;
                end

                ST_FLUSH_CLOSE: begin
                    if (close_fire) begin
                        if (flush_left_q == {FILL_W{1'b0}}) begin
                            flush_more_q <= 1'b0;
                        end else begin
                            flush_left_q <= flush_left_q - 1'b1;
                        end
                    end
                    if (!flush_more_q) begin
                        state_q <= (flush_mode_q == FLUSH_TS) ? ST_EPOCH : ST_FLUSH_EMPTY;
                    end
                end

                ST_FLUSH_EMPTY: begin
                    if (ring_empty && !read_busy) begin
                        state_q <= ST_FLUSH_PROBE;
                    end
                end

                // New epoch after a timestamp reset. C is then the start of
                // the epoch, so a later RUN_START compares against it.
                ST_EPOCH: begin
                    if (epoch_step) begin
                        fresh_q  <= 1'b0;
                        settle_q <= {SETTLE_W{1'b0}};
                        state_q  <= ST_SETTLE;
                    end
                end

                // Run start
                ST_ADOPT: begin
                    settle_q <= {SETTLE_W{1'b0}};
                    state_q  <= ST_SETTLE;
                end

                // New offset and base reach the close target
                ST_SETTLE: begin
                    if (settle_q != SETTLE_CYCLES) begin
                        settle_q <= settle_q + 1'b1;
                    end else if (tick_steady || (barrier_cmd_q != AHS_CMD_RUN_START)) begin
                        state_q <= ST_LOAD;
                    end
                end

                ST_LOAD: begin
                    if (tok_idle) begin
                        tok_request_q <= 1'b1;
                        tok_kind_q    <= AHS_TOK_LOAD;
                        tok_seq_q     <= start_moves ? start_seq : close_q;
                        if (start_moves) begin
                            fresh_q <= 1'b0;
                        end
                        state_q <= ST_RELEASE;
                    end
                end

                // Broadcasts are settled once the load has gone out and C
                // has been stable for a cycle. A barrier that met a
                // link-domain reset releases nothing, because its markers
                // were dropped and the heads may already hold the next
                // command's markers.
                ST_RELEASE: begin
                    if (tok_idle && !close_cool_q) begin
                        release_q        <= !link_cancel;
                        barrier_active_q <= 1'b0;
                        if (barrier_cmd_q == AHS_CMD_RUN_START) begin
                            running_q <= 1'b1;
                            state_q   <= ST_RUN;
                        end else if (barrier_cmd_q == AHS_CMD_DRAIN) begin
                            running_q <= 1'b0;
                            state_q   <= ST_IDLE;
                        end else begin
                            state_q <= running_q ? ST_RUN : ST_IDLE;
                        end
                    end
                end

                default: begin
                    state_q <= ST_IDLE;
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Barrier completion toggle
    // ------------------------------------------------------------------------
    // Crossing state: cleared with the other half of the toggle pair, never
    // by the sort-domain reset alone. A barrier that met a link-domain reset
    // completes without an edge, because that reset cancelled its command.
    wire toggle_now;

    assign toggle_now = (state_q == ST_RELEASE) && tok_idle && !close_cool_q &&
                        (barrier_cmd_q != AHS_CMD_NONE) && !barrier_link_reset_q && !link_in_reset;

    always @(posedge clk) begin
        if (xing_clear) begin
            toggle_q <= 1'b0;
        end else if (toggle_now) begin
            toggle_q <= !toggle_q;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign close_seq      = close_q;
    assign mk_release     = release_q;
    assign barrier_toggle = toggle_q;
    assign running        = running_q;
    assign flushing       = (state_q >= ST_FLUSH_PROBE) && (state_q <= ST_FLUSH_EMPTY);
    assign barrier_busy   = barrier_active_q;

    // ------------------------------------------------------------------------
    // Barrier dispatch
    // ------------------------------------------------------------------------
    function [STATE_W-1:0] barrier_state;
        input [AHS_CMD_W-1:0] cmd;
        begin
            case (cmd)
                AHS_CMD_RUN_START: barrier_state = ST_ADOPT;
                AHS_CMD_TS_RESET:  barrier_state = ST_FLUSH_PROBE;
                AHS_CMD_DRAIN:     barrier_state = ST_FLUSH_PROBE;
                default:           barrier_state = ST_RELEASE;
            endcase
        end
    endfunction

    function [FLUSH_W-1:0] barrier_flush;
        input [AHS_CMD_W-1:0] cmd;
        begin
            barrier_flush = (cmd == AHS_CMD_DRAIN) ? FLUSH_DRAIN : FLUSH_TS;
        end
    endfunction

endmodule
