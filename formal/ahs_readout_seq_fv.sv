// ============================================================================
// ahs_readout_seq_fv.sv : readout sequencer environment and invariants
// ============================================================================
module ahs_readout_seq_fv #(
    parameter LINKS   = 2,
    parameter BANKS   = 2,
    parameter BUCKETS = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                link_in_reset,
    input wire [   LINKS-1:0] mk_valid,
    input wire [ LINKS*2-1:0] mk_cmd,
    input wire [LINKS*32-1:0] mk_offset,
    input wire                mk_release
);

    integer link;

    // ========================================================================
    // Environment
    // ========================================================================
    // Reset in the first cycle, free afterwards. Every other input is free
    // but for these: the stores report each close once and in the order
    // sent, a probe is answered once, after it was sent, and finds no
    // bucket written beyond the window and no hit while idle (a_close_report
    // and a_probe_window in simulation), and a run marker carries a command,
    // the same on every link, and waits at the head of its chain until
    // released or until a link-domain reset drops it.
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
    end

    always @(*) begin
        if (rst_n && started_q) begin
            assume (&ahs_readout_seq.u_chk.report_ok);
            assume (&ahs_readout_seq.u_chk.probe_ok);
        end
    end

    reg [   LINKS-1:0] mk_hold_q;
    reg [ LINKS*2-1:0] mk_cmd_q;
    reg [LINKS*32-1:0] mk_offset_q;

    always @(posedge clk) begin
        mk_hold_q   <= mk_valid & ~{LINKS{mk_release || link_in_reset || !rst_n}};
        mk_cmd_q    <= mk_cmd;
        mk_offset_q <= mk_offset;
    end

    always @(*) begin
        for (link = 0; link < LINKS; link = link + 1) begin
            if (started_q && mk_hold_q[link]) begin
                assume (mk_valid[link]);
                assume (mk_cmd[link*2+:2] == mk_cmd_q[link*2+:2]);
                assume (mk_offset[link*32+:32] == mk_offset_q[link*32+:32]);
            end
            if (mk_valid[link]) begin
                assume (mk_cmd[link*2+:2] != 2'd0);
                assume (mk_cmd[link*2+:2] == mk_cmd[1:0]);
                assume (mk_offset[link*32+:32] == mk_offset[31:0]);
            end
        end
    end

    // ========================================================================
    // Invariants for the induction
    // ========================================================================
    // verilog_format: off
    localparam [4:0] ST_IDLE         = 5'd0;
    localparam [4:0] ST_RUN          = 5'd1;
    localparam [4:0] ST_SKIP_WAIT    = 5'd2;
    localparam [4:0] ST_SKIP_CHECK   = 5'd3;
    localparam [4:0] ST_SKIP_RESULT  = 5'd5;
    localparam [4:0] ST_SKIP_DECIDE  = 5'd6;
    localparam [4:0] ST_SKIP_UNDO    = 5'd7;
    localparam [4:0] ST_FLUSH_PROBE  = 5'd8;
    localparam [4:0] ST_FLUSH_RESULT = 5'd9;
    localparam [4:0] ST_FLUSH_SCAN   = 5'd10;
    localparam [4:0] ST_FLUSH_COUNT  = 5'd11;
    localparam [4:0] ST_FLUSH_CLOSE  = 5'd12;
    localparam [4:0] ST_FLUSH_EMPTY  = 5'd13;
    localparam [4:0] ST_EPOCH        = 5'd14;
    localparam [4:0] ST_ADOPT        = 5'd15;
    localparam [4:0] ST_SETTLE       = 5'd16;
    localparam [4:0] ST_LOAD         = 5'd17;
    localparam [4:0] ST_RELEASE      = 5'd18;
    localparam [1:0] CMD_START       = 2'd1;
    localparam [1:0] CMD_TS          = 2'd2;
    localparam [1:0] CMD_DRAIN       = 2'd3;
    localparam [1:0] FLUSH_TS        = 2'd0;
    localparam [1:0] FLUSH_DRAIN     = 2'd1;
    localparam [1:0] TOK_PROBE       = 2'd2;
    // verilog_format: on

    integer bank;
    wire [ 4:0] state = ahs_readout_seq.state_q;
    wire [29:0] skip_lead = ahs_readout_seq.skip_lead_q;
    wire [ 1:0] command = ahs_readout_seq.barrier_cmd_q;
    wire [ 1:0] flush_mode = ahs_readout_seq.flush_mode_q;
    wire        flushing = (state >= ST_FLUSH_PROBE) && (state <= ST_FLUSH_EMPTY);
    wire [29:0] last_above = ahs_readout_seq.flush_last_q - ahs_readout_seq.close_q;
    wire [29:0] last_ahead = ahs_readout_seq.flush_last_q - ahs_readout_seq.read_seq;
    reg  [29:0] newest_above;
    reg  [29:0] newest_ahead;

    always @(*) begin
        if (rst_n && started_q) begin
            // the skip check runs after a full ring, on an empty one, toward
            // a target ahead
            if (state >= ST_SKIP_WAIT && state <= ST_SKIP_DECIDE) begin
                assert (ahs_readout_seq.u_chk.full_seen);
            end
            if (state >= ST_SKIP_CHECK && state <= ST_SKIP_UNDO) begin
                assert (ahs_readout_seq.u_read.fill_q == 0);
            end
            if (state >= ST_SKIP_CHECK && state <= ST_SKIP_DECIDE) begin
                assert (ahs_readout_seq.skip_target_q - ahs_readout_seq.close_q == skip_lead);
            end
            if (state > ST_SKIP_CHECK && state <= ST_SKIP_DECIDE) begin
                assert (!skip_lead[29] && (skip_lead != 30'd0));
            end

            // states of each barrier
            assert (state <= ST_RELEASE);
            assert (flush_mode != 2'd3);
            if (state == ST_ADOPT) begin
                assert (command == CMD_START);
            end
            if (state == ST_EPOCH) begin
                assert (command == CMD_TS);
            end
            if (state == ST_SETTLE || state == ST_LOAD) begin
                assert (command == CMD_START || command == CMD_TS);
            end
            if (flushing && flush_mode == FLUSH_TS) begin
                assert (command == CMD_TS);
            end
            if (flushing && flush_mode == FLUSH_DRAIN) begin
                assert (command == CMD_DRAIN);
            end
            if (state == ST_RELEASE && command == CMD_DRAIN) begin
                assert (ahs_readout_seq.u_read.fill_q == 0);
            end
            if (state == ST_IDLE) begin
                assert (!ahs_readout_seq.running_q);
            end
            if (state >= ST_RUN && state <= ST_SKIP_UNDO) begin
                assert (ahs_readout_seq.running_q);
            end

            // nothing closes before the first start after a reset
            if (ahs_readout_seq.running_q || (state == ST_RELEASE && command == CMD_START)) begin
                assert (!ahs_readout_seq.fresh_q);
            end
            if (ahs_readout_seq.fresh_q) begin
                assert (!ahs_readout_seq.u_chk.close_any);
                assert (!ahs_readout_seq.u_read.u_chk.read_any);
            end

            // an idle sequencer holds no closed bucket and closes none
            if (!ahs_readout_seq.running_q) begin
                assert (ahs_readout_seq.u_read.fill_q == 0);
                assert (state < ST_FLUSH_SCAN || state > ST_FLUSH_CLOSE);
                if (state == ST_FLUSH_RESULT) begin
                    assert (ahs_readout_seq.probe_ahead_q == {BANKS{1'b0}});
                end
            end

            if (state == ST_FLUSH_RESULT && ahs_readout_seq.flush_empty_q) begin
                assert (ahs_readout_seq.u_read.fill_q == 0);
            end

            // one probe at a time, answered in its result state
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
                assert (ahs_readout_seq.probe_done_q[bank] || !ahs_readout_seq.probe_ahead_q[bank]);
                assert (ahs_readout_seq.u_chk.probes[bank] <= 2'd1);
                if (ahs_readout_seq.u_chk.probes[bank] != 2'd0) begin
                    assert (state == ST_SKIP_RESULT || state == ST_FLUSH_RESULT);
                    assert (!ahs_readout_seq.probe_done_q[bank]);
                    assert (!ahs_readout_seq.tok_request_q);
                end
                if (ahs_readout_seq.tok_request_q && ahs_readout_seq.tok_kind_q == TOK_PROBE) begin
                    assert (state == ST_SKIP_RESULT || state == ST_FLUSH_RESULT);
                    assert (ahs_readout_seq.u_chk.probes[bank] == 2'd0);
                    assert (!ahs_readout_seq.probe_done_q[bank]);
                end
            end

            // probed newest buckets lie in C .. P + BUCKETS - 1
            if (state >= ST_FLUSH_RESULT && state <= ST_FLUSH_COUNT) begin
                for (bank = 0; bank < BANKS; bank = bank + 1) begin
                    newest_above = ahs_readout_seq.probe_newest_q[bank] - ahs_readout_seq.close_q;
                    newest_ahead = ahs_readout_seq.probe_newest_q[bank] - ahs_readout_seq.read_seq;
                    if (ahs_readout_seq.probe_ahead_q[bank]) begin
                        assert (!newest_above[29] && (newest_ahead < BUCKETS));
                    end
                end
            end
            if ((state == ST_FLUSH_SCAN || state == ST_FLUSH_COUNT) && ahs_readout_seq.flush_any_q) begin
                assert (!last_above[29] && (last_ahead < BUCKETS));
            end

            assert (ahs_readout_seq.u_read.u_chk.close_ptr == ahs_readout_seq.close_q);
            assert (ahs_readout_seq.tok_kind_q != 2'd0);
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
                assert (ahs_readout_seq.u_chk.waiting[bank] == ahs_readout_seq.u_read.u_chk.waiting[bank]);
                if (ahs_readout_seq.u_read.fill_q > ahs_readout_seq.u_read.unreported_q[bank]) begin
                    assert (ahs_readout_seq.u_chk.closed_any[bank]);
                    assert (ahs_readout_seq.u_chk.closed_last[bank] ==
                            ahs_readout_seq.close_q - ahs_readout_seq.u_read.unreported_q[bank] - 30'd1);
                end
            end
        end
    end

endmodule

bind ahs_readout_seq ahs_readout_seq_fv #(
    .LINKS  (LINKS),
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS)
) u_seq_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_in_reset(link_in_reset),
    .mk_valid     (mk_valid),
    .mk_cmd       (mk_cmd),
    .mk_offset    (mk_offset),
    .mk_release   (mk_release)
);
