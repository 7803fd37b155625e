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

    localparam PARSE_W = 3;
    localparam [PARSE_W-1:0] PARSE_IDLE = 3'd0;
    localparam [PARSE_W-1:0] PARSE_COUNT = 3'd1;
    localparam [PARSE_W-1:0] PARSE_HITS = 3'd2;
    localparam [PARSE_W-1:0] PARSE_CRC_HIGH = 3'd3;
    localparam [PARSE_W-1:0] PARSE_CRC_LOW = 3'd4;

    localparam FRAME_CNT_W = 8;
    localparam HIT_BYTE_W = 2;
    localparam [HIT_BYTE_W-1:0] HIT_LAST_BYTE = 2'd3;
    localparam [AHS_HIT_COUNT_W-1:0] HITS_MAX = AHS_MAX_FRAME_HITS;
    localparam LOCK_CNT_W = 3;
    localparam SYM_CNT_W = 4;

    // ------------------------------------------------------------------------
    // Input registers
    // ------------------------------------------------------------------------
    // The run state and command request are registered alongside the PHY
    // byte, so a comma seen in the parse stage at the edge where the
    // request arrives already belongs to the new run state.
    reg [           7:0] byte_q;
    reg                  k_q;
    reg                  err_q;
    reg                  run_q;
    reg                  req_q;
    reg [ AHS_CMD_W-1:0] req_cmd_q;
    reg [AHS_TIME_W-1:0] req_offset_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            byte_q       <= 8'd0;
            k_q          <= 1'b0;
            err_q        <= 1'b0;
            run_q        <= 1'b0;
            req_q        <= 1'b0;
            req_cmd_q    <= AHS_CMD_NONE;
            req_offset_q <= {AHS_TIME_W{1'b0}};
        end else begin
            byte_q       <= phy_data;
            k_q          <= phy_k;
            err_q        <= phy_code_err | phy_disp_err;
            run_q        <= run_active;
            req_q        <= run_cmd_req;
            req_cmd_q    <= run_cmd;
            req_offset_q <= run_offset;
        end
    end

    // ------------------------------------------------------------------------
    // Lock settings, clamped
    // ------------------------------------------------------------------------
    wire [LOCK_CNT_W-1:0] lock_frames;
    wire [LOCK_CNT_W-1:0] unlock_frames;
    wire [ SYM_CNT_W-1:0] sym_run;

    assign lock_frames   = (cfg_lock_frames == 3'd0) ? 3'd1 :
                           (cfg_lock_frames > 3'd4) ? 3'd4 : cfg_lock_frames;
    assign unlock_frames = (cfg_unlock_frames == 3'd0) ? 3'd1 : cfg_unlock_frames;
    assign sym_run = (cfg_sym_run == 4'd0) ? 4'd1 : cfg_sym_run;

    // ------------------------------------------------------------------------
    // Registered state
    // ------------------------------------------------------------------------
    reg [     AHS_LOCK_W-1:0] lock_q;
    reg [        PARSE_W-1:0] parse_q;
    reg                       prev_comma_q;
    reg                       comma_run_q;
    reg [      SYM_CNT_W-1:0] sym_cnt_q;
    reg [     LOCK_CNT_W-1:0] good_cnt_q;
    reg [     LOCK_CNT_W-1:0] bad_cnt_q;
    reg [    FRAME_CNT_W-1:0] expect_cnt_q;

    reg [    FRAME_CNT_W-1:0] frame_cnt_q;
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
        integer bit_index;
        reg [15:0] crc;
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
    wire byte_comma = k_q & ~err_q & (byte_q == AHS_K28_5);
    wire byte_clean = ~k_q & ~err_q;

    // A non-K byte right after a comma starts a frame, also when it carries
    // a symbol error, so the damaged frame is delimited and counted.
    wire frame_start = cfg_enable & (parse_q == PARSE_IDLE) & prev_comma_q & ~k_q;
    wire frame_open = cfg_enable & (parse_q != PARSE_IDLE);
    wire frame_byte = frame_start | frame_open;

    wire in_count = frame_open & (parse_q == PARSE_COUNT);
    wire in_hits = frame_open & (parse_q == PARSE_HITS);
    wire in_crc_low = frame_open & (parse_q == PARSE_CRC_LOW);

    wire [AHS_HIT_COUNT_W-1:0] count_field = byte_q[AHS_HIT_COUNT_W-1:0];
    wire count_bad = (byte_q[6:5] != 2'b00) | (count_field > HITS_MAX);
    wire count_zero = (count_field == {AHS_HIT_COUNT_W{1'b0}});

    wire hit_done = in_hits & byte_clean & (hit_byte_q == HIT_LAST_BYTE);
    wire last_hit = hit_done & (hits_done_q + 1'b1 == hits_total_q);

    wire [15:0] crc_next = crc_byte(frame_start ? AHS_CRC_INIT : crc_q, byte_q);

    // frame view, including a frame that starts at this byte
    wire frame_locked_now = frame_start ? (lock_q == AHS_LOCK_LOCKED) : frame_locked_q;
    wire frame_run_now = frame_start ? comma_run_q : frame_run_q;
    wire candidate = frame_locked_now & frame_run_now;
    wire [AHS_HIT_COUNT_W-1:0] hits_now = frame_start ? {AHS_HIT_COUNT_W{1'b0}} : hits_done_q;

    // ------------------------------------------------------------------------
    // Frame end and outcome
    // ------------------------------------------------------------------------
    wire symbol_err = cfg_enable & err_q;
    wire sym_run_lost = symbol_err & (lock_q == AHS_LOCK_LOCKED) & ({1'b0, sym_cnt_q} + 1'b1 >= {1'b0, sym_run});

    wire code_end = frame_byte & (err_q | k_q | (in_count & count_bad));
    wire normal_end = in_crc_low & byte_clean;
    wire frame_end = code_end | normal_end;
    wire crc_ok = (crc_next == 16'h0000);

    wire doomed_now = frame_doomed_q | fifo_hold;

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

    wire end_good = frame_end & (outcome == AHS_FRAME_GOOD);
    wire end_intact = frame_end & ((outcome == AHS_FRAME_GOOD) | (outcome == AHS_FRAME_SYNC));
    wire end_bad = frame_end & ((outcome == AHS_FRAME_CODE) | (outcome == AHS_FRAME_CRC));
    wire end_jump = end_good & (frame_cnt_q != expect_cnt_q);

    // frame cut short by disabling the link
    wire frame_abort = ~cfg_enable & (parse_q != PARSE_IDLE);

    // ------------------------------------------------------------------------
    // Lock state machine
    // ------------------------------------------------------------------------
    reg [AHS_LOCK_W-1:0] lock_d;
    reg [LOCK_CNT_W-1:0] good_cnt_d;
    reg [LOCK_CNT_W-1:0] bad_cnt_d;
    reg lock_lost;

    always @(*) begin
        lock_d     = lock_q;
        good_cnt_d = good_cnt_q;
        bad_cnt_d  = bad_cnt_q;
        lock_lost  = 1'b0;

        if (!cfg_enable) begin
            lock_d = AHS_LOCK_HUNT;
        end else if (sym_run_lost) begin
            lock_d    = AHS_LOCK_HUNT;
            lock_lost = 1'b1;
        end else begin
            if (frame_start && (lock_q == AHS_LOCK_HUNT)) begin
                lock_d     = AHS_LOCK_VERIFY;
                good_cnt_d = {LOCK_CNT_W{1'b0}};
            end
            if (frame_end) begin
                if (frame_locked_now) begin
                    if (end_bad) begin
                        if (bad_cnt_q + 1'b1 >= unlock_frames) begin
                            lock_d    = AHS_LOCK_HUNT;
                            lock_lost = 1'b1;
                        end else begin
                            bad_cnt_d = bad_cnt_q + 1'b1;
                        end
                    end else begin
                        bad_cnt_d = {LOCK_CNT_W{1'b0}};
                    end
                end else if (end_bad) begin
                    lock_d = AHS_LOCK_HUNT;
                end else if (good_cnt_q + 1'b1 < lock_frames) begin
                    good_cnt_d = good_cnt_q + 1'b1;
                end else begin
                    lock_d    = AHS_LOCK_LOCKED;
                    bad_cnt_d = {LOCK_CNT_W{1'b0}};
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
                PARSE_COUNT: parse_d = count_zero ? PARSE_CRC_HIGH : PARSE_HITS;
                PARSE_HITS: parse_d = last_hit ? PARSE_CRC_HIGH : PARSE_HITS;
                PARSE_CRC_HIGH: parse_d = PARSE_CRC_LOW;
                default: parse_d = parse_q;
            endcase
        end
    end

    wire frame_open_next = (parse_d != PARSE_IDLE);

    // ------------------------------------------------------------------------
    // Run markers
    // ------------------------------------------------------------------------
    // A request that arrives while a frame is open, or as one starts, belongs
    // after that frame and is deferred to its end. At the boundary the epoch
    // toggles for a TS_RESET and the marker waits for room in the FIFO.
    // While the sort domain is in reset the marker write is dropped, but the
    // boundary and its epoch toggle still happen.
    wire any_req = req_q | defer_q;
    wire [AHS_CMD_W-1:0] eff_cmd = req_q ? req_cmd_q : defer_cmd_q;
    wire [AHS_TIME_W-1:0] eff_offset = req_q ? req_offset_q : defer_offset_q;
    wire eff_write = (req_q | defer_write_q) & ~fifo_hold;
    wire eff_toggle = defer_toggle_q | (req_q & (req_cmd_q == AHS_CMD_TS_RESET));
    wire boundary = any_req & ~frame_open_next;

    // After a hold the sort side expects the resynchronizing marker ahead of
    // every hit, so run-input frames that begin before the next marker
    // boundary are dropped as fifo overflow.
    reg resync_wait_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            resync_wait_q <= 1'b0;
        end else if (fifo_hold) begin
            resync_wait_q <= 1'b1;
        end else if (boundary) begin
            resync_wait_q <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // FIFO write side
    // ------------------------------------------------------------------------
    // Hits of a frame may not pass a marker that is still waiting, and a
    // marker is only written while no hit of an open frame is uncommitted.
    wire hit_try = hit_done & candidate & ~frame_doomed_q;
    wire hit_blocked = fifo_full | fifo_hold | mark_valid_q;
    wire push_hit = hit_try & ~hit_blocked;
    wire push_mark = mark_valid_q & ~fifo_full & ~fifo_hold & ~frame_pushed_q;
    wire doom = frame_byte & candidate & (fifo_hold | resync_wait_q | (hit_try & hit_blocked));

    wire commit_frame = end_good & candidate;
    wire rollback_frame = (frame_end | frame_abort) & frame_pushed_q & ~commit_frame;

    // ------------------------------------------------------------------------
    // Frame registers
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lock_q         <= AHS_LOCK_HUNT;
            parse_q        <= PARSE_IDLE;
            prev_comma_q   <= 1'b0;
            comma_run_q    <= 1'b0;
            sym_cnt_q      <= {SYM_CNT_W{1'b0}};
            good_cnt_q     <= {LOCK_CNT_W{1'b0}};
            bad_cnt_q      <= {LOCK_CNT_W{1'b0}};
            expect_cnt_q   <= {FRAME_CNT_W{1'b0}};
            frame_cnt_q    <= {FRAME_CNT_W{1'b0}};
            frame_locked_q <= 1'b0;
            frame_run_q    <= 1'b0;
            frame_epoch_q  <= 1'b0;
            frame_old_q    <= 1'b0;
            frame_doomed_q <= 1'b0;
            frame_pushed_q <= 1'b0;
            hits_total_q   <= {AHS_HIT_COUNT_W{1'b0}};
            hits_done_q    <= {AHS_HIT_COUNT_W{1'b0}};
            hit_byte_q     <= {HIT_BYTE_W{1'b0}};
            hit_head_q     <= 24'd0;
            crc_q          <= AHS_CRC_INIT;
        end else begin
            lock_q       <= lock_d;
            parse_q      <= parse_d;
            good_cnt_q   <= good_cnt_d;
            bad_cnt_q    <= bad_cnt_d;

            prev_comma_q <= cfg_enable & byte_comma;
            if (byte_comma) begin
                comma_run_q <= run_q;
            end

            // symbol-error run
            if (!symbol_err) begin
                sym_cnt_q <= {SYM_CNT_W{1'b0}};
            end else if (sym_cnt_q != {SYM_CNT_W{1'b1}}) begin
                sym_cnt_q <= sym_cnt_q + 1'b1;
            end

            // frame start
            if (frame_start) begin
                frame_cnt_q    <= byte_q;
                frame_locked_q <= (lock_q == AHS_LOCK_LOCKED);
                frame_run_q    <= comma_run_q;
                frame_old_q    <= 1'b0;
                hits_done_q    <= {AHS_HIT_COUNT_W{1'b0}};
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
                    expect_cnt_q <= frame_cnt_q + 1'b1;
                end else begin
                    expect_cnt_q <= expect_cnt_q + 1'b1;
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
            end else if (boundary && eff_toggle) begin
                epoch_q <= ~epoch_q;
            end

            if (end_intact) begin
                seen_q <= frame_epoch_q;
            end

            if (boundary) begin
                mark_valid_q  <= eff_write;
                mark_cmd_q    <= eff_cmd;
                mark_offset_q <= eff_offset;
            end else if (push_mark || fifo_hold) begin
                mark_valid_q <= 1'b0;
            end

            if (any_req && !boundary) begin
                defer_q        <= 1'b1;
                defer_write_q  <= eff_write;
                defer_toggle_q <= eff_toggle;
                defer_cmd_q    <= eff_cmd;
                defer_offset_q <= eff_offset;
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
            ev_symbol_err_q    <= symbol_err;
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
