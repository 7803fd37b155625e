// ============================================================================
// ahs_link_rx.v : link receiver, lock and frame parse
// ============================================================================
// LINK_ID only names the instance, and the shared include holds the codes of
// every unit, so unused parameters are waived for the header.
/* verilator lint_off UNUSEDPARAM */
module ahs_link_rx #(
    parameter LINK_ID = 0
) (
    input wire clk,
    input wire rst_n,

    // PHY parallel interface
    input wire [7:0] phy_data,
    input wire       phy_k,
    input wire       phy_code_err,
    input wire       phy_disp_err,

    // configuration
    input wire       cfg_enable,
    input wire [2:0] cfg_lock_frames,
    input wire [2:0] cfg_unlock_frames,
    input wire [3:0] cfg_sym_run,
    input wire       cfg_epoch_load,
    input wire       cfg_epoch_value,

    // run control
    input wire        run_active,
    input wire        run_cmd_req,
    input wire [ 1:0] run_cmd,
    input wire [31:0] run_offset,

    // crossing FIFO write side
    output wire        fifo_push,
    output wire [34:0] fifo_data,
    output wire        fifo_commit,
    output wire        fifo_rollback,
    input  wire        fifo_full,
    input  wire        fifo_hold,

    // status
    output wire [1:0] lock_state,
    output wire       epoch_expect,
    output wire       epoch_seen,

    // statistics events
    output wire       ev_frame_valid,
    output wire [2:0] ev_frame_outcome,
    output wire [4:0] ev_frame_hits,
    output wire       ev_symbol_err,
    output wire       ev_crc_frame,
    output wire       ev_jump,
    output wire       ev_lock_loss
);

    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // verilog_format: off
    localparam               PARSE_W        = 3;
    localparam [PARSE_W-1:0] PARSE_IDLE     = 3'd0;
    localparam [PARSE_W-1:0] PARSE_COUNT    = 3'd1;
    localparam [PARSE_W-1:0] PARSE_HITS     = 3'd2;
    localparam [PARSE_W-1:0] PARSE_CRC_HIGH = 3'd3;
    localparam [PARSE_W-1:0] PARSE_CRC_LOW  = 3'd4;
    // verilog_format: on

    // verilog_format: off
    localparam                       COUNTER_W     = 8;
    localparam                       HIT_BYTE_W    = 2;
    localparam [HIT_BYTE_W-1:0]      HIT_LAST_BYTE = 2'd3;
    localparam [AHS_HIT_COUNT_W-1:0] HITS_MAX      = AHS_MAX_FRAME_HITS;
    localparam                       LOCK_RUN_W    = 3;
    localparam                       SYMBOL_RUN_W  = 4;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Input registers
    // ------------------------------------------------------------------------
    // The run state and command request are registered alongside the PHY
    // byte, so a comma seen in the parse stage at the edge where the
    // request arrives already belongs to the new run state.
    reg [           7:0] byte_q;
    reg                  k_q;
    reg                  error_q;
    reg                  run_q;
    reg                  command_q;
    reg [ AHS_CMD_W-1:0] command_code_q;
    reg [AHS_TIME_W-1:0] command_offset_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            byte_q           <= 8'd0;
            k_q              <= 1'b0;
            error_q          <= 1'b0;
            run_q            <= 1'b0;
            command_q        <= 1'b0;
            command_code_q   <= AHS_CMD_NONE;
            command_offset_q <= {AHS_TIME_W{1'b0}};
        end else begin
            byte_q           <= phy_data;
            k_q              <= phy_k;
            error_q          <= phy_code_err | phy_disp_err;
            run_q            <= run_active;
            command_q        <= run_cmd_req;
            command_code_q   <= run_cmd;
            command_offset_q <= run_offset;
        end
    end

    // ------------------------------------------------------------------------
    // Lock settings, clamped
    // ------------------------------------------------------------------------
    wire [  LOCK_RUN_W-1:0] lock_frames;
    wire [  LOCK_RUN_W-1:0] unlock_frames;
    wire [SYMBOL_RUN_W-1:0] symbol_limit;

    assign lock_frames   = (cfg_lock_frames == 3'd0) ? 3'd1 :
                           (cfg_lock_frames > 3'd4) ? 3'd4 : cfg_lock_frames;
    assign unlock_frames = (cfg_unlock_frames == 3'd0) ? 3'd1 : cfg_unlock_frames;
    assign symbol_limit = (cfg_sym_run == 4'd0) ? 4'd1 : cfg_sym_run;

    // ------------------------------------------------------------------------
    // Registered state
    // ------------------------------------------------------------------------
    reg [     AHS_LOCK_W-1:0] lock_q;
    reg [        PARSE_W-1:0] parse_q;
    reg                       prev_comma_q;
    reg                       comma_run_q;
    reg [   SYMBOL_RUN_W-1:0] symbol_run_q;
    reg [     LOCK_RUN_W-1:0] good_run_q;
    reg [     LOCK_RUN_W-1:0] bad_run_q;
    reg [      COUNTER_W-1:0] expect_counter_q;

    reg [      COUNTER_W-1:0] frame_counter_q;
    reg                       frame_locked_q;
    reg                       frame_run_q;
    reg                       frame_epoch_q;
    reg                       frame_old_q;
    reg                       frame_doomed_q;
    reg                       frame_pushed_q;
    reg [AHS_HIT_COUNT_W-1:0] hits_total_q;
    reg [AHS_HIT_COUNT_W-1:0] hits_done_q;
    reg [     HIT_BYTE_W-1:0] hit_byte_q;
    reg [               23:0] hit_head_q;
    reg [               15:0] crc_q;

    reg                       epoch_q;
    reg                       seen_q;

    reg                       mark_valid_q;
    reg [      AHS_CMD_W-1:0] mark_cmd_q;
    reg [     AHS_TIME_W-1:0] mark_offset_q;
    reg                       defer_q;
    reg                       defer_write_q;
    reg                       defer_toggle_q;
    reg [      AHS_CMD_W-1:0] defer_cmd_q;
    reg [     AHS_TIME_W-1:0] defer_offset_q;

    // ------------------------------------------------------------------------
    // CRC-16-CCITT, one byte, most significant bit first
    // ------------------------------------------------------------------------
    function [15:0] crc_byte;
        input [15:0] crc_in;
        input [7:0] data;
        integer        bit_index;
        reg     [15:0] crc;
        begin
            crc = crc_in;
            for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
                crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ data[bit_index]) ? AHS_CRC_POLY : 16'h0000);
            end
            crc_byte = crc;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Byte classes and frame position
    // ------------------------------------------------------------------------
    wire byte_comma;
    wire byte_clean;

    assign byte_comma = k_q & ~error_q & (byte_q == AHS_K28_5);
    assign byte_clean = ~k_q & ~error_q;

    // A non-K byte right after a comma starts a frame, also when it carries
    // a symbol error, so the damaged frame is delimited and counted.
    wire frame_start;
    wire frame_open;
    wire frame_byte;

    assign frame_start = cfg_enable & (parse_q == PARSE_IDLE) & prev_comma_q & ~k_q;
    assign frame_open  = cfg_enable & (parse_q != PARSE_IDLE);
    assign frame_byte  = frame_start | frame_open;

    wire in_count;
    wire in_hits;
    wire in_crc_low;

    assign in_count   = frame_open & (parse_q == PARSE_COUNT);
    assign in_hits    = frame_open & (parse_q == PARSE_HITS);
    assign in_crc_low = frame_open & (parse_q == PARSE_CRC_LOW);

    wire [AHS_HIT_COUNT_W-1:0] count_field;
    wire                       count_bad;
    wire                       count_zero;

    assign count_field = byte_q[AHS_HIT_COUNT_W-1:0];
    assign count_bad   = (byte_q[6:5] != 2'b00) | (count_field > HITS_MAX);
    assign count_zero  = (count_field == {AHS_HIT_COUNT_W{1'b0}});

    wire hit_done;
    wire last_hit;

    assign hit_done = in_hits & byte_clean & (hit_byte_q == HIT_LAST_BYTE);
    assign last_hit = hit_done & (hits_done_q + 1'b1 == hits_total_q);

    wire [15:0] crc_next;

    assign crc_next = crc_byte(frame_start ? AHS_CRC_INIT : crc_q, byte_q);

    // frame view, including a frame that starts at this byte
    wire                       frame_locked_now;
    wire                       frame_run_now;
    wire                       candidate;
    wire [AHS_HIT_COUNT_W-1:0] hits_now;

    assign frame_locked_now = frame_start ? (lock_q == AHS_LOCK_LOCKED) : frame_locked_q;
    assign frame_run_now    = frame_start ? comma_run_q : frame_run_q;
    assign candidate        = frame_locked_now & frame_run_now;
    assign hits_now         = frame_start ? {AHS_HIT_COUNT_W{1'b0}} : hits_done_q;

    // ------------------------------------------------------------------------
    // Frame end and outcome
    // ------------------------------------------------------------------------
    wire symbol_error;
    wire symbol_run_full;
    wire symbol_run_lost;

    assign symbol_error    = cfg_enable & error_q;
    assign symbol_run_full = ({1'b0, symbol_run_q} + 1'b1 >= {1'b0, symbol_limit});
    assign symbol_run_lost = symbol_error & symbol_run_full & (lock_q == AHS_LOCK_LOCKED);

    wire code_end;
    wire normal_end;
    wire frame_end;
    wire crc_ok;

    assign code_end   = frame_byte & (error_q | k_q | (in_count & count_bad));
    assign normal_end = in_crc_low & byte_clean;
    assign frame_end  = code_end | normal_end;
    assign crc_ok     = (crc_next == 16'h0000);

    wire doomed_now;

    assign doomed_now = frame_doomed_q | fifo_hold;

    reg [AHS_FRAME_W-1:0] outcome;
    always @(*) begin
        if (code_end) begin
            outcome = AHS_FRAME_CODE;
        end else if (!crc_ok) begin
            outcome = AHS_FRAME_CRC;
        end else if (!frame_locked_q) begin
            outcome = AHS_FRAME_SYNC;
        end else if (frame_run_q && doomed_now) begin
            outcome = AHS_FRAME_FIFO_OVF;
        end else begin
            outcome = AHS_FRAME_GOOD;
        end
    end

    wire end_good;
    wire end_intact;
    wire end_bad;
    wire end_jump;

    assign end_good   = frame_end & (outcome == AHS_FRAME_GOOD);
    assign end_intact = frame_end & ((outcome == AHS_FRAME_GOOD) | (outcome == AHS_FRAME_SYNC));
    assign end_bad    = frame_end & ((outcome == AHS_FRAME_CODE) | (outcome == AHS_FRAME_CRC));
    assign end_jump   = end_good & (frame_counter_q != expect_counter_q);

    // frame cut short by disabling the link
    wire frame_abort;

    assign frame_abort = ~cfg_enable & (parse_q != PARSE_IDLE);

    // ------------------------------------------------------------------------
    // Lock state machine
    // ------------------------------------------------------------------------
    reg [AHS_LOCK_W-1:0] lock_d;
    reg [LOCK_RUN_W-1:0] good_run_d;
    reg [LOCK_RUN_W-1:0] bad_run_d;
    reg                  lock_lost;

    always @(*) begin
        lock_d     = lock_q;
        good_run_d = good_run_q;
        bad_run_d  = bad_run_q;
        lock_lost  = 1'b0;

        if (!cfg_enable) begin
            lock_d = AHS_LOCK_HUNT;
        end else if (symbol_run_lost) begin
            lock_d    = AHS_LOCK_HUNT;
            lock_lost = 1'b1;
        end else begin
            if (frame_start && (lock_q == AHS_LOCK_HUNT)) begin
                lock_d     = AHS_LOCK_VERIFY;
                good_run_d = {LOCK_RUN_W{1'b0}};
            end
            if (frame_end) begin
                if (frame_locked_now) begin
                    if (end_bad) begin
                        if (bad_run_q + 1'b1 >= unlock_frames) begin
                            lock_d    = AHS_LOCK_HUNT;
                            lock_lost = 1'b1;
                        end else begin
                            bad_run_d = bad_run_q + 1'b1;
                        end
                    end else begin
                        bad_run_d = {LOCK_RUN_W{1'b0}};
                    end
                end else if (end_bad) begin
                    lock_d = AHS_LOCK_HUNT;
                end else if (good_run_q + 1'b1 < lock_frames) begin
                    good_run_d = good_run_q + 1'b1;
                end else begin
                    lock_d    = AHS_LOCK_LOCKED;
                    bad_run_d = {LOCK_RUN_W{1'b0}};
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Parse state
    // ------------------------------------------------------------------------
    reg [PARSE_W-1:0] parse_d;

    always @(*) begin
        parse_d = parse_q;
        if (!cfg_enable || frame_end) begin
            parse_d = PARSE_IDLE;
        end else if (frame_start) begin
            parse_d = PARSE_COUNT;
        end else begin
            case (parse_q)
                PARSE_COUNT:    parse_d = count_zero ? PARSE_CRC_HIGH : PARSE_HITS;
                PARSE_HITS:     parse_d = last_hit ? PARSE_CRC_HIGH : PARSE_HITS;
                PARSE_CRC_HIGH: parse_d = PARSE_CRC_LOW;
                default:        parse_d = parse_q;
            endcase
        end
    end

    wire frame_open_next;

    assign frame_open_next = (parse_d != PARSE_IDLE);

    // ------------------------------------------------------------------------
    // Run markers
    // ------------------------------------------------------------------------
    // A request that arrives while a frame is open, or as one starts, belongs
    // after that frame and is deferred to its end. At the boundary the epoch
    // toggles for a TS_RESET and the marker waits for room in the FIFO.
    // While the sort domain is in reset the marker write is dropped, but the
    // boundary and its epoch toggle still happen.
    wire                  any_command;
    wire [ AHS_CMD_W-1:0] marker_cmd;
    wire [AHS_TIME_W-1:0] marker_offset;
    wire                  marker_write;
    wire                  marker_toggle;
    wire                  boundary;

    assign any_command   = command_q | defer_q;
    assign marker_cmd    = command_q ? command_code_q : defer_cmd_q;
    assign marker_offset = command_q ? command_offset_q : defer_offset_q;
    assign marker_write  = (command_q | defer_write_q) & ~fifo_hold;
    assign marker_toggle = defer_toggle_q | (command_q & (command_code_q == AHS_CMD_TS_RESET));
    assign boundary      = any_command & ~frame_open_next;

    // After a hold the sort side expects the resynchronizing marker ahead of
    // every hit, so run-input frames that begin before a boundary that writes
    // its marker are dropped as fifo overflow. A boundary whose request met
    // the hold writes nothing and leaves the wait open.
    reg resync_wait_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            resync_wait_q <= 1'b0;
        end else if (fifo_hold) begin
            resync_wait_q <= 1'b1;
        end else if (boundary && marker_write) begin
            resync_wait_q <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // FIFO write side
    // ------------------------------------------------------------------------
    // Hits of a frame may not pass a marker that is still waiting, and a
    // marker is only written while no hit of an open frame is uncommitted.
    wire hit_try;
    wire hit_blocked;
    wire push_hit;
    wire push_mark;
    wire doom;

    assign hit_try = hit_done & candidate & ~frame_doomed_q;
    assign hit_blocked = fifo_full | fifo_hold | mark_valid_q;
    assign push_hit = hit_try & ~hit_blocked;
    assign push_mark = mark_valid_q & ~fifo_full & ~fifo_hold & ~frame_pushed_q;

    assign doom = frame_byte & candidate & (fifo_hold | resync_wait_q | (hit_try & hit_blocked));

    wire commit_frame;
    wire rollback_frame;

    assign commit_frame   = end_good & candidate;
    assign rollback_frame = (frame_end | frame_abort) & frame_pushed_q & ~commit_frame;

    // ------------------------------------------------------------------------
    // Frame registers
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lock_q           <= AHS_LOCK_HUNT;
            parse_q          <= PARSE_IDLE;
            prev_comma_q     <= 1'b0;
            comma_run_q      <= 1'b0;
            symbol_run_q     <= {SYMBOL_RUN_W{1'b0}};
            good_run_q       <= {LOCK_RUN_W{1'b0}};
            bad_run_q        <= {LOCK_RUN_W{1'b0}};
            expect_counter_q <= {COUNTER_W{1'b0}};
            frame_counter_q  <= {COUNTER_W{1'b0}};
            frame_locked_q   <= 1'b0;
            frame_run_q      <= 1'b0;
            frame_epoch_q    <= 1'b0;
            frame_old_q      <= 1'b0;
            frame_doomed_q   <= 1'b0;
            frame_pushed_q   <= 1'b0;
            hits_total_q     <= {AHS_HIT_COUNT_W{1'b0}};
            hits_done_q      <= {AHS_HIT_COUNT_W{1'b0}};
            hit_byte_q       <= {HIT_BYTE_W{1'b0}};
            hit_head_q       <= 24'd0;
            crc_q            <= AHS_CRC_INIT;
        end else begin
            lock_q       <= lock_d;
            parse_q      <= parse_d;
            good_run_q   <= good_run_d;
            bad_run_q    <= bad_run_d;

            prev_comma_q <= cfg_enable & byte_comma;
            if (byte_comma) begin
                comma_run_q <= run_q;
            end

            // symbol-error run
            if (!symbol_error) begin
                symbol_run_q <= {SYMBOL_RUN_W{1'b0}};
            end else if (symbol_run_q != {SYMBOL_RUN_W{1'b1}}) begin
                symbol_run_q <= symbol_run_q + 1'b1;
            end

            // frame start
            if (frame_start) begin
                frame_counter_q <= byte_q;
                frame_locked_q  <= (lock_q == AHS_LOCK_LOCKED);
                frame_run_q     <= comma_run_q;
                frame_old_q     <= 1'b0;
                hits_done_q     <= {AHS_HIT_COUNT_W{1'b0}};
            end

            if (frame_byte) begin
                crc_q <= crc_next;
            end

            // count and epoch byte
            if (in_count && byte_clean) begin
                hits_total_q  <= count_field;
                frame_epoch_q <= byte_q[AHS_HDR_EPOCH_BIT];
                frame_old_q   <= byte_q[AHS_HDR_EPOCH_BIT] ^ epoch_q;
                hit_byte_q    <= {HIT_BYTE_W{1'b0}};
            end

            // hit bytes
            if (in_hits && byte_clean) begin
                hit_byte_q <= hit_byte_q + 1'b1;
                hit_head_q <= {hit_head_q[15:0], byte_q};
            end
            if (hit_done) begin
                hits_done_q <= hits_done_q + 1'b1;
            end

            // FIFO bookkeeping
            if (frame_start) begin
                frame_doomed_q <= doom;
            end else if (doom) begin
                frame_doomed_q <= 1'b1;
            end
            if (frame_end || frame_abort) begin
                frame_pushed_q <= 1'b0;
            end else if (push_hit) begin
                frame_pushed_q <= 1'b1;
            end

            // expected frame counter
            if (frame_end) begin
                if (end_intact) begin
                    expect_counter_q <= frame_counter_q + 1'b1;
                end else begin
                    expect_counter_q <= expect_counter_q + 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Epoch and marker registers
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            epoch_q        <= 1'b0;
            seen_q         <= 1'b0;
            mark_valid_q   <= 1'b0;
            mark_cmd_q     <= AHS_CMD_NONE;
            mark_offset_q  <= {AHS_TIME_W{1'b0}};
            defer_q        <= 1'b0;
            defer_write_q  <= 1'b0;
            defer_toggle_q <= 1'b0;
            defer_cmd_q    <= AHS_CMD_NONE;
            defer_offset_q <= {AHS_TIME_W{1'b0}};
        end else begin
            // a load while idle takes precedence over a toggle
            if (cfg_epoch_load) begin
                epoch_q <= cfg_epoch_value;
            end else if (boundary && marker_toggle) begin
                epoch_q <= ~epoch_q;
            end

            if (end_intact) begin
                seen_q <= frame_epoch_q;
            end

            if (boundary) begin
                mark_valid_q  <= marker_write;
                mark_cmd_q    <= marker_cmd;
                mark_offset_q <= marker_offset;
            end else if (push_mark || fifo_hold) begin
                mark_valid_q <= 1'b0;
            end

            if (any_command && !boundary) begin
                defer_q        <= 1'b1;
                defer_write_q  <= marker_write;
                defer_toggle_q <= marker_toggle;
                defer_cmd_q    <= marker_cmd;
                defer_offset_q <= marker_offset;
            end else begin
                defer_q        <= 1'b0;
                defer_write_q  <= 1'b0;
                defer_toggle_q <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Statistics events
    // ------------------------------------------------------------------------
    reg                       ev_frame_valid_q;
    reg [    AHS_FRAME_W-1:0] ev_frame_outcome_q;
    reg [AHS_HIT_COUNT_W-1:0] ev_frame_hits_q;
    reg                       ev_symbol_err_q;
    reg                       ev_crc_frame_q;
    reg                       ev_jump_q;
    reg                       ev_lock_loss_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_frame_valid_q   <= 1'b0;
            ev_frame_outcome_q <= AHS_FRAME_GOOD;
            ev_frame_hits_q    <= {AHS_HIT_COUNT_W{1'b0}};
            ev_symbol_err_q    <= 1'b0;
            ev_crc_frame_q     <= 1'b0;
            ev_jump_q          <= 1'b0;
            ev_lock_loss_q     <= 1'b0;
        end else begin
            ev_frame_valid_q   <= frame_end & frame_run_now;
            ev_frame_outcome_q <= outcome;
            ev_frame_hits_q    <= hits_now;
            ev_symbol_err_q    <= symbol_error;
            ev_crc_frame_q     <= frame_end & (outcome == AHS_FRAME_CRC);
            ev_jump_q          <= end_jump;
            ev_lock_loss_q     <= lock_lost;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign fifo_push = push_hit | push_mark;
    assign fifo_data     = push_mark ? {1'b1, mark_cmd_q, mark_offset_q}
                                     : {1'b0, 1'b0, frame_old_q, hit_head_q, byte_q};
    assign fifo_commit = commit_frame | push_mark;
    assign fifo_rollback = rollback_frame;

    assign lock_state = lock_q;
    assign epoch_expect = epoch_q;
    assign epoch_seen = seen_q;

    assign ev_frame_valid = ev_frame_valid_q;
    assign ev_frame_outcome = ev_frame_outcome_q;
    assign ev_frame_hits = ev_frame_hits_q;
    assign ev_symbol_err = ev_symbol_err_q;
    assign ev_crc_frame = ev_crc_frame_q;
    assign ev_jump = ev_jump_q;
    assign ev_lock_loss = ev_lock_loss_q;

endmodule
