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
    input wire                barrier_busy,
    input wire                flushing,
    input wire                ring_empty,
    input wire                read_busy,
    input wire                tick_steady,
    input wire                tok_valid,
    input wire [         1:0] tok_kind,
    input wire [        29:0] tok_seq,
    input wire [   BANKS-1:0] tok_ready,
    input wire [   BANKS-1:0] close_valid,
    input wire [BANKS*30-1:0] close_seq_in,
    input wire [   BANKS-1:0] probe_valid,
    input wire [   BANKS-1:0] newest_valid,
    input wire [BANKS*30-1:0] newest_seq,
    input wire [   BANKS-1:0] occupied,
    input wire                running,
    input wire                rd_cmd_valid,
    input wire [        29:0] rd_cmd_seq,
    input wire                ring_load,
    input wire [        29:0] ring_load_seq,
    input wire                skip_commit,
    input wire                flush_count,
    input wire [        29:0] flush_lead,
    input wire [        31:0] tick,
    input wire                follow_on,
    input wire [        29:0] close_target,
    input wire                epoch_start,
    input wire [        31:0] ref_time
);

    localparam [1:0] TOK_CLOSE = 2'd0;
    localparam [1:0] TOK_PROBE = 2'd2;
    localparam integer BUCKETS_I = BUCKETS;
    localparam [29:0] SPAN = BUCKETS_I[29:0];

    wire  [     29:0] ring_fill = close_seq - read_seq;
    wire              ring_ok = !ring_fill[29] && (ring_fill <= SPAN);
    wire              ring_full = (ring_fill == SPAN);
    wire              close_fire = tok_valid && (tok_kind == TOK_CLOSE);
    wire              probe_fire = tok_valid && (tok_kind == TOK_PROBE);

    // ------------------------------------------------------------------------
    // Closes each store has reported
    // ------------------------------------------------------------------------
    // Every store reports the closes sent to it, once each and in the order
    // sent. Probes are answered likewise. A probe finds its newest bucket in
    // P .. P + BUCKETS - 1, because closes clear it, and no hit at all while
    // the run is idle. Closes run from C upwards between loads, and a load finds every
    // close reported, so the oldest close not yet reported by store b is
    // C minus the closes it has pending.
    localparam WAIT_W = $clog2(BUCKETS) + 2;

    logic [      29:0] closed_last                                       [BANKS];
    logic [ BANKS-1:0] closed_any;
    logic [ BANKS-1:0] read_closed;
    logic [WAIT_W-1:0] waiting                                           [BANKS];
    logic [       1:0] probes                                            [BANKS];
    logic [ BANKS-1:0] report_ok;
    logic [ BANKS-1:0] probe_ok;
    logic              close_any;
    logic [      29:0] read_lead;
    logic [      29:0] load_lead;
    logic              load_ok;

    assign read_lead = rd_cmd_seq - close_seq;
    assign load_lead = ring_load_seq - close_seq;
    assign load_ok   = !close_any || !load_lead[29];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            closed_any <= {BANKS{1'b0}};
            close_any  <= 1'b0;
            for (int b = 0; b < BANKS; b++) begin
                closed_last[b] <= 30'd0;
                waiting[b]     <= '0;
                probes[b]      <= '0;
            end
        end else begin
            if (close_fire) begin
                close_any <= 1'b1;
            end
            for (int b = 0; b < BANKS; b++) begin
                if (close_valid[b]) begin
                    closed_any[b]  <= 1'b1;
                    closed_last[b] <= close_seq_in[b*30+:30];
                end
                waiting[b] <= waiting[b] + WAIT_W'(close_fire) - WAIT_W'(close_valid[b]);
                probes[b]  <= probes[b] + 2'(probe_fire) - 2'(probe_valid[b]);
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
            report_ok[b]   = !close_valid[b] || ((waiting[b] != '0) &&
                (close_seq_in[b*30+:30] == close_seq - 30'(waiting[b])));
            lead           = newest_seq[b*30+:30] - read_seq;
            probe_ok[b]    = !probe_valid[b] || (probes[b] != '0);
            probe_ok[b]    = probe_ok[b] && (!(probe_valid[b] && newest_valid[b]) || (lead < SPAN));
            probe_ok[b]    = probe_ok[b] && !(probe_valid[b] && !running && (newest_valid[b] || occupied[b]));
        end
    end
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Skip source and barrier toggle
    // ------------------------------------------------------------------------
    logic full_seen;
    logic release_q;
    logic clear_q;
    logic reset_seen_q;
    logic toggle_q;
    logic toggle_ok;
    logic toggle_known;

    // The toggle is crossing state, unknown until its first clear
    assign toggle_ok = !toggle_known || clear_q || xing_clear || (barrier_toggle == toggle_q) ||
        mk_release;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            full_seen    <= 1'b0;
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
                full_seen <= 1'b0;
            end else if (ring_full) begin
                full_seen <= 1'b1;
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

    // ------------------------------------------------------------------------
    // Loads against the epoch base
    // ------------------------------------------------------------------------
    // An epoch starts at the C of its barrier, and base is 0 after a reset.
    // Loads take base or a close target of at most (R - L) / 4 above it, so
    // the signed test holds while R is below 2^31.
    logic [29:0] epoch_base;
    wire  [29:0] base_lead = ring_load_seq - epoch_base;
    wire         base_ok = !ring_load || ref_time[31] || !base_lead[29];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            epoch_base <= 30'd0;
        end else if (epoch_start) begin
            epoch_base <= close_seq;
        end
    end

    // ------------------------------------------------------------------------
    // Link-domain reset during a barrier or flush
    // ------------------------------------------------------------------------
    // The link side drops the markers of a cancelled barrier, so a release
    // would take the next command's markers from the heads. Once the ring is
    // read out, the flush and barrier steps left need a probe and a few
    // cycles, well inside LEAVE_BOUND.
    localparam LEAVE_W = 9;
    localparam [LEAVE_W-1:0] LEAVE_BOUND = 9'd256;

    logic               cancel_q;
    logic               after_reset_q;
    logic [LEAVE_W-1:0] leave_wait;
    wire                busy = barrier_busy || flushing;
    wire                leave_free = ring_empty && !read_busy && (&tok_ready) && tick_steady;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cancel_q      <= 1'b0;
            after_reset_q <= 1'b0;
            leave_wait    <= {LEAVE_W{1'b0}};
        end else begin
            if (barrier_busy && link_in_reset) begin
                cancel_q <= 1'b1;
            end else if (!barrier_busy) begin
                cancel_q <= 1'b0;
            end

            if (link_in_reset) begin
                after_reset_q <= 1'b1;
            end else if (!busy) begin
                after_reset_q <= 1'b0;
            end

            if (after_reset_q && busy && leave_free && !link_in_reset) begin
                if (leave_wait != LEAVE_BOUND) begin
                    leave_wait <= leave_wait + 1'b1;
                end
            end else begin
                leave_wait <= {LEAVE_W{1'b0}};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    // Immediate forms for the formal tools, which take no concurrent
    // properties. The close reports and probes are assumed by the proof of
    // this unit and asserted in simulation only. The order proof leaves out
    // the barrier, idle-follow and reset checks. The load base check runs in
    // simulation only, because the proofs leave F free to jump, and a target
    // formed before a jump can reach a load after it.
`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!rd_cmd_valid || ((&read_closed) && read_lead[29]));
            assert (ring_ok);
            assert (!close_fire || (tok_seq == close_seq));
            assert (!ring_load || ((ring_fill == 30'd0) && load_ok));
            assert (!flush_count || (!flush_lead[29] && (flush_lead < SPAN)));
            assert (!tok_valid || (&tok_ready));
            assert (!skip_commit || full_seen);
        end
    end

`ifndef SEQ_ORDER_ONLY
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!mk_release || (&mk_valid) || link_in_reset || reset_seen_q);
            assert (!mk_release || !release_q);
            assert (toggle_ok);
            assert (follow_ok);
            assert (!mk_release || !cancel_q);
            assert (leave_wait != LEAVE_BOUND);
        end
    end
`endif
`else

    // ------------------------------------------------------------------------
    // Read after close and store reports
    // ------------------------------------------------------------------------
    a_rd_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_cmd_valid |-> (&read_closed) && read_lead[29])
    else $error("bucket %0d read before every store reported its close or at C", rd_cmd_seq);

    a_close_report :
    assert property (@(posedge clk) disable iff (!rst_n) &report_ok)
    else $error("store close report out of order");

    a_probe_window :
    assert property (@(posedge clk) disable iff (!rst_n) &probe_ok)
    else $error("probe finds a hit outside the window or while idle");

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

    a_load_forward :
    assert property (@(posedge clk) disable iff (!rst_n) ring_load |-> load_ok)
    else $error("pointer load moves C back");

    a_load_base :
    assert property (@(posedge clk) disable iff (!rst_n) base_ok)
    else $error("pointer load to %0d below the epoch base %0d", ring_load_seq, epoch_base);

    a_flush_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_count |-> !flush_lead[29] && (flush_lead < SPAN))
    else $error("flush target beyond the ring");

    a_idle_follow :
    assert property (@(posedge clk) disable iff (!rst_n) follow_ok)
    else $error("idle close pointer trails the close target");

    // ------------------------------------------------------------------------
    // Tokens and skips
    // ------------------------------------------------------------------------
    a_tok_ready :
    assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> (&tok_ready))
    else $error("token while a router is not ready");

    a_skip_source :
    assert property (@(posedge clk) disable iff (!rst_n) skip_commit |-> full_seen)
    else $error("skip without a full ring");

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

    a_cancel_no_release :
    assert property (@(posedge clk) disable iff (!rst_n) mk_release |-> !cancel_q)
    else $error("markers released for a barrier cancelled by a link-domain reset");

    a_reset_leave :
    assert property (@(posedge clk) disable iff (!rst_n) leave_wait != LEAVE_BOUND)
    else $error("barrier or flush still busy after a link-domain reset with the ring read out");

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
    .barrier_busy  (barrier_busy),
    .flushing      (flushing),
    .ring_empty    (ring_empty),
    .read_busy     (read_busy),
    .tick_steady   (tick_steady),
    .tok_valid     (tok_valid),
    .tok_kind      (tok_kind),
    .tok_seq       (tok_seq),
    .tok_ready     (tok_ready),
    .close_valid   (close_valid),
    .close_seq_in  (close_seq_in),
    .probe_valid   (probe_valid),
    .newest_valid  (newest_valid),
    .newest_seq    (newest_seq),
    .occupied      (occupied),
    .running       (running),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_seq    (rd_cmd_seq),
    .ring_load     (ring_load),
    .ring_load_seq (ring_load_seq),
    .skip_commit   (skip_commit),
    .flush_count   (flush_count),
    .flush_lead    (flush_lead),
    .tick          (tick),
    .follow_on     (follow_on),
    .close_target  (close_target),
    .epoch_start   (epoch_step),
    .ref_time      (ref_time)
);
