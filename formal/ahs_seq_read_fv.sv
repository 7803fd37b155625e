// ============================================================================
// ahs_seq_read_fv.sv : read pointer unit environment and invariants
// ============================================================================
module ahs_seq_read_fv #(
    parameter BANKS   = 2,
    parameter BUCKETS = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             close_fire,
    input wire             ring_load,
    input wire [     29:0] ring_load_seq,
    input wire [     29:0] read_seq,
    input wire             ring_full,
    input wire             ring_empty,
    input wire [BANKS-1:0] close_valid,
    input wire             skip_commit
);

    localparam FILL_W = $clog2(BUCKETS) + 1;
    localparam WAIT_W = $clog2(BUCKETS) + 2;

    integer bank;

    // ========================================================================
    // Environment
    // ========================================================================
    // Reset in the first cycle, free afterwards
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
    end

    // Close side as the scheduler drives it, which closes only into a free
    // ring and loads only an empty one. These are assumed when the unit is
    // proved alone and asserted in the proof of the scheduler.
    wire [      29:0] load_lead = ring_load_seq - read_seq;
    wire [BANKS-1:0] report_ok;
    wire              close_ok = !(close_fire && (ring_load || ring_full));
    wire              load_ok = !ring_load || (ring_empty &&
        (!ahs_seq_read.u_chk.read_any || !load_lead[29]));
    wire              skip_ok = !skip_commit || ring_load;

    // A store reports only closes that were sent to it
    genvar g;
    generate
        for (g = 0; g < BANKS; g = g + 1) begin : g_report
            assign report_ok[g] = !close_valid[g] || (ahs_seq_read.u_chk.waiting[g] != {WAIT_W{1'b0}});
        end
    endgenerate

    always @(*) begin
        if (rst_n && started_q) begin
`ifdef SEQ_READ_ALONE
            assume (close_ok);
            assume (load_ok);
            assume (skip_ok);
            assume (&report_ok);
`else
            assert (close_ok);
            assert (load_ok);
            assert (skip_ok);
            assert (&report_ok);
`endif
        end
    end

    // ========================================================================
    // Invariants for the induction
    // ========================================================================
    wire [29:0] ring_fill = ahs_seq_read.u_chk.close_ptr - ahs_seq_read.read_q;
    wire [29:0] read_gap = ahs_seq_read.read_q - ahs_seq_read.u_chk.read_last;
    wire [29:0] desc_gap = ahs_seq_read.rd_seq_q - ahs_seq_read.u_chk.desc_last;

    always @(posedge clk) begin
        if (rst_n && started_q) begin
            assert (ring_fill <= BUCKETS);
            assert (ring_fill[FILL_W-1:0] == ahs_seq_read.fill_q);
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
                assert (ahs_seq_read.u_chk.waiting[bank] == ahs_seq_read.unreported_q[bank]);
                assert (ahs_seq_read.unreported_q[bank] <= ahs_seq_read.fill_q);
                if (ahs_seq_read.rd_busy_q) begin
                    assert (ahs_seq_read.unreported_q[bank] < ahs_seq_read.fill_q);
                end
            end
            if (ahs_seq_read.rd_busy_q) begin
                assert (ahs_seq_read.rd_seq_q == ahs_seq_read.read_q);
            end
            if (ahs_seq_read.u_chk.read_any) begin
                assert (ahs_seq_read.u_chk.read_last == ahs_seq_read.rd_seq_q);
                if (ahs_seq_read.rd_busy_q) begin
                    assert (read_gap == 30'd0);
                    assert (!ahs_seq_read.u_chk.read_far && !ahs_seq_read.u_chk.jumped);
                end else if (!ahs_seq_read.u_chk.read_far) begin
                    assert (!read_gap[29] && !read_gap[28] && (read_gap != 30'd0));
                end
                if (!ahs_seq_read.rd_busy_q && !ahs_seq_read.u_chk.jumped) begin
                    assert (read_gap == 30'd1);
                    assert (!ahs_seq_read.u_chk.read_far);
                end
            end
            if (!ahs_seq_read.desc_sent_q && ahs_seq_read.u_chk.desc_any && !ahs_seq_read.u_chk.desc_far) begin
                assert (!desc_gap[29] && (desc_gap != 30'd0));
            end
            if (!ahs_seq_read.desc_sent_q && ahs_seq_read.u_chk.desc_any) begin
                assert (ahs_seq_read.u_chk.desc_jumped || (desc_gap == 30'd1));
            end
            if (ahs_seq_read.desc_sent_q && ahs_seq_read.u_chk.desc_any) begin
                assert (ahs_seq_read.u_chk.desc_last == ahs_seq_read.rd_seq_q);
            end
            if (ahs_seq_read.u_chk.desc_any || !ahs_seq_read.desc_sent_q) begin
                assert (ahs_seq_read.u_chk.read_any);
            end
            if (ahs_seq_read.skip_pending_q != 32'd0) begin
                assert (ahs_seq_read.u_chk.skip_pending);
            end
            if (ahs_seq_read.rd_skip_q != 32'd0) begin
                assert (ahs_seq_read.u_chk.skip_in_desc);
            end
            assert (ahs_seq_read.u_chk.label_bucket == ahs_seq_read.rd_seq_q - ahs_seq_read.rd_base_q);
            assert (ahs_seq_read.u_chk.label_epoch == ahs_seq_read.rd_epoch_q);
            if (&ahs_seq_read.rd_count_seen_q) begin
                assert (ahs_seq_read.rd_bucket_q == ahs_seq_read.rd_seq_q - ahs_seq_read.rd_base_q);
            end
            if (!ahs_seq_read.u_chk.read_any) begin
                assert (ahs_seq_read.desc_sent_q && !ahs_seq_read.rd_busy_q);
            end
        end
    end

endmodule

bind ahs_seq_read ahs_seq_read_fv #(
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS)
) u_read_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .close_fire   (close_fire),
    .ring_load    (ring_load),
    .ring_load_seq(ring_load_seq),
    .read_seq     (read_seq),
    .ring_full    (ring_full),
    .ring_empty   (ring_empty),
    .close_valid  (close_valid),
    .skip_commit  (skip_commit)
);
