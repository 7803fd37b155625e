// ============================================================================
// ahs_top_chk.sv : hit accounting, slice order and progress checks
// ============================================================================
// The assertions sample the sort reset in disable iff while the counters
// reset on it asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_top_chk #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire                sort_clk,
    input wire                sort_rst_n,
    input wire [   LINKS-1:0] ext_valid,
    input wire [   LINKS-1:0] ext_ready,
    input wire [   LINKS-1:0] ev_late_rtr,
    input wire [   LINKS-1:0] ev_quota,
    input wire [   LINKS-1:0] ev_overflow,
    input wire [   LINKS-1:0] ev_stored,
    input wire                tok_valid,
    input wire [         1:0] tok_kind,
    input wire [        29:0] close_seq,
    input wire [   BANKS-1:0] st_close_valid,
    input wire [BANKS*30-1:0] st_close_seq,
    input wire                rd_cmd_valid,
    input wire [        29:0] rd_cmd_seq,
    input wire                seq_running,
    input wire                seq_flushing,
    input wire                seq_barrier_busy,
    input wire                m_axis_tvalid,
    input wire                m_axis_tready,
    input wire [       255:0] m_axis_tdata,
    input wire [        31:0] m_axis_tkeep,
    input wire                m_axis_tlast,
    input wire [         1:0] m_axis_tuser
);

    // verilog_format: off
    localparam       INDEX_W   = $clog2(BUCKETS);
    localparam       QUIET     = 8;
    localparam       PROGRESS  = 2 * SLOTS + 32;
    localparam [1:0] TOK_CLOSE = 2'd0;
    localparam [1:0] BEAT_DATA = 2'd0;
    localparam [1:0] BEAT_HEAD = 2'd1;
    // verilog_format: on

    wire         beat = m_axis_tvalid && m_axis_tready;

    // ------------------------------------------------------------------------
    // Hit accounting
    // ------------------------------------------------------------------------
    logic [31:0] accepted;
    logic [31:0] dropped;
    logic [31:0] stored;
    logic [31:0] output_hits;
    logic [31:0] accepted_now;
    logic [31:0] dropped_now;
    logic [31:0] stored_now;
    logic [31:0] output_now;
    logic [ 4:0] quiet;
    wire         idle_point = (quiet >= QUIET);

    always_comb begin
        accepted_now = '0;
        dropped_now  = '0;
        stored_now   = '0;
        output_now   = '0;
        for (int link = 0; link < LINKS; link++) begin
            accepted_now += 32'(ext_valid[link] && ext_ready[link]);
            dropped_now += 32'(ev_late_rtr[link]) + 32'(ev_quota[link]) + 32'(ev_overflow[link]);
            stored_now += 32'(ev_stored[link]);
        end
        if (beat && m_axis_tuser == BEAT_DATA) begin
            for (int word = 0; word < 8; word++) begin
                output_now += 32'(m_axis_tkeep[word*4]);
            end
        end
    end

    // The block is idle and flushed once the sequencer has been idle, with
    // no hit taken and no beat offered, for QUIET cycles.
    always_ff @(posedge sort_clk or negedge sort_rst_n) begin
        if (!sort_rst_n) begin
            accepted    <= '0;
            dropped     <= '0;
            stored      <= '0;
            output_hits <= '0;
            quiet       <= '0;
        end else begin
            accepted    <= accepted + accepted_now;
            dropped     <= dropped + dropped_now;
            stored      <= stored + stored_now;
            output_hits <= output_hits + output_now;
            if ((|(ext_valid & ext_ready)) || m_axis_tvalid || seq_running || seq_barrier_busy ||
                seq_flushing) begin
                quiet <= '0;
            end else if (quiet != '1) begin
                quiet <= quiet + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Closed buckets per bank
    // ------------------------------------------------------------------------
    logic [BUCKETS-1:0] closed                               [BANKS];
    logic [  BANKS-1:0] read_closed;
    wire  [INDEX_W-1:0] read_index = rd_cmd_seq[INDEX_W-1:0];
    wire  [       29:0] read_lead = rd_cmd_seq - close_seq;

    always_ff @(posedge sort_clk or negedge sort_rst_n) begin
        if (!sort_rst_n) begin
            for (int bank = 0; bank < BANKS; bank++) begin
                closed[bank] <= '0;
            end
        end else begin
            for (int bank = 0; bank < BANKS; bank++) begin
                for (int index = 0; index < BUCKETS; index++) begin
                    if (rd_cmd_valid && read_index == INDEX_W'(index)) begin
                        closed[bank][index] <= 1'b0;
                    end else if (st_close_valid[bank] &&
                                 st_close_seq[bank*30+:INDEX_W] == INDEX_W'(index)) begin
                        closed[bank][index] <= 1'b1;
                    end
                end
            end
        end
    end

    always_comb begin
        for (int bank = 0; bank < BANKS; bank++) begin
            read_closed[bank] = closed[bank][read_index];
        end
    end

    // ------------------------------------------------------------------------
    // Slice order
    // ------------------------------------------------------------------------
    logic header_seen;
    logic [29:0] last_seq;
    logic [29:0] last_bucket;
    logic [7:0] last_epoch;
    wire header = beat && (m_axis_tuser == BEAT_HEAD);
    wire [29:0] header_seq = m_axis_tdata[96+:30];
    wire [29:0] header_bucket = m_axis_tdata[32+:30];
    wire [7:0] header_epoch = m_axis_tdata[16+:8];
    wire [29:0] seq_step = header_seq - last_seq;
    wire [29:0] bucket_step = header_bucket - last_bucket;
    wire [7:0] epoch_step = header_epoch - last_epoch;
    wire         order_ok = !header_seen || ((seq_step != '0) && !seq_step[29] &&
        ((epoch_step == '0) ? ((bucket_step != '0) && !bucket_step[29]) : !epoch_step[7]));

    always_ff @(posedge sort_clk or negedge sort_rst_n) begin
        if (!sort_rst_n) begin
            header_seen <= 1'b0;
            last_seq    <= '0;
            last_bucket <= '0;
            last_epoch  <= '0;
        end else if (header) begin
            header_seen <= 1'b1;
            last_seq    <= header_seq;
            last_bucket <= header_bucket;
            last_epoch  <= header_epoch;
        end
    end

    // ------------------------------------------------------------------------
    // Progress
    // ------------------------------------------------------------------------
    // Every close gives one slice, in close order. The oldest pending slice
    // is timed from its close, or from the trailer before it, and the check
    // is dropped until the queue empties once the output has stalled.
    logic [15:0] pending;
    logic [ 7:0] waited;
    logic        stalled;
    wire         close_fire = tok_valid && (tok_kind == TOK_CLOSE);
    wire         trailer = beat && m_axis_tlast;

    always_ff @(posedge sort_clk or negedge sort_rst_n) begin
        if (!sort_rst_n) begin
            pending <= '0;
            waited  <= '0;
            stalled <= 1'b0;
        end else begin
            pending <= pending + 16'(close_fire) - 16'(trailer);
            if (trailer || (pending == '0)) begin
                waited <= '0;
            end else if (waited != '1) begin
                waited <= waited + 1'b1;
            end
            if (pending == '0 && !close_fire) begin
                stalled <= 1'b0;
            end else if (m_axis_tvalid && !m_axis_tready) begin
                stalled <= 1'b1;
            end
        end
    end

    // Properties keep their layout, because the formatter splits them
    // verilog_format: off
    a_accounting :
    assert property (@(posedge sort_clk) disable iff (!sort_rst_n)
        idle_point |-> (accepted == output_hits + dropped) && (stored == output_hits))
    else $error("idle with %0d hits accepted, %0d output, %0d dropped, %0d stored",
                accepted, output_hits, dropped, stored);

    a_read_after_close :
    assert property (@(posedge sort_clk) disable iff (!sort_rst_n)
        rd_cmd_valid |-> (&read_closed) && read_lead[29])
    else $error("bucket %0d read before it closed", rd_cmd_seq);

    a_slice_order :
    assert property (@(posedge sort_clk) disable iff (!sort_rst_n)
        header |-> order_ok)
    else $error("slice %0d after slice %0d", header_seq, last_seq);

    a_no_extra_slice :
    assert property (@(posedge sort_clk) disable iff (!sort_rst_n)
        trailer |-> (pending != '0) || close_fire)
    else $error("slice without a close");

    a_progress :
    assert property (@(posedge sort_clk) disable iff (!sort_rst_n)
        (pending != '0) && !stalled |-> (waited < PROGRESS))
    else $error("closed bucket waiting %0d cycles for its trailer", waited);
    // verilog_format: on

endmodule

bind ahs_top ahs_top_chk #(
    .LINKS  (LINKS),
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS)
) u_top_chk (
    .sort_clk        (sort_clk),
    .sort_rst_n      (sort_rst_sync_n),
    .ext_valid       (ext_valid),
    .ext_ready       (ext_ready),
    .ev_late_rtr     (ev_late_rtr),
    .ev_quota        (ev_quota),
    .ev_overflow     (ev_overflow),
    .ev_stored       (ev_stored),
    .tok_valid       (tok_valid),
    .tok_kind        (tok_kind),
    .close_seq       (close_seq),
    .st_close_valid  (st_close_valid),
    .st_close_seq    (st_close_seq),
    .rd_cmd_valid    (rd_cmd_valid),
    .rd_cmd_seq      (rd_cmd_seq),
    .seq_running     (seq_running),
    .seq_flushing    (seq_flushing),
    .seq_barrier_busy(seq_barrier_busy),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tkeep    (m_axis_tkeep),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tuser    (m_axis_tuser)
);
