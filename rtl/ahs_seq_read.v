// ============================================================================
// ahs_seq_read.v : read pointer, read commands and slice descriptors
// ============================================================================
module ahs_seq_read #(
    parameter BANKS   = 4,
    parameter BUCKETS = 256
) (
    input wire clk,
    input wire rst_n,

    // close side
    input wire        close_fire,
    input wire        ring_load,
    input wire [29:0] ring_load_seq,
    input wire        skip_commit,
    input wire [29:0] skip_count,

    // ring state
    output wire [29:0] read_seq,
    output wire [29:0] window_end,
    output wire        ring_full,
    output wire        ring_empty,
    output wire        read_busy,

    // slice label from the epoch table
    input  wire [29:0] slice_base,
    input  wire [ 7:0] slice_epoch,
    output wire        slice_issue,

    // store results and read commands
    input  wire [  BANKS-1:0] close_valid,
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
    input  wire               desc_ready
);

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    localparam FILL_W = $clog2(BUCKETS) + 1;
    localparam COUNT_W = 7;
    localparam SKIP_W = 32;

    localparam integer BUCKETS_I = BUCKETS;
    localparam [FILL_W-1:0] FILL_FULL = BUCKETS_I[FILL_W-1:0];
    localparam [AHS_SEQ_W-1:0] RING_SPAN = BUCKETS_I[AHS_SEQ_W-1:0];

    integer                     b;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg     [    AHS_SEQ_W-1:0] read_q;
    reg     [    AHS_SEQ_W-1:0] window_end_q;
    reg     [       FILL_W-1:0] fill_q;
    reg     [       FILL_W-1:0] unreported_q    [0:BANKS-1];

    reg                         rd_busy_q;
    reg     [        BANKS-1:0] rd_count_seen_q;
    reg     [        BANKS-1:0] rd_done_q;
    reg     [BANKS*COUNT_W-1:0] rd_count_q;
    reg     [        BANKS-1:0] rd_lost_q;
    reg     [    AHS_SEQ_W-1:0] rd_seq_q;
    reg     [    AHS_SEQ_W-1:0] rd_base_q;
    reg     [    AHS_SEQ_W-1:0] rd_bucket_q;
    reg     [  AHS_EPOCH_W-1:0] rd_epoch_q;
    reg     [       SKIP_W-1:0] rd_skip_q;
    reg     [       SKIP_W-1:0] skip_pending_q;
    reg                         desc_sent_q;

    wire                        rd_issue;

    assign ring_full  = (fill_q == FILL_FULL);
    assign ring_empty = (fill_q == {FILL_W{1'b0}});

    // ------------------------------------------------------------------------
    // Read pointer and ring fill
    // ------------------------------------------------------------------------
    wire [BANKS-1:0] rd_done_all;
    wire [BANKS-1:0] bank_closed;
    wire             rd_finish;
    wire [ SKIP_W:0] skip_sum;

    assign rd_done_all = rd_done_q | rd_done;
    assign rd_finish   = rd_busy_q && (&rd_done_all);
    assign skip_sum    = {1'b0, skip_pending_q} + {{(SKIP_W + 1 - AHS_SEQ_W) {1'b0}}, skip_count};

    genvar g;
    generate
        for (g = 0; g < BANKS; g = g + 1) begin : g_closed
            assign bank_closed[g] = (unreported_q[g] < fill_q);
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_q       <= {AHS_SEQ_W{1'b0}};
            window_end_q <= RING_SPAN;
            fill_q       <= {FILL_W{1'b0}};
            for (b = 0; b < BANKS; b = b + 1) begin
                unreported_q[b] <= {FILL_W{1'b0}};
            end
        end else begin
            window_end_q <= read_q + RING_SPAN;

            if (ring_load) begin
                read_q <= ring_load_seq;
            end else if (rd_finish) begin
                read_q <= read_q + 1'b1;
            end

            if (ring_load) begin
                fill_q <= {FILL_W{1'b0}};
            end else if (close_fire && !rd_finish) begin
                fill_q <= fill_q + 1'b1;
            end else if (rd_finish && !close_fire) begin
                fill_q <= fill_q - 1'b1;
            end

            // Closes each store has not yet reported
            for (b = 0; b < BANKS; b = b + 1) begin
                if (close_fire && !close_valid[b]) begin
                    unreported_q[b] <= unreported_q[b] + 1'b1;
                end else if (close_valid[b] && !close_fire) begin
                    unreported_q[b] <= unreported_q[b] - 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read commands and descriptors
    // ------------------------------------------------------------------------
    // Bucket P has closed in a store once that store has fewer unreported
    // closes than there are closed, unread buckets.
    assign rd_issue = !rd_busy_q && !ring_empty && (&bank_closed) && desc_sent_q && desc_ready &&
                      (&rd_cmd_ready);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_busy_q       <= 1'b0;
            rd_count_seen_q <= {BANKS{1'b0}};
            rd_done_q       <= {BANKS{1'b0}};
            rd_count_q      <= {BANKS * COUNT_W{1'b0}};
            rd_lost_q       <= {BANKS{1'b0}};
            rd_seq_q        <= {AHS_SEQ_W{1'b0}};
            rd_base_q       <= {AHS_SEQ_W{1'b0}};
            rd_bucket_q     <= {AHS_SEQ_W{1'b0}};
            rd_epoch_q      <= {AHS_EPOCH_W{1'b0}};
            rd_skip_q       <= {SKIP_W{1'b0}};
            skip_pending_q  <= {SKIP_W{1'b0}};
            desc_sent_q     <= 1'b1;
        end else begin
            rd_bucket_q <= rd_seq_q - rd_base_q;

            if (rd_issue) begin
                rd_busy_q       <= 1'b1;
                rd_count_seen_q <= {BANKS{1'b0}};
                rd_done_q       <= {BANKS{1'b0}};
                rd_seq_q        <= read_q;
                rd_base_q       <= slice_base;
                rd_epoch_q      <= slice_epoch;
                rd_skip_q       <= skip_pending_q;
                skip_pending_q  <= {SKIP_W{1'b0}};
                desc_sent_q     <= 1'b0;
            end else begin
                if (rd_finish) begin
                    rd_busy_q <= 1'b0;
                end

                for (b = 0; b < BANKS; b = b + 1) begin
                    if (rd_busy_q && rd_count_valid[b] && !rd_count_seen_q[b]) begin
                        rd_count_seen_q[b]             <= 1'b1;
                        rd_count_q[b*COUNT_W+:COUNT_W] <= rd_count[b*COUNT_W+:COUNT_W];
                        rd_lost_q[b]                   <= rd_lost[b];
                    end
                    if (rd_busy_q && rd_done[b]) begin
                        rd_done_q[b] <= 1'b1;
                    end
                end

                if (desc_valid && desc_ready) begin
                    desc_sent_q <= 1'b1;
                end

                // Skipped buckets are reported in the next descriptor
                if (skip_commit) begin
                    skip_pending_q <= skip_sum[SKIP_W] ? {SKIP_W{1'b1}} : skip_sum[SKIP_W-1:0];
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign read_seq     = read_q;
    assign window_end   = window_end_q;
    assign read_busy    = rd_busy_q;
    assign slice_issue  = rd_issue;

    assign rd_cmd_valid = rd_issue;
    assign rd_cmd_seq   = read_q;

    assign desc_valid   = !desc_sent_q && (&rd_count_seen_q);
    assign desc_seq     = rd_seq_q;
    assign desc_bucket  = rd_bucket_q;
    assign desc_epoch   = rd_epoch_q;
    assign desc_skipped = rd_skip_q;
    assign desc_count   = rd_count_q;
    assign desc_lost    = |rd_lost_q;

endmodule
