// ============================================================================
// ahs_readout_seq_chk.sv : readout sequencer order and window checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_readout_seq_chk #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256
) (
    input wire                clk,
    input wire                rst_n,
    input wire                link_in_reset,
    input wire                xing_clear,
    input wire [        29:0] close_seq,
    input wire [        29:0] read_seq,
    input wire [   LINKS-1:0] mk_valid,
    input wire                mk_release,
    input wire                barrier_toggle,
    input wire                tok_valid,
    input wire [         1:0] tok_kind,
    input wire [        29:0] tok_seq,
    input wire [   BANKS-1:0] tok_ready,
    input wire [   BANKS-1:0] close_valid,
    input wire [BANKS*30-1:0] close_seq_in,
    input wire                rd_cmd_valid,
    input wire [        29:0] rd_cmd_seq,
    input wire [   BANKS-1:0] rd_cmd_ready,
    input wire                desc_valid,
    input wire                desc_ready,
    input wire [        29:0] desc_seq,
    input wire [        29:0] desc_bucket,
    input wire [         7:0] desc_epoch,
    input wire [        31:0] desc_skipped,
    input wire [ BANKS*7-1:0] desc_count,
    input wire                desc_lost,
    input wire                ring_load,
    input wire                skip_commit,
    input wire                flush_count,
    input wire [        29:0] flush_lead,
    input wire                fifo_push,
    input wire [        31:0] tick,
    input wire                follow_on,
    input wire [        29:0] close_target,
    input wire                fifo_full
);

    localparam [1:0] TOK_CLOSE = 2'd0;
    localparam integer BUCKETS_I = BUCKETS;
    localparam [29:0] SPAN = BUCKETS_I[29:0];

    wire  [     29:0] ring_fill = close_seq - read_seq;
    wire              ring_ok = !ring_fill[29] && (ring_fill <= SPAN);
    wire              ring_full = (ring_fill == SPAN);
    wire              close_fire = tok_valid && (tok_kind == TOK_CLOSE);
    wire              desc_fire = desc_valid && desc_ready;

    // ------------------------------------------------------------------------
    // Last close each store has reported
    // ------------------------------------------------------------------------
    logic [     29:0] closed_last                                       [BANKS];
    logic [BANKS-1:0] closed_any;
    logic [BANKS-1:0] read_closed;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            closed_any <= {BANKS{1'b0}};
            for (int b = 0; b < BANKS; b++) closed_last[b] <= 30'd0;
        end else begin
            for (int b = 0; b < BANKS; b++) begin
                if (close_valid[b]) begin
                    closed_any[b]  <= 1'b1;
                    closed_last[b] <= close_seq_in[b*30+:30];
                end
            end
        end
    end

    // Only the sign of the difference is used.
    /* verilator lint_off UNUSEDSIGNAL */
    always_comb begin
        for (int b = 0; b < BANKS; b++) begin
            logic [29:0] lead;
            lead           = closed_last[b] - rd_cmd_seq;
            read_closed[b] = closed_any[b] && !lead[29];
        end
    end
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Descriptor order and skip source
    // ------------------------------------------------------------------------
    logic        desc_any;
    logic [29:0] desc_last;
    logic        jumped;
    logic        full_seen;
    logic        skip_pending;
    logic        skip_in_desc;
    logic [29:0] desc_lead;
    logic        desc_next;
    logic        desc_after;
    logic        release_q;
    logic        clear_q;
    logic        reset_seen_q;
    logic        toggle_q;
    logic        toggle_ok;
    logic        toggle_known;

    // The toggle is crossing state, unknown until its first clear
    assign toggle_ok = !toggle_known || clear_q || xing_clear || (barrier_toggle == toggle_q) ||
        mk_release;

    assign desc_lead = desc_seq - desc_last;
    assign desc_next = !desc_any || jumped || (desc_lead == 30'd1);
    assign desc_after = !desc_any || (!desc_lead[29] && (desc_lead != 30'd0));

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            desc_any     <= 1'b0;
            desc_last    <= 30'd0;
            jumped       <= 1'b0;
            full_seen    <= 1'b0;
            skip_pending <= 1'b0;
            skip_in_desc <= 1'b0;
            release_q    <= 1'b0;
            clear_q      <= 1'b1;
            reset_seen_q <= 1'b0;
            toggle_q     <= 1'b0;
            toggle_known <= 1'b0;
        end else begin
            release_q    <= mk_release;
            clear_q      <= xing_clear;
            reset_seen_q <= link_in_reset;
            toggle_q     <= barrier_toggle;
            if (xing_clear) begin
                toggle_known <= 1'b1;
            end

            if (ring_load) begin
                jumped <= 1'b1;
            end else if (desc_fire) begin
                jumped <= 1'b0;
            end

            if (desc_fire) begin
                desc_any  <= 1'b1;
                desc_last <= desc_seq;
            end

            if (ring_load) begin
                full_seen <= 1'b0;
            end else if (ring_full) begin
                full_seen <= 1'b1;
            end

            if (skip_commit) begin
                skip_pending <= 1'b1;
            end else if (rd_cmd_valid) begin
                skip_pending <= 1'b0;
            end

            if (rd_cmd_valid) begin
                skip_in_desc <= skip_pending;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Idle follow: with time moving one tick at a time, C trails the close
    // target by at most one bucket, so no comparison spans 2^29
    // ------------------------------------------------------------------------
    localparam QUIET_CYCLES = 8;

    logic [31:0] tick_q;
    logic [ 3:0] quiet;
    logic [29:0] follow_lead;
    logic        follow_ok;
    wire  [31:0] tick_step = tick - tick_q;

    assign follow_lead = close_target - close_seq;
    assign follow_ok   = (quiet != QUIET_CYCLES) || follow_lead[29] || (follow_lead <= 30'd1);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tick_q <= 32'd0;
            quiet  <= 4'd0;
        end else begin
            tick_q <= tick;
            if (!follow_on || (tick_step > 32'd1)) begin
                quiet <= 4'd0;
            end else if (quiet != QUIET_CYCLES) begin
                quiet <= quiet + 4'd1;
            end
        end
    end

    a_idle_follow :
    assert property (@(posedge clk) disable iff (!rst_n) follow_ok)
    else $error("idle close pointer trails the close target");

    // ------------------------------------------------------------------------
    // Window and pointers
    // ------------------------------------------------------------------------
    a_ring_window :
    assert property (@(posedge clk) disable iff (!rst_n) ring_ok)
    else $error("close pointer outside P .. P + BUCKETS");

    a_close_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) close_fire |-> (tok_seq == close_seq))
    else $error("close token is not for bucket C");

    a_load_empty :
    assert property (@(posedge clk) disable iff (!rst_n) ring_load |-> (ring_fill == 30'd0))
    else $error("pointer load with closed buckets unread");

    a_flush_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_count |-> !flush_lead[29] && (flush_lead < SPAN))
    else $error("flush target beyond the ring");

    a_epoch_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
    else $error("epoch start pushed into a full FIFO");

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_tok_ready :
    assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> (&tok_ready))
    else $error("token while a router is not ready");

    a_rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (&rd_cmd_ready))
    else $error("read command while a store is not ready");

    a_rd_is_p :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (rd_cmd_seq == read_seq))
    else $error("read command is not for bucket P");

    a_rd_closed :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (&read_closed))
    else $error("bucket read before every store reported its close");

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

    a_desc_order :
    assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> desc_next && desc_after)
    else $error("descriptor sequence number does not follow the previous one");

    a_skip_source :
    assert property (@(posedge clk) disable iff (!rst_n) skip_commit |-> full_seen)
    else $error("skip without a full ring");

    a_skip_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && (desc_skipped != 32'd0) |-> skip_in_desc)
    else $error("skipped count without a skip");

    // ------------------------------------------------------------------------
    // Barriers
    // ------------------------------------------------------------------------
    // Markers left by a link-domain reset are released without a barrier.
    a_release_markers :
    assert property (@(posedge clk) disable iff (!rst_n)
        mk_release |-> (&mk_valid) || link_in_reset || reset_seen_q)
    else $error("markers released before every link stopped");

    a_release_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) mk_release |-> !release_q)
    else $error("release longer than one cycle");

    a_toggle_at_release :
    assert property (@(posedge clk) disable iff (!rst_n) toggle_ok)
    else $error("barrier toggle without a release");

`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (ring_ok);
            assert (!close_fire || (tok_seq == close_seq));
            assert (!ring_load || (ring_fill == 30'd0));
            assert (!flush_count || (!flush_lead[29] && (flush_lead < SPAN)));
            assert (!fifo_push || !fifo_full);
            assert (!tok_valid || (&tok_ready));
            assert (!rd_cmd_valid || (&rd_cmd_ready));
            assert (!rd_cmd_valid || (rd_cmd_seq == read_seq));
            assert (!rd_cmd_valid || (&read_closed));
            assert (!desc_fire || (desc_next && desc_after));
            assert (!skip_commit || full_seen);
            assert (!desc_valid || (desc_skipped == 32'd0) || skip_in_desc);
            assert (!mk_release || (&mk_valid) || link_in_reset || reset_seen_q);
            assert (!mk_release || !release_q);
            assert (toggle_ok);
            assert (follow_ok);
        end
    end
`endif

endmodule

bind ahs_readout_seq ahs_readout_seq_chk #(
    .LINKS  (LINKS),
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_in_reset (link_in_reset),
    .xing_clear    (xing_clear),
    .close_seq     (close_seq),
    .read_seq      (read_seq),
    .mk_valid      (mk_valid),
    .mk_release    (mk_release),
    .barrier_toggle(barrier_toggle),
    .tok_valid     (tok_valid),
    .tok_kind      (tok_kind),
    .tok_seq       (tok_seq),
    .tok_ready     (tok_ready),
    .close_valid   (close_valid),
    .close_seq_in  (close_seq_in),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_seq    (rd_cmd_seq),
    .rd_cmd_ready  (rd_cmd_ready),
    .desc_valid    (desc_valid),
    .desc_ready    (desc_ready),
    .desc_seq      (desc_seq),
    .desc_bucket   (desc_bucket),
    .desc_epoch    (desc_epoch),
    .desc_skipped  (desc_skipped),
    .desc_count    (desc_count),
    .desc_lost     (desc_lost),
    .ring_load     (ring_load),
    .skip_commit   (skip_commit),
    .flush_count   (flush_count),
    .flush_lead    (flush_lead),
    .fifo_push     (epoch_push),
    .tick          (tick),
    .follow_on     (follow_on),
    .close_target  (target_q),
    .fifo_full     (fifo_full)
);
