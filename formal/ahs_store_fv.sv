// ============================================================================
// ahs_store_fv.sv : bucket store fill and read progress proofs
// ============================================================================
module ahs_store_fv #(
    parameter BUCKETS = 8,
    parameter SLOTS   = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [$clog2(SLOTS):0] fill_q       [0:BUCKETS-1],
    input wire [$clog2(SLOTS):0] op_fill_q,
    input wire [$clog2(SLOTS):0] cmd_fill_q,
    input wire [$clog2(SLOTS):0] update_fill_q,
    input wire [$clog2(SLOTS):0] rd_count_q,
    input wire                   cmd_take,

    input wire lane_ready,
    input wire rd_pending_q
);

    integer index;

    // Reset in the first cycle
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
    end

    // Fill counters and every copy of them
    always @(*) begin
        for (index = 0; index < BUCKETS; index = index + 1) begin
            assert (fill_q[index] <= SLOTS);
        end
        assert (op_fill_q <= SLOTS);
        assert (cmd_fill_q <= SLOTS);
        assert (update_fill_q <= SLOTS);
        assert (rd_count_q <= SLOTS);
    end

`ifdef STORE_COUNT
    // ------------------------------------------------------------------------
    // Hits written equal hits held plus hits passed to the lane
    // ------------------------------------------------------------------------
    reg     [7:0] balance_q;
    reg     [7:0] held_now;
    integer       bucket;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            balance_q <= 8'd0;
        end else begin
            balance_q <= balance_q + ahs_bucket_store.op_write - ahs_bucket_store.rdata_valid_q;
        end
    end

    always @(*) begin
        held_now = ahs_bucket_store.rd_left_q + ahs_bucket_store.port_rd_q + ahs_bucket_store.rdata_valid_q;
        for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
            held_now = held_now + fill_q[bucket];
        end
        if (rst_n && started_q) begin
            assert (balance_q == held_now);

            // a read in flight keeps its command pending, and a new command
            // finds the read engine empty
            if (ahs_bucket_store.rd_left_q != 0 || ahs_bucket_store.port_rd_q
                || ahs_bucket_store.rdata_valid_q) begin
                assert (ahs_bucket_store.rd_pending_q);
            end
            if (ahs_bucket_store.cmd_valid_q) begin
                assert (ahs_bucket_store.rd_left_q == 0);
                assert (!ahs_bucket_store.port_rd_q && !ahs_bucket_store.rdata_valid_q);
            end
        end
    end
`endif

`ifdef STORE_PROGRESS
    // ------------------------------------------------------------------------
    // Read progress with the lanes drained
    // ------------------------------------------------------------------------
    // A read command finishes within twice the slots plus the pipeline,
    // whatever the stream from the router does.
    localparam LIMIT = 2 * SLOTS + 6;

    reg [7:0] wait_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wait_q <= 8'd0;
        end else if (cmd_take) begin
            wait_q <= 8'd1;
        end else if (rd_pending_q && wait_q != 8'hFF) begin
            wait_q <= wait_q + 8'd1;
        end else if (!rd_pending_q) begin
            wait_q <= 8'd0;
        end
    end

    // Lane space accounts for every entry held or in flight from the SRAM
    wire [4:0] lane_level = ahs_bucket_store.lane_wr_q - ahs_bucket_store.lane_rd_q;
    wire [4:0] lane_flight = ahs_bucket_store.port_rd_q + ahs_bucket_store.rdata_valid_q;

    always @(*) begin
        assume (lane_ready);
        if (rst_n && started_q) begin
            assert (ahs_bucket_store.lane_space_q + lane_level + lane_flight == 5'd16);
            if (rd_pending_q) begin
                assert (wait_q <= LIMIT);
            end
        end
    end
`endif

endmodule

bind ahs_bucket_store ahs_store_fv #(
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS)
) u_store_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .fill_q       (fill_q),
    .op_fill_q    (op_fill_q),
    .cmd_fill_q   (cmd_fill_q),
    .update_fill_q(update_fill_q),
    .rd_count_q   (rd_count_q),
    .cmd_take     (cmd_take),

    .lane_ready  (lane_ready),
    .rd_pending_q(rd_pending_q)
);
