// ============================================================================
// ahs_tf_slice_rx.v : slice input FIFO, format checks and unpacker
// ============================================================================
module ahs_tf_slice_rx (
    input  wire         clk,
    input  wire         rst_n,
    // slices in
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,
    input  wire [ 31:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire [  1:0] s_axis_tuser,
    // control
    input  wire         cfg_enable,
    input  wire [  2:0] st_slots_free,
    // hits and slice events
    output wire [  1:0] rx_hit_valid,
    output wire [ 63:0] rx_hit_word,
    output wire         rx_start,
    output wire [  7:0] rx_start_epoch,
    output wire [ 29:0] rx_start_bucket,
    output wire [ 31:0] rx_start_skipped,
    output wire [ 29:0] rx_start_seq,
    output wire         rx_start_adjacent,
    output wire         rx_commit,
    output wire         rx_commit_lost,
    output wire         rx_discard,
    output wire [  5:0] rx_fmt_error,
    output wire         rx_idle,
    output wire         rx_held
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Local sizes and codes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam LANES      = 2;
    localparam PTR_W      = $clog2(AHS_TF_IN_DEPTH);
    localparam ENTRY_W    = AHS_TF_DATA_W + AHS_TF_KEEP_W + AHS_TF_USER_W + 2;
    localparam LOW_W      = ENTRY_W / 2;
    localparam BEATS_W    = AHS_TF_COUNT_W - 3;
    localparam WORDS_W    = 4;
    localparam PAIR_W     = 2;
    localparam INFLIGHT_W = AHS_TF_GEOM_STAGES;

    localparam [PTR_W:0]           FIFO_FULL  = AHS_TF_IN_DEPTH;
    localparam [AHS_TF_KEEP_W-1:0] KEEP_ALL   = {AHS_TF_KEEP_W{1'b1}};
    localparam [WORDS_W-1:0]       WORDS_FULL = AHS_TF_WORDS;

    localparam [AHS_TF_USER_W-1:0] BEAT_INVALID = 2'd3;
    // verilog_format: on

    // A start reaches the store through the output register and the
    // geometry stages, and the store's free count drops one clock later.
    localparam INFLIGHT_STARTS = AHS_TF_GEOM_STAGES + 1;

    // verilog_format: off
    localparam [1:0] RX_BETWEEN = 2'd0;
    localparam [1:0] RX_INSIDE  = 2'd1;
    localparam [1:0] RX_SKIP    = 2'd2;
    // verilog_format: on

    // FIFO entry layout
    // verilog_format: off
    localparam DATA_LSB     = 0;
    localparam KEEP_LSB     = AHS_TF_DATA_W;
    localparam USER_LSB     = KEEP_LSB + AHS_TF_KEEP_W;
    localparam LAST_BIT     = USER_LSB + AHS_TF_USER_W;
    localparam DISABLED_BIT = LAST_BIT + 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Port side
    // ------------------------------------------------------------------------
    // ENABLE holds the input only at a slice boundary, so the flag of the
    // last accepted beat decides. disabled_q records a clear ENABLE at any
    // clock since the last accepted header, including that header's clock,
    // and travels with the next header for the adjacency rule.
    reg              alive_q;
    reg              last_tlast_q;
    reg              disabled_q;
    reg  [  PTR_W:0] fifo_level_q;
    reg  [PTR_W-1:0] fifo_wr_ptr_q;
    reg  [PTR_W-1:0] fifo_rd_ptr_q;
    wire             input_held;
    wire             fifo_full;
    wire             fifo_empty;
    wire             in_take;
    wire             in_header;
    wire             in_disabled;
    wire             fifo_pop;

    assign input_held = !cfg_enable && last_tlast_q;
    assign fifo_full = (fifo_level_q == FIFO_FULL);
    assign fifo_empty = (fifo_level_q == {(PTR_W + 1) {1'b0}});
    assign s_axis_tready = alive_q && !fifo_full && !input_held;
    assign in_take = s_axis_tvalid && s_axis_tready;
    assign in_header = (s_axis_tuser == AHS_TF_BEAT_HEADER);
    assign in_disabled = disabled_q || !cfg_enable;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q      <= 1'b0;
            last_tlast_q <= 1'b1;
            disabled_q   <= 1'b1;
        end else begin
            alive_q <= 1'b1;
            if (in_take) begin
                last_tlast_q <= s_axis_tlast;
            end
            if (in_take && in_header) begin
                disabled_q <= !cfg_enable;
            end else begin
                disabled_q <= in_disabled;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Input FIFO
    // ------------------------------------------------------------------------
    wire [ENTRY_W-1:0] fifo_wr_data;
    wire [ENTRY_W-1:0] fifo_rd_data;

    assign fifo_wr_data = {in_disabled, s_axis_tlast, s_axis_tuser, s_axis_tkeep, s_axis_tdata};

    // Two RAMs of half the entry each keep every array within the size that
    // synthesis takes as flops
    ahs_dc_ram #(
        .DEPTH(AHS_TF_IN_DEPTH),
        .WIDTH(LOW_W)
    ) u_fifo_ram_low (
        .wr_clk (clk),
        .wr_en  (in_take),
        .wr_addr(fifo_wr_ptr_q),
        .wr_data(fifo_wr_data[LOW_W-1:0]),
        .rd_addr(fifo_rd_ptr_q),
        .rd_data(fifo_rd_data[LOW_W-1:0])
    );

    ahs_dc_ram #(
        .DEPTH(AHS_TF_IN_DEPTH),
        .WIDTH(ENTRY_W - LOW_W)
    ) u_fifo_ram_high (
        .wr_clk (clk),
        .wr_en  (in_take),
        .wr_addr(fifo_wr_ptr_q),
        .wr_data(fifo_wr_data[ENTRY_W-1:LOW_W]),
        .rd_addr(fifo_rd_ptr_q),
        .rd_data(fifo_rd_data[ENTRY_W-1:LOW_W])
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fifo_wr_ptr_q <= {PTR_W{1'b0}};
            fifo_rd_ptr_q <= {PTR_W{1'b0}};
            fifo_level_q  <= {(PTR_W + 1) {1'b0}};
        end else begin
            if (in_take) begin
                fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
            end
            if (fifo_pop) begin
                fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
            end
            if (in_take && !fifo_pop) begin
                fifo_level_q <= fifo_level_q + 1'b1;
            end else if (fifo_pop && !in_take) begin
                fifo_level_q <= fifo_level_q - 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Head beat fields
    // ------------------------------------------------------------------------
    wire [  AHS_TF_DATA_W-1:0] head_data = fifo_rd_data[DATA_LSB+:AHS_TF_DATA_W];
    wire [  AHS_TF_KEEP_W-1:0] head_keep = fifo_rd_data[KEEP_LSB+:AHS_TF_KEEP_W];
    wire [  AHS_TF_USER_W-1:0] head_user = fifo_rd_data[USER_LSB+:AHS_TF_USER_W];
    wire                       head_last = fifo_rd_data[LAST_BIT];
    wire                       head_disabled = fifo_rd_data[DISABLED_BIT];
    wire                       head_valid = !fifo_empty;

    wire                       head_is_header = (head_user == AHS_TF_BEAT_HEADER);
    wire                       head_is_data = (head_user == AHS_TF_BEAT_DATA);
    wire                       head_is_trailer = (head_user == AHS_TF_BEAT_TRAILER);
    wire                       head_is_invalid = (head_user == BEAT_INVALID);

    wire [                7:0] head_marker = head_data[AHS_TF_MARK_LSB+:8];
    wire [ AHS_TF_EPOCH_W-1:0] head_epoch = head_data[AHS_TF_EPOCH_LSB+:AHS_TF_EPOCH_W];
    wire [ AHS_TF_COUNT_W-1:0] head_count = head_data[0+:AHS_TF_COUNT_W];
    wire [AHS_TF_BUCKET_W-1:0] head_bucket = head_data[AHS_TF_WORD_W+:AHS_TF_BUCKET_W];
    wire [  AHS_TF_SKIP_W-1:0] head_skipped = head_data[2*AHS_TF_WORD_W+:AHS_TF_SKIP_W];
    wire [   AHS_TF_SEQ_W-1:0] head_seq = head_data[3*AHS_TF_WORD_W+:AHS_TF_SEQ_W];
    wire                       head_lost = head_data[0];
    wire [AHS_TF_BUCKET_W-1:0] head_trl_bucket = head_data[7*AHS_TF_WORD_W+:AHS_TF_BUCKET_W];

    // ------------------------------------------------------------------------
    // Slice state
    // ------------------------------------------------------------------------
    reg  [                1:0] rx_state_q;
    reg  [        BEATS_W-1:0] full_left_q;
    reg                        partial_due_q;
    reg  [        WORDS_W-1:0] last_words_q;
    reg  [  AHS_TF_KEEP_W-1:0] last_keep_q;
    reg  [         PAIR_W-1:0] pair_q;
    reg  [ AHS_TF_EPOCH_W-1:0] slice_epoch_q;
    reg  [AHS_TF_BUCKET_W-1:0] slice_bucket_q;
    reg                        prev_valid_q;
    reg  [ AHS_TF_EPOCH_W-1:0] prev_epoch_q;
    reg  [AHS_TF_BUCKET_W-1:0] prev_next_bucket_q;
    reg                        fail_since_q;
    reg  [INFLIGHT_STARTS-1:0] starts_q;

    // A header ends a skip in the clock it reaches the head.
    wire                       state_between;
    wire                       state_inside;
    wire                       state_skip;

    assign state_between = (rx_state_q == RX_BETWEEN) || ((rx_state_q == RX_SKIP) && head_is_header);
    assign state_inside = (rx_state_q == RX_INSIDE);
    assign state_skip = (rx_state_q == RX_SKIP) && !head_is_header;

    // ------------------------------------------------------------------------
    // Header decode
    // ------------------------------------------------------------------------
    wire    [      WORDS_W-1:0] header_last_words;
    wire    [      BEATS_W-1:0] header_beats;
    reg     [AHS_TF_KEEP_W-1:0] header_last_keep;
    wire                        header_adjacent;

    integer                     word;

    assign header_beats = head_count[AHS_TF_COUNT_W-1:3];
    assign header_last_words = (head_count[2:0] == 3'd0) ? WORDS_FULL : {1'b0, head_count[2:0]};

    always @(*) begin
        for (word = 0; word < AHS_TF_WORDS; word = word + 1) begin
            header_last_keep[word*4+:4] = (word < header_last_words) ? 4'hF : 4'h0;
        end
    end

    assign header_adjacent = prev_valid_q && !fail_since_q && !head_disabled &&
        (head_epoch == prev_epoch_q) && (head_bucket == prev_next_bucket_q) &&
        (head_skipped == {AHS_TF_SKIP_W{1'b0}});

    // ------------------------------------------------------------------------
    // Beat checks
    // ------------------------------------------------------------------------
    // Each beat is checked once, in the order of the format rules, and only
    // the first failing rule is reported.
    wire [         WORDS_W-1:0] beat_words;
    wire [         WORDS_W-1:0] pair_end;
    wire                        full_none;
    wire                        data_due;
    wire [   AHS_TF_KEEP_W-1:0] beat_keep_expect;
    wire                        fail_order;
    wire                        fail_count;
    wire                        fail_marker;
    wire                        fail_keep;
    wire                        fail_last;
    wire                        fail_match;
    reg  [AHS_TF_FMT_KINDS-1:0] fail_kind;
    wire                        beat_fails;
    wire                        header_in_slice;

    assign full_none = (full_left_q == {BEATS_W{1'b0}});
    assign data_due = !full_none || partial_due_q;
    assign beat_words = full_none ? last_words_q : WORDS_FULL;
    assign beat_keep_expect = full_none ? last_keep_q : KEEP_ALL;

    assign header_in_slice = state_inside && head_is_header;
    assign fail_order = state_between ? !head_is_header : (head_is_header || head_is_invalid);
    assign fail_count = state_inside && ((head_is_trailer && data_due) || (head_is_data && !data_due));
    assign fail_marker = (head_is_header && (head_marker != AHS_TF_IN_HDR_MARK)) ||
        (head_is_trailer && (head_marker != AHS_TF_IN_TRL_MARK));
    assign fail_keep = head_is_data ? (head_keep != beat_keep_expect) : (head_keep != KEEP_ALL);
    assign fail_last = head_is_trailer ? !head_last : head_last;
    assign fail_match = head_is_trailer &&
        ((head_epoch != slice_epoch_q) || (head_trl_bucket != slice_bucket_q));

    always @(*) begin
        fail_kind = {AHS_TF_FMT_KINDS{1'b0}};
        if (fail_order) begin
            fail_kind[AHS_TF_FMT_ORDER] = 1'b1;
        end else if (fail_count) begin
            fail_kind[AHS_TF_FMT_COUNT] = 1'b1;
        end else if (fail_marker) begin
            fail_kind[AHS_TF_FMT_MARKER] = 1'b1;
        end else if (fail_keep) begin
            fail_kind[AHS_TF_FMT_KEEP] = 1'b1;
        end else if (fail_last) begin
            fail_kind[AHS_TF_FMT_LAST] = 1'b1;
        end else if (fail_match) begin
            fail_kind[AHS_TF_FMT_MATCH] = 1'b1;
        end
    end

    // Data beats after the first pair have passed already.
    assign beat_fails = (fail_kind != {AHS_TF_FMT_KINDS{1'b0}}) && !(head_is_data && (pair_q != {PAIR_W{1'b0}}));

    // ------------------------------------------------------------------------
    // Unpacker decisions
    // ------------------------------------------------------------------------
    wire          start_open;
    wire          do_fail;
    wire          do_start;
    wire          do_hits;
    wire          do_commit;
    wire          do_skip;
    wire          pair_done;
    wire          lane1_valid;

    // Starts still on their way to the store hold a slot each, so starts can
    // follow each other in consecutive clocks while slots are free.
    reg     [1:0] starts_pending;
    integer       stage;

    always @(*) begin
        starts_pending = 2'd0;
        for (stage = 0; stage < INFLIGHT_STARTS; stage = stage + 1) begin
            starts_pending = starts_pending + {1'b0, starts_q[stage]};
        end
    end

    assign start_open = (st_slots_free > {1'b0, starts_pending});
    assign do_fail = head_valid && !state_skip && beat_fails;
    assign do_start = head_valid && state_between && head_is_header && !beat_fails && start_open;
    assign do_hits = head_valid && state_inside && head_is_data && !beat_fails;
    assign do_commit = head_valid && state_inside && head_is_trailer && !beat_fails;
    assign do_skip = head_valid && state_skip;
    assign pair_end = {1'b0, pair_q, 1'b0} + 4'd2;
    assign pair_done = (pair_end >= beat_words);
    assign lane1_valid = ({1'b0, pair_q, 1'b1} < beat_words);

    // A header inside a slice first fails that slice and stays at the head,
    // to be taken as a new slice in the next clock.
    assign fifo_pop = do_skip || do_start || do_commit || (do_fail && !header_in_slice) ||
        (do_hits && pair_done);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rx_state_q         <= RX_BETWEEN;
            full_left_q        <= {BEATS_W{1'b0}};
            partial_due_q      <= 1'b0;
            last_words_q       <= WORDS_FULL;
            last_keep_q        <= KEEP_ALL;
            pair_q             <= {PAIR_W{1'b0}};
            slice_epoch_q      <= {AHS_TF_EPOCH_W{1'b0}};
            slice_bucket_q     <= {AHS_TF_BUCKET_W{1'b0}};
            prev_valid_q       <= 1'b0;
            prev_epoch_q       <= {AHS_TF_EPOCH_W{1'b0}};
            prev_next_bucket_q <= {AHS_TF_BUCKET_W{1'b0}};
            fail_since_q       <= 1'b0;
            starts_q           <= {INFLIGHT_STARTS{1'b0}};
        end else begin
            starts_q <= {starts_q[INFLIGHT_STARTS-2:0], do_start};

            if (do_fail) begin
                fail_since_q <= 1'b1;
                pair_q       <= {PAIR_W{1'b0}};
                if (header_in_slice || head_last) begin
                    rx_state_q <= RX_BETWEEN;
                end else begin
                    rx_state_q <= RX_SKIP;
                end
            end else if (do_skip) begin
                if (head_last) begin
                    rx_state_q <= RX_BETWEEN;
                end
            end else if (do_start) begin
                rx_state_q     <= RX_INSIDE;
                full_left_q    <= header_beats;
                partial_due_q  <= (head_count[2:0] != 3'd0);
                last_words_q   <= header_last_words;
                last_keep_q    <= header_last_keep;
                pair_q         <= {PAIR_W{1'b0}};
                slice_epoch_q  <= head_epoch;
                slice_bucket_q <= head_bucket;
            end else if (do_hits) begin
                if (pair_done) begin
                    pair_q <= {PAIR_W{1'b0}};
                    if (full_none) begin
                        partial_due_q <= 1'b0;
                    end else begin
                        full_left_q <= full_left_q - 1'b1;
                    end
                end else begin
                    pair_q <= pair_q + 1'b1;
                end
            end else if (do_commit) begin
                rx_state_q         <= RX_BETWEEN;
                prev_valid_q       <= 1'b1;
                prev_epoch_q       <= slice_epoch_q;
                prev_next_bucket_q <= slice_bucket_q + 1'b1;
                fail_since_q       <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Output registers
    // ------------------------------------------------------------------------
    reg  [              LANES-1:0] hit_valid_q;
    reg  [LANES*AHS_TF_WORD_W-1:0] hit_word_q;
    reg                            start_q;
    reg  [     AHS_TF_EPOCH_W-1:0] start_epoch_q;
    reg  [    AHS_TF_BUCKET_W-1:0] start_bucket_q;
    reg  [      AHS_TF_SKIP_W-1:0] start_skipped_q;
    reg  [       AHS_TF_SEQ_W-1:0] start_seq_q;
    reg                            start_adjacent_q;
    reg                            commit_q;
    reg                            commit_lost_q;
    reg                            discard_q;
    reg  [   AHS_TF_FMT_KINDS-1:0] fmt_error_q;
    wire [    2*AHS_TF_WORD_W-1:0] pair_words;

    assign pair_words = head_data[pair_q*2*AHS_TF_WORD_W+:2*AHS_TF_WORD_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hit_valid_q      <= {LANES{1'b0}};
            start_q          <= 1'b0;
            start_adjacent_q <= 1'b0;
            commit_q         <= 1'b0;
            commit_lost_q    <= 1'b0;
            discard_q        <= 1'b0;
            fmt_error_q      <= {AHS_TF_FMT_KINDS{1'b0}};
        end else begin
            hit_valid_q      <= do_hits ? {lane1_valid, 1'b1} : {LANES{1'b0}};
            start_q          <= do_start;
            start_adjacent_q <= do_start && header_adjacent;
            commit_q         <= do_commit;
            commit_lost_q    <= do_commit && head_lost;
            discard_q        <= do_fail && !state_between;
            fmt_error_q      <= do_fail ? fail_kind : {AHS_TF_FMT_KINDS{1'b0}};
        end
    end

    // Payload flops load only with their strobe.
    always @(posedge clk) begin
        if (do_hits) begin
            hit_word_q <= pair_words;
        end
        if (do_start) begin
            start_epoch_q   <= head_epoch;
            start_bucket_q  <= head_bucket;
            start_skipped_q <= head_skipped;
            start_seq_q     <= head_seq;
        end
    end

    assign rx_hit_valid      = hit_valid_q;
    assign rx_hit_word       = hit_word_q;
    assign rx_start          = start_q;
    assign rx_start_epoch    = start_epoch_q;
    assign rx_start_bucket   = start_bucket_q;
    assign rx_start_skipped  = start_skipped_q;
    assign rx_start_seq      = start_seq_q;
    assign rx_start_adjacent = start_adjacent_q;
    assign rx_commit         = commit_q;
    assign rx_commit_lost    = commit_lost_q;
    assign rx_discard        = discard_q;
    assign rx_fmt_error      = fmt_error_q;

    // ------------------------------------------------------------------------
    // Idle
    // ------------------------------------------------------------------------
    // Hits and events take AHS_TF_GEOM_STAGES more clocks to leave the
    // geometry lanes, so idle waits for them too.
    reg  [INFLIGHT_W-1:0] inflight_q;
    wire                  output_busy;

    assign output_busy = (hit_valid_q != {LANES{1'b0}}) || start_q || commit_q || discard_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            inflight_q <= {INFLIGHT_W{1'b0}};
        end else begin
            inflight_q <= {inflight_q[INFLIGHT_W-2:0], output_busy};
        end
    end

    assign rx_held = input_held;

    assign rx_idle = input_held && fifo_empty && (rx_state_q == RX_BETWEEN) && !output_busy &&
        (inflight_q == {INFLIGHT_W{1'b0}});

endmodule
