// ============================================================================
// ahs_seq_read_chk.sv : read command and descriptor checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_seq_read_chk #(
    parameter BANKS   = 4,
    parameter BUCKETS = 256
) (
    input wire               clk,
    input wire               rst_n,
    input wire               close_fire,
    input wire [       29:0] read_seq,
    input wire               ring_load,
    input wire [       29:0] ring_load_seq,
    input wire               skip_commit,
    input wire [       29:0] slice_base,
    input wire [        7:0] slice_epoch,
    input wire               slice_issue,
    input wire [  BANKS-1:0] close_valid,
    input wire               rd_cmd_valid,
    input wire [       29:0] rd_cmd_seq,
    input wire [  BANKS-1:0] rd_cmd_ready,
    input wire               desc_valid,
    input wire               desc_ready,
    input wire [       29:0] desc_seq,
    input wire [       29:0] desc_bucket,
    input wire [        7:0] desc_epoch,
    input wire [       31:0] desc_skipped,
    input wire [BANKS*7-1:0] desc_count,
    input wire               desc_lost
);

    localparam WAIT_W = $clog2(BUCKETS) + 2;

    wire desc_fire = desc_valid && desc_ready;

    // ------------------------------------------------------------------------
    // Close pointer and closes not yet reported
    // ------------------------------------------------------------------------
    // C is rebuilt from the closes and loads. Stores report closes in the
    // order they were sent, so bank b has reported every bucket below
    // C minus its waiting closes.
    logic [        29:0] close_ptr;
    logic [WAIT_W-1:0] waiting     [BANKS];
    logic [ BANKS-1:0] read_closed;
    logic              read_open;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_ptr <= 30'd0;
            for (int b = 0; b < BANKS; b++) waiting[b] <= '0;
        end else begin
            if (ring_load) begin
                close_ptr <= ring_load_seq;
            end else if (close_fire) begin
                close_ptr <= close_ptr + 30'd1;
            end
            for (int b = 0; b < BANKS; b++) begin
                waiting[b] <= waiting[b] + WAIT_W'(close_fire) - WAIT_W'(close_valid[b]);
            end
        end
    end

    // Only the signs of the differences are used.
    /* verilator lint_off UNUSEDSIGNAL */
    always_comb begin
        logic [29:0] lead;
        for (int b = 0; b < BANKS; b++) begin
            lead           = close_ptr - 30'(waiting[b]) - rd_cmd_seq - 30'd1;
            read_closed[b] = !lead[29];
        end
        lead      = rd_cmd_seq - close_ptr;
        read_open = !lead[29];
    end
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Read order
    // ------------------------------------------------------------------------
    // Sequence numbers compare by their signed difference, so a read that
    // follows a load of 2^28 buckets or more past the last read is not
    // compared with it.
    logic        read_any;
    logic [29:0] read_last;
    logic [29:0] read_step;
    logic        read_far;
    logic [29:0] load_step;

    assign read_step = rd_cmd_seq - read_last - 30'd1;
    assign load_step = ring_load_seq - read_last;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_any  <= 1'b0;
            read_last <= 30'd0;
            read_far  <= 1'b0;
        end else begin
            if (rd_cmd_valid) begin
                read_any  <= 1'b1;
                read_last <= rd_cmd_seq;
            end

            if (rd_cmd_valid) begin
                read_far <= 1'b0;
            end else if (ring_load && (load_step[29] || load_step[28])) begin
                read_far <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Descriptor order, label and skip report
    // ------------------------------------------------------------------------
    logic        desc_any;
    logic [29:0] desc_last;
    logic        jumped;
    logic        desc_jumped;
    logic        desc_far;
    logic        skip_pending;
    logic        skip_in_desc;
    logic [29:0] desc_lead;
    logic        desc_next;
    logic        desc_after;
    logic [29:0] label_bucket;
    logic [ 7:0] label_epoch;
    logic        label_ok;

    assign desc_lead  = desc_seq - desc_last;
    assign desc_next  = !desc_any || desc_jumped || (desc_lead == 30'd1);
    assign desc_after = !desc_any || desc_far || (!desc_lead[29] && (desc_lead != 30'd0));
    assign label_ok   = (desc_bucket == label_bucket) && (desc_epoch == label_epoch);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            desc_any     <= 1'b0;
            desc_last    <= 30'd0;
            jumped       <= 1'b0;
            desc_jumped  <= 1'b0;
            desc_far     <= 1'b0;
            skip_pending <= 1'b0;
            skip_in_desc <= 1'b0;
            label_bucket <= 30'd0;
            label_epoch  <= 8'd0;
        end else begin
            // A load between two reads lets the next descriptor jump
            if (ring_load) begin
                jumped <= 1'b1;
            end else if (rd_cmd_valid) begin
                jumped <= 1'b0;
            end

            if (desc_fire) begin
                desc_any  <= 1'b1;
                desc_last <= desc_seq;
            end

            if (skip_commit) begin
                skip_pending <= 1'b1;
            end else if (rd_cmd_valid) begin
                skip_pending <= 1'b0;
            end

            if (rd_cmd_valid) begin
                skip_in_desc <= skip_pending;
                desc_jumped  <= jumped;
                desc_far     <= read_far;
            end

            if (slice_issue) begin
                label_bucket <= rd_cmd_seq - slice_base;
                label_epoch  <= slice_epoch;
            end
        end
    end

    // Immediate forms for the formal tools, which take no concurrent
    // properties
`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!rd_cmd_valid || (&rd_cmd_ready));
            assert (!rd_cmd_valid || (rd_cmd_seq == read_seq));
            assert (!rd_cmd_valid || (!read_open && (&read_closed)));
            assert (!(rd_cmd_valid && read_any && !read_far) || !read_step[29]);
            assert (!desc_fire || (desc_next && desc_after));
            assert (!desc_valid || label_ok);
            assert (!desc_valid || (desc_skipped == 32'd0) || skip_in_desc);
        end
    end
`else

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (&rd_cmd_ready))
    else $error("read command while a store is not ready");

    a_rd_is_p :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (rd_cmd_seq == read_seq))
    else $error("read command is not for bucket P");

    a_desc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && !desc_ready |=> desc_valid && $stable(
        desc_seq
    ) && $stable(
        desc_bucket
    ) && $stable(
        desc_epoch
    ) && $stable(
        desc_skipped
    ) && $stable(
        desc_count
    ) && $stable(
        desc_lost
    ))
    else $error("descriptor changed or withdrawn while waiting");

    // ------------------------------------------------------------------------
    // Read after close and slice order
    // ------------------------------------------------------------------------
    a_read_after_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_cmd_valid |-> !read_open && (&read_closed))
    else $error("bucket %0d read before every store reported its close", rd_cmd_seq);

    a_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_cmd_valid && read_any && !read_far |-> !read_step[29])
    else $error("bucket %0d read after bucket %0d", rd_cmd_seq, read_last);

    a_desc_order :
    assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> desc_next && desc_after)
    else $error("descriptor sequence number does not follow the previous one");

    a_desc_label :
    assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> label_ok)
    else $error("descriptor label differs from the epoch table at its read");

    a_skip_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && (desc_skipped != 32'd0) |-> skip_in_desc)
    else $error("skipped count without a skip");

`endif

endmodule

bind ahs_seq_read ahs_seq_read_chk #(
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .close_fire   (close_fire),
    .read_seq     (read_seq),
    .ring_load    (ring_load),
    .ring_load_seq(ring_load_seq),
    .skip_commit  (skip_commit),
    .slice_base   (slice_base),
    .slice_epoch  (slice_epoch),
    .slice_issue  (slice_issue),
    .close_valid  (close_valid),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_seq   (rd_cmd_seq),
    .rd_cmd_ready (rd_cmd_ready),
    .desc_valid   (desc_valid),
    .desc_ready   (desc_ready),
    .desc_seq     (desc_seq),
    .desc_bucket  (desc_bucket),
    .desc_epoch   (desc_epoch),
    .desc_skipped (desc_skipped),
    .desc_count   (desc_count),
    .desc_lost    (desc_lost)
);
