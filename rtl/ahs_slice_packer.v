// ============================================================================
// ahs_slice_packer.v : lane merge and slice framing
// ============================================================================
module ahs_slice_packer #(
    parameter LINKS = 12,
    parameter BANKS = 4
) (
    input wire clk,
    input wire rst_n,

    // slice descriptors
    input  wire               desc_valid,
    input  wire [       29:0] desc_seq,
    input  wire [       29:0] desc_bucket,
    input  wire [        7:0] desc_epoch,
    input  wire [       31:0] desc_skipped,
    input  wire [BANKS*7-1:0] desc_count,
    input  wire               desc_lost,
    output wire               desc_ready,

    // lane FIFOs of the stores
    input  wire [   BANKS-1:0] lane_valid,
    input  wire [BANKS*27-1:0] lane_entry,
    output wire [   BANKS-1:0] lane_ready,

    // sort-domain drops for the trailer
    input wire [LINKS-1:0] ev_masked,
    input wire [LINKS-1:0] ev_range,
    input wire [LINKS-1:0] ev_late_ext,
    input wire [LINKS-1:0] ev_late_rtr,
    input wire [LINKS-1:0] ev_early,
    input wire [LINKS-1:0] ev_quota,
    input wire [LINKS-1:0] ev_overflow,

    // output stream
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [255:0] m_axis_tdata,
    output wire [ 31:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  1:0] m_axis_tuser
);

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Local sizes and codes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COUNT_W        = 7;
    localparam TOTAL_W        = 9;
    localparam HEADER_COUNT_W = 16;
    localparam DESC_DEPTH     = 4;
    localparam DESC_PTR_W     = 2;
    localparam BEAT_DEPTH     = 4;
    localparam BEAT_PTR_W     = 2;
    localparam BEAT_LEVEL_W   = 3;
    localparam WORDS_W        = 4;
    localparam FILL_W         = 3;
    localparam WINDOW         = 16;
    localparam LANE_COUNT_W   = 3;
    localparam EVENT_COUNT_W  = 5;
    localparam LATE_COUNT_W   = 6;
    localparam DROP_W         = 32;

    localparam [DESC_PTR_W:0]     DESC_FULL = DESC_DEPTH;
    localparam [BEAT_LEVEL_W-1:0] BEAT_FULL = BEAT_DEPTH;
    // verilog_format: on

    // verilog_format: off
    localparam [1:0] OP_HEADER  = 2'd0;
    localparam [1:0] OP_HITS    = 2'd1;
    localparam [1:0] OP_FLUSH   = 2'd2;
    localparam [1:0] OP_TRAILER = 2'd3;
    // verilog_format: on

    // verilog_format: off
    localparam [1:0] SLICE_IDLE    = 2'd0;
    localparam [1:0] SLICE_HITS    = 2'd1;
    localparam [1:0] SLICE_FLUSH   = 2'd2;
    localparam [1:0] SLICE_TRAILER = 2'd3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    function [EVENT_COUNT_W-1:0] ones_count;
        input [LINKS-1:0] vector;
        integer i;
        begin
            ones_count = {EVENT_COUNT_W{1'b0}};
            for (i = 0; i < LINKS; i = i + 1) begin
                ones_count = ones_count + {{(EVENT_COUNT_W - 1) {1'b0}}, vector[i]};
            end
        end
    endfunction

    function [DROP_W-1:0] add_saturate;
        input [DROP_W-1:0] count;
        input [LATE_COUNT_W-1:0] increment;
        reg [DROP_W:0] sum;
        begin
            sum          = {1'b0, count} + {{(DROP_W - LATE_COUNT_W + 1) {1'b0}}, increment};
            add_saturate = sum[DROP_W] ? {DROP_W{1'b1}} : sum[DROP_W-1:0];
        end
    endfunction

    // ------------------------------------------------------------------------
    // Descriptor FIFO
    // ------------------------------------------------------------------------
    // The descriptor of the slice in progress stays at the head until its
    // trailer is issued, so header and trailer read the same entry.
    reg     [             29:0] desc_seq_mem    [0:DESC_DEPTH-1];
    reg     [             29:0] desc_bucket_mem [0:DESC_DEPTH-1];
    reg     [              7:0] desc_epoch_mem  [0:DESC_DEPTH-1];
    reg     [             31:0] desc_skipped_mem[0:DESC_DEPTH-1];
    reg     [BANKS*COUNT_W-1:0] desc_count_mem  [0:DESC_DEPTH-1];
    reg     [      TOTAL_W-1:0] desc_total_mem  [0:DESC_DEPTH-1];
    reg                         desc_lost_mem   [0:DESC_DEPTH-1];
    reg     [   DESC_PTR_W-1:0] desc_wr_ptr;
    reg     [   DESC_PTR_W-1:0] desc_rd_ptr;
    reg     [     DESC_PTR_W:0] desc_level;
    reg     [      TOTAL_W-1:0] desc_total;
    wire                        desc_push;
    reg                         alive_q;
    wire                        desc_pop;

    integer                     bank;

    always @(*) begin
        desc_total = {TOTAL_W{1'b0}};
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            desc_total = desc_total + {{(TOTAL_W - COUNT_W) {1'b0}}, desc_count[bank*COUNT_W+:COUNT_W]};
        end
    end

    // No descriptor is taken while in reset, so desc_ready waits for the
    // first clock after it.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q <= 1'b0;
        end else begin
            alive_q <= 1'b1;
        end
    end

    assign desc_ready = alive_q && (desc_level != DESC_FULL);
    assign desc_push  = desc_valid && desc_ready;

    always @(posedge clk) begin
        if (desc_push) begin
            desc_seq_mem[desc_wr_ptr]     <= desc_seq;
            desc_bucket_mem[desc_wr_ptr]  <= desc_bucket;
            desc_epoch_mem[desc_wr_ptr]   <= desc_epoch;
            desc_skipped_mem[desc_wr_ptr] <= desc_skipped;
            desc_count_mem[desc_wr_ptr]   <= desc_count;
            desc_total_mem[desc_wr_ptr]   <= desc_total;
            desc_lost_mem[desc_wr_ptr]    <= desc_lost;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            desc_wr_ptr <= {DESC_PTR_W{1'b0}};
            desc_rd_ptr <= {DESC_PTR_W{1'b0}};
            desc_level  <= {(DESC_PTR_W + 1) {1'b0}};
        end else begin
            if (desc_push) begin
                desc_wr_ptr <= desc_wr_ptr + 1'b1;
            end
            if (desc_pop) begin
                desc_rd_ptr <= desc_rd_ptr + 1'b1;
            end
            if (desc_push && !desc_pop) begin
                desc_level <= desc_level + 1'b1;
            end else if (desc_pop && !desc_push) begin
                desc_level <= desc_level - 1'b1;
            end
        end
    end

    wire                     head_valid = (desc_level != {(DESC_PTR_W + 1) {1'b0}});
    wire [             29:0] head_seq = desc_seq_mem[desc_rd_ptr];
    wire [             29:0] head_bucket = desc_bucket_mem[desc_rd_ptr];
    wire [              7:0] head_epoch = desc_epoch_mem[desc_rd_ptr];
    wire [             31:0] head_skipped = desc_skipped_mem[desc_rd_ptr];
    wire [BANKS*COUNT_W-1:0] head_count = desc_count_mem[desc_rd_ptr];
    wire [      TOTAL_W-1:0] head_total = desc_total_mem[desc_rd_ptr];
    wire                     head_lost = desc_lost_mem[desc_rd_ptr];

    // ------------------------------------------------------------------------
    // Slice control and lane take
    // ------------------------------------------------------------------------
    // Every issued op holds one beat reservation until its beat leaves the
    // beat FIFO, or until the merge finds that a hit op made no beat. Ops are
    // issued only with a free reservation, so the pipeline never stalls.
    reg  [              1:0] slice_state;
    reg  [BANKS*COUNT_W-1:0] slice_remaining;
    reg                      slice_partial;
    reg  [ BEAT_LEVEL_W-1:0] beat_reserved;
    reg  [        BANKS-1:0] lane_last;
    wire                     can_issue;
    wire [        BANKS-1:0] lane_take;
    wire                     issue_header;
    wire                     issue_hits;
    wire                     issue_flush;
    wire                     issue_trailer;
    wire                     issue;
    wire                     hits_done;

    assign can_issue = (beat_reserved != BEAT_FULL);

    genvar lane;
    generate
        for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_lane_ready
            assign lane_ready[lane] = (slice_state == SLICE_HITS) && can_issue &&
                (slice_remaining[lane*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
        end
    endgenerate

    assign lane_take = lane_valid & lane_ready;

    always @(*) begin
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            lane_last[bank] = (slice_remaining[bank*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) ||
                ((slice_remaining[bank*COUNT_W+:COUNT_W] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) &&
                 lane_take[bank]);
        end
    end

    assign hits_done     = &lane_last;
    assign issue_header  = (slice_state == SLICE_IDLE) && head_valid && can_issue;
    assign issue_hits    = (slice_state == SLICE_HITS) && (|lane_take);
    assign issue_flush   = (slice_state == SLICE_FLUSH) && can_issue;
    assign issue_trailer = (slice_state == SLICE_TRAILER) && can_issue;
    assign issue         = issue_header || issue_hits || issue_flush || issue_trailer;
    assign desc_pop      = issue_trailer;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slice_state     <= SLICE_IDLE;
            slice_remaining <= {(BANKS * COUNT_W) {1'b0}};
            slice_partial   <= 1'b0;
        end else begin
            case (slice_state)
                SLICE_IDLE: begin
                    if (issue_header) begin
                        slice_remaining <= head_count;
                        slice_partial   <= (head_total[FILL_W-1:0] != {FILL_W{1'b0}});
                        if (head_total == {TOTAL_W{1'b0}}) begin
                            slice_state <= SLICE_TRAILER;
                        end else begin
                            slice_state <= SLICE_HITS;
                        end
                    end
                end
                SLICE_HITS: begin
                    for (bank = 0; bank < BANKS; bank = bank + 1) begin
                        if (lane_take[bank]) begin
                            slice_remaining[bank*COUNT_W+:COUNT_W] <= slice_remaining[bank*COUNT_W+:COUNT_W] - 1'b1;
                        end
                    end
                    if (hits_done) begin
                        slice_state <= slice_partial ? SLICE_FLUSH : SLICE_TRAILER;
                    end
                end
                SLICE_FLUSH: begin
                    if (issue_flush) begin
                        slice_state <= SLICE_TRAILER;
                    end
                end
                default: begin
                    if (issue_trailer) begin
                        slice_state <= SLICE_IDLE;
                    end
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1: taken lane entries and slice fields
    // ------------------------------------------------------------------------
    reg                         s1_valid;
    reg [                  1:0] s1_op;
    reg [            BANKS-1:0] s1_lane_valid;
    reg [BANKS*AHS_ENTRY_W-1:0] s1_lane_entry;
    reg [                 29:0] s1_seq;
    reg [                 29:0] s1_bucket;
    reg [                  7:0] s1_epoch;
    reg [                 31:0] s1_skipped;
    reg [          TOTAL_W-1:0] s1_total;
    reg                         s1_lost;
    reg [                  1:0] issue_op;

    always @(*) begin
        if (issue_header) begin
            issue_op = OP_HEADER;
        end else if (issue_flush) begin
            issue_op = OP_FLUSH;
        end else if (issue_trailer) begin
            issue_op = OP_TRAILER;
        end else begin
            issue_op = OP_HITS;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid      <= 1'b0;
            s1_op         <= OP_HITS;
            s1_lane_valid <= {BANKS{1'b0}};
        end else begin
            s1_valid      <= issue;
            s1_op         <= issue_op;
            s1_lane_valid <= issue_hits ? lane_take : {BANKS{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (issue_hits) begin
            s1_lane_entry <= lane_entry;
        end
        if (issue_header || issue_trailer) begin
            s1_seq     <= head_seq;
            s1_bucket  <= head_bucket;
            s1_epoch   <= head_epoch;
            s1_skipped <= head_skipped;
            s1_total   <= head_total;
            s1_lost    <= head_lost;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: compaction of the taken entries to words 0 up
    // ------------------------------------------------------------------------
    reg                             s2_valid;
    reg     [                  1:0] s2_op;
    reg     [     LANE_COUNT_W-1:0] s2_count;
    reg     [BANKS*AHS_ENTRY_W-1:0] s2_word;
    reg     [                 29:0] s2_seq;
    reg     [                 29:0] s2_bucket;
    reg     [                  7:0] s2_epoch;
    reg     [                 31:0] s2_skipped;
    reg     [          TOTAL_W-1:0] s2_total;
    reg                             s2_lost;
    reg     [     LANE_COUNT_W-1:0] lane_pos   [0:BANKS-1];
    reg     [     LANE_COUNT_W-1:0] pack_count;
    reg     [BANKS*AHS_ENTRY_W-1:0] pack_word;

    integer                         slot;

    always @(*) begin
        pack_count = {LANE_COUNT_W{1'b0}};
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            lane_pos[bank] = pack_count;
            pack_count     = pack_count + {{(LANE_COUNT_W - 1) {1'b0}}, s1_lane_valid[bank]};
        end
    end

    always @(*) begin
        pack_word = {(BANKS * AHS_ENTRY_W) {1'b0}};
        for (slot = 0; slot < BANKS; slot = slot + 1) begin
            for (bank = slot; bank < BANKS; bank = bank + 1) begin
                if (s1_lane_valid[bank] && (lane_pos[bank] == slot[LANE_COUNT_W-1:0])) begin
                    pack_word[slot*AHS_ENTRY_W+:AHS_ENTRY_W] =
                        pack_word[slot*AHS_ENTRY_W+:AHS_ENTRY_W] |
                        s1_lane_entry[bank*AHS_ENTRY_W+:AHS_ENTRY_W];
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s2_valid <= 1'b0;
            s2_op    <= OP_HITS;
            s2_count <= {LANE_COUNT_W{1'b0}};
        end else begin
            s2_valid <= s1_valid;
            s2_op    <= s1_op;
            s2_count <= pack_count;
        end
    end

    always @(posedge clk) begin
        s2_word <= pack_word;
        if (s1_valid && (s1_op != OP_HITS)) begin
            s2_seq     <= s1_seq;
            s2_bucket  <= s1_bucket;
            s2_epoch   <= s1_epoch;
            s2_skipped <= s1_skipped;
            s2_total   <= s1_total;
            s2_lost    <= s1_lost;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: merge into the beat accumulator and beat assembly
    // ------------------------------------------------------------------------
    // The accumulator holds the first partial_fill words of a data beat. Words at
    // or above partial_fill are never read, so only partial_fill is reset.
    reg     [AHS_BEAT_HITS*AHS_ENTRY_W-1:0] partial_word;
    reg     [                   FILL_W-1:0] partial_fill;
    reg     [       WINDOW*AHS_ENTRY_W-1:0] merge_window;
    wire    [                     FILL_W:0] merge_total;
    wire                                    merge_full;
    reg     [               AHS_AXIS_W-1:0] beat_data;
    reg     [                  WORDS_W-1:0] beat_words;
    reg     [                          1:0] beat_user;
    wire                                    beat_push;
    wire                                    merge_release;
    wire                                    trailer_capture;

    integer                                 word;
    integer                                 shift;

    always @(*) begin
        merge_window = {(WINDOW * AHS_ENTRY_W) {1'b0}};
        for (word = 0; word < AHS_BEAT_HITS; word = word + 1) begin
            if (word < partial_fill) begin
                merge_window[word*AHS_ENTRY_W+:AHS_ENTRY_W] = partial_word[word*AHS_ENTRY_W+:AHS_ENTRY_W];
            end
        end
        for (slot = 0; slot < BANKS; slot = slot + 1) begin
            for (shift = 0; shift < AHS_BEAT_HITS; shift = shift + 1) begin
                if (partial_fill == shift[FILL_W-1:0]) begin
                    merge_window[(slot+shift)*AHS_ENTRY_W+:AHS_ENTRY_W] =
                        merge_window[(slot+shift)*AHS_ENTRY_W+:AHS_ENTRY_W] |
                        s2_word[slot*AHS_ENTRY_W+:AHS_ENTRY_W];
                end
            end
        end
    end

    assign merge_total = {1'b0, partial_fill} + {{(FILL_W + 1 - LANE_COUNT_W) {1'b0}}, s2_count};
    assign merge_full  = merge_total[FILL_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            partial_fill <= {FILL_W{1'b0}};
        end else if (s2_valid && (s2_op == OP_HITS)) begin
            partial_fill <= merge_total[FILL_W-1:0];
        end else if (s2_valid && (s2_op == OP_FLUSH)) begin
            partial_fill <= {FILL_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (s2_valid && (s2_op == OP_HITS)) begin
            if (merge_full) begin
                partial_word <= merge_window[WINDOW*AHS_ENTRY_W-1:AHS_BEAT_HITS*AHS_ENTRY_W];
            end else begin
                partial_word <= merge_window[AHS_BEAT_HITS*AHS_ENTRY_W-1:0];
            end
        end
    end

    // drop totals, see below
    reg [DROP_W-1:0] drop_masked;
    reg [DROP_W-1:0] drop_range;
    reg [DROP_W-1:0] drop_late;
    reg [DROP_W-1:0] drop_early;
    reg [DROP_W-1:0] drop_quota;
    reg [DROP_W-1:0] drop_overflow;

    always @(*) begin
        beat_data  = {AHS_AXIS_W{1'b0}};
        beat_words = AHS_BEAT_HITS[WORDS_W-1:0];
        beat_user  = AHS_BEAT_DATA;
        case (s2_op)
            OP_HEADER: begin
                beat_user         = AHS_BEAT_HEADER;
                beat_data[31:24]  = AHS_HEADER_MAGIC;
                beat_data[23:16]  = s2_epoch;
                beat_data[15:0]   = {{(HEADER_COUNT_W - TOTAL_W) {1'b0}}, s2_total};
                beat_data[61:32]  = s2_bucket;
                beat_data[95:64]  = s2_skipped;
                beat_data[125:96] = s2_seq;
            end
            OP_TRAILER: begin
                beat_user          = AHS_BEAT_TRAILER;
                beat_data[31:24]   = AHS_TRAILER_MAGIC;
                beat_data[23:16]   = s2_epoch;
                beat_data[0]       = s2_lost;
                beat_data[63:32]   = drop_masked;
                beat_data[95:64]   = drop_range;
                beat_data[127:96]  = drop_late;
                beat_data[159:128] = drop_early;
                beat_data[191:160] = drop_quota;
                beat_data[223:192] = drop_overflow;
                beat_data[253:224] = s2_bucket;
            end
            default: begin
                for (word = 0; word < AHS_BEAT_HITS; word = word + 1) begin
                    beat_data[word*AHS_HIT_WORD_W+:AHS_HIT_WORD_W] = {
                        merge_window[word*AHS_ENTRY_W+:AHS_ENTRY_W],
                        {(AHS_HIT_WORD_W - AHS_ENTRY_W) {1'b0}}
                    };
                end
                if (!merge_full) begin
                    beat_words = {1'b0, partial_fill};
                end
            end
        endcase
    end

    assign beat_push       = s2_valid && ((s2_op != OP_HITS) || merge_full);
    assign merge_release   = s2_valid && (s2_op == OP_HITS) && !merge_full;
    assign trailer_capture = s2_valid && (s2_op == OP_TRAILER);

    // ------------------------------------------------------------------------
    // Drop totals for the trailer
    // ------------------------------------------------------------------------
    // Events are registered, counted, then added, one adder per stage. A
    // total is copied into the trailer and restarts with the increment of
    // the same cycle, so every drop lands in exactly one trailer.
    reg [       LINKS-1:0] ev_masked_q;
    reg [       LINKS-1:0] ev_range_q;
    reg [       LINKS-1:0] ev_late_ext_q;
    reg [       LINKS-1:0] ev_late_rtr_q;
    reg [       LINKS-1:0] ev_early_q;
    reg [       LINKS-1:0] ev_quota_q;
    reg [       LINKS-1:0] ev_overflow_q;
    reg [LATE_COUNT_W-1:0] increment_masked;
    reg [LATE_COUNT_W-1:0] increment_range;
    reg [LATE_COUNT_W-1:0] increment_late;
    reg [LATE_COUNT_W-1:0] increment_early;
    reg [LATE_COUNT_W-1:0] increment_quota;
    reg [LATE_COUNT_W-1:0] increment_overflow;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_masked_q   <= {LINKS{1'b0}};
            ev_range_q    <= {LINKS{1'b0}};
            ev_late_ext_q <= {LINKS{1'b0}};
            ev_late_rtr_q <= {LINKS{1'b0}};
            ev_early_q    <= {LINKS{1'b0}};
            ev_quota_q    <= {LINKS{1'b0}};
            ev_overflow_q <= {LINKS{1'b0}};
        end else begin
            ev_masked_q   <= ev_masked;
            ev_range_q    <= ev_range;
            ev_late_ext_q <= ev_late_ext;
            ev_late_rtr_q <= ev_late_rtr;
            ev_early_q    <= ev_early;
            ev_quota_q    <= ev_quota;
            ev_overflow_q <= ev_overflow;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            increment_masked   <= {LATE_COUNT_W{1'b0}};
            increment_range    <= {LATE_COUNT_W{1'b0}};
            increment_late     <= {LATE_COUNT_W{1'b0}};
            increment_early    <= {LATE_COUNT_W{1'b0}};
            increment_quota    <= {LATE_COUNT_W{1'b0}};
            increment_overflow <= {LATE_COUNT_W{1'b0}};
        end else begin
            increment_masked <= {1'b0, ones_count(ev_masked_q)};
            increment_range <= {1'b0, ones_count(ev_range_q)};
            increment_late <= {1'b0, ones_count(ev_late_ext_q)} + {1'b0, ones_count(ev_late_rtr_q)};
            increment_early <= {1'b0, ones_count(ev_early_q)};
            increment_quota <= {1'b0, ones_count(ev_quota_q)};
            increment_overflow <= {1'b0, ones_count(ev_overflow_q)};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            drop_masked   <= {DROP_W{1'b0}};
            drop_range    <= {DROP_W{1'b0}};
            drop_late     <= {DROP_W{1'b0}};
            drop_early    <= {DROP_W{1'b0}};
            drop_quota    <= {DROP_W{1'b0}};
            drop_overflow <= {DROP_W{1'b0}};
        end else if (trailer_capture) begin
            drop_masked   <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_masked};
            drop_range    <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_range};
            drop_late     <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_late};
            drop_early    <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_early};
            drop_quota    <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_quota};
            drop_overflow <= {{(DROP_W - LATE_COUNT_W) {1'b0}}, increment_overflow};
        end else begin
            drop_masked   <= add_saturate(drop_masked, increment_masked);
            drop_range    <= add_saturate(drop_range, increment_range);
            drop_late     <= add_saturate(drop_late, increment_late);
            drop_early    <= add_saturate(drop_early, increment_early);
            drop_quota    <= add_saturate(drop_quota, increment_quota);
            drop_overflow <= add_saturate(drop_overflow, increment_overflow);
        end
    end

    // ------------------------------------------------------------------------
    // Beat FIFO and output register
    // ------------------------------------------------------------------------
    reg  [     AHS_AXIS_W-1:0] beat_data_mem [0:BEAT_DEPTH-1];
    reg  [        WORDS_W-1:0] beat_words_mem[0:BEAT_DEPTH-1];
    reg  [                1:0] beat_user_mem [0:BEAT_DEPTH-1];
    reg  [     BEAT_PTR_W-1:0] beat_wr_ptr;
    reg  [     BEAT_PTR_W-1:0] beat_rd_ptr;
    reg  [   BEAT_LEVEL_W-1:0] beat_level;
    wire                       beat_pop;
    reg                        out_valid;
    reg  [     AHS_AXIS_W-1:0] out_data;
    reg  [AHS_AXIS_KEEP_W-1:0] out_keep;
    reg                        out_last;
    reg  [                1:0] out_user;
    reg  [AHS_AXIS_KEEP_W-1:0] head_keep;

    always @(posedge clk) begin
        if (beat_push) begin
            beat_data_mem[beat_wr_ptr]  <= beat_data;
            beat_words_mem[beat_wr_ptr] <= beat_words;
            beat_user_mem[beat_wr_ptr]  <= beat_user;
        end
    end

    assign beat_pop = (beat_level != {BEAT_LEVEL_W{1'b0}}) && (!out_valid || m_axis_tready);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat_wr_ptr   <= {BEAT_PTR_W{1'b0}};
            beat_rd_ptr   <= {BEAT_PTR_W{1'b0}};
            beat_level    <= {BEAT_LEVEL_W{1'b0}};
            beat_reserved <= {BEAT_LEVEL_W{1'b0}};
        end else begin
            if (beat_push) begin
                beat_wr_ptr <= beat_wr_ptr + 1'b1;
            end
            if (beat_pop) begin
                beat_rd_ptr <= beat_rd_ptr + 1'b1;
            end
            if (beat_push && !beat_pop) begin
                beat_level <= beat_level + 1'b1;
            end else if (beat_pop && !beat_push) begin
                beat_level <= beat_level - 1'b1;
            end
            beat_reserved <= beat_reserved + {{(BEAT_LEVEL_W - 1) {1'b0}}, issue} -
                {{(BEAT_LEVEL_W - 1) {1'b0}}, merge_release} - {{(BEAT_LEVEL_W - 1) {1'b0}}, beat_pop};
        end
    end

    always @(*) begin
        for (word = 0; word < AHS_BEAT_HITS; word = word + 1) begin
            head_keep[word*4+:4] = (word < beat_words_mem[beat_rd_ptr]) ? 4'hF : 4'h0;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_valid <= 1'b0;
            out_keep  <= {AHS_AXIS_KEEP_W{1'b0}};
            out_last  <= 1'b0;
            out_user  <= AHS_BEAT_DATA;
        end else if (beat_pop) begin
            out_valid <= 1'b1;
            out_keep  <= head_keep;
            out_last  <= (beat_user_mem[beat_rd_ptr] == AHS_BEAT_TRAILER);
            out_user  <= beat_user_mem[beat_rd_ptr];
        end else if (m_axis_tready) begin
            out_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (beat_pop) begin
            out_data <= beat_data_mem[beat_rd_ptr];
        end
    end

    assign m_axis_tvalid = out_valid;
    assign m_axis_tdata  = out_data;
    assign m_axis_tkeep  = out_keep;
    assign m_axis_tlast  = out_last;
    assign m_axis_tuser  = out_user;

endmodule
