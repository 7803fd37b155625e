// ============================================================================
// ahs_bucket_store_chk.sv : bucket store assertions
// ============================================================================
module ahs_bucket_store_chk #(
    parameter LANES   = 3,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32,
    parameter INDEX_W = $clog2(BUCKETS)
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   st_valid,
    input wire [            1:0] st_op,
    input wire [           29:0] st_seq,
    input wire                   st_ready,
    input wire                   close_valid,
    input wire                   probe_valid,
    input wire                   rd_cmd_valid,
    input wire [           29:0] rd_cmd_seq,
    input wire                   rd_cmd_ready,
    input wire                   rd_count_valid,
    input wire [            6:0] rd_count,
    input wire                   rd_done,
    input wire                   lane_valid,
    input wire [           26:0] lane_entry,
    input wire                   lane_ready,
    input wire [      LANES-1:0] ev_overflow,
    input wire [      LANES-1:0] ev_stored,
    input wire                   op_valid,
    input wire [            1:0] op_code,
    input wire [           29:0] op_seq,
    input wire                   op_write,
    input wire                   read_valid,
    input wire [    INDEX_W-1:0] read_index,
    input wire                   fill_write,
    input wire [$clog2(SLOTS):0] fill_value,
    input wire                   ram_en,
    input wire                   ram_we,
    input wire                   lane_push,
    input wire [            4:0] lane_level
);

    // verilog_format: off
    localparam       LANE_DEPTH = 16;
    localparam [1:0] OP_HIT     = 2'd0;
    localparam [1:0] OP_LOST    = 2'd1;
    localparam [1:0] OP_CLOSE   = 2'd2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    // Checks start one cycle after reset ends. Verilator would flag
    // rst_n as both synchronous and asynchronous if properties sampled it.
    // A flop that starts inside a reset with no falling edge in simulation
    // is cleared only at its first clock edge, so no check runs at that edge.
    reg  armed_q;
    reg  active_q;
    wire checking;

    initial begin
        armed_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
    end

    assign checking = armed_q && active_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active_q <= 1'b0;
        end else begin
            active_q <= 1'b1;
        end
    end

    // An index is blocked from its close until its read is commanded, and
    // the index under read stays blocked until rd_done.
    reg     [BUCKETS-1:0] closed_q;
    reg     [BUCKETS-1:0] closed_next;
    reg                   reading_q;
    reg     [INDEX_W-1:0] reading_index_q;
    reg     [        6:0] count_q;
    reg     [        6:0] pushed_q;
    wire                  st_take;
    wire                  cmd_take;
    wire    [INDEX_W-1:0] st_index;
    wire    [INDEX_W-1:0] cmd_index;
    wire                  st_hit;
    wire                  write_allowed;
    integer               b;

    // Upper sequence bits do not select an index
    wire                  unused_seq_bits = ^{st_seq[29:INDEX_W], rd_cmd_seq[29:INDEX_W]};

    // Bits left once the lowest set bit is taken away
    wire    [2*LANES-1:0] event_extra;

    assign event_extra   = {ev_overflow, ev_stored} & ({ev_overflow, ev_stored} - 1'b1);
    assign st_take       = st_valid && st_ready;
    assign cmd_take      = rd_cmd_valid && rd_cmd_ready;
    assign st_index      = st_seq[INDEX_W-1:0];
    assign cmd_index     = rd_cmd_seq[INDEX_W-1:0];
    assign st_hit        = st_take && (st_op == OP_HIT);
    assign write_allowed = !closed_q[st_index] && !(reading_q && (reading_index_q == st_index));

    // Close floor, one past the last close through the fill stage. Closes
    // arrive in increasing order, so every hit or lost mark behind one must
    // lie at or above it, or it lands in a bucket already closed.
    reg         floor_valid_q;
    reg  [29:0] floor_q;
    wire [29:0] floor_diff;
    wire        op_carries_hit;
    wire        above_floor;

    assign floor_diff     = op_seq - floor_q;
    assign op_carries_hit = op_valid && ((op_code == OP_HIT) || (op_code == OP_LOST));
    assign above_floor    = !floor_valid_q || !floor_diff[29];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            floor_valid_q <= 1'b0;
            floor_q       <= 30'd0;
        end else if (op_valid && (op_code == OP_CLOSE)) begin
            floor_valid_q <= 1'b1;
            floor_q       <= op_seq + 30'd1;
        end
    end

    // Sequence number written per index. Every hit that a read returns must
    // have been written with the sequence number of that read, or it belongs
    // to another lap of the ring. The read of an index takes the writes of
    // the same cycle (write first).
    reg  [BUCKETS-1:0] written_any_q;
    reg  [       29:0] written_seq_q                  [0:BUCKETS-1];
    reg  [       29:0] read_seq_q;
    wire [INDEX_W-1:0] op_index = op_seq[INDEX_W-1:0];
    wire               read_has_hits;
    wire [       29:0] read_written_seq;

    assign read_has_hits = written_any_q[read_index] || (op_write && (op_index == read_index));
    assign read_written_seq = (op_write && (op_index == read_index)) ? op_seq : written_seq_q[read_index];

    always @(posedge clk) begin
        if (cmd_take) begin
            read_seq_q <= rd_cmd_seq;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            written_any_q <= {BUCKETS{1'b0}};
        end else begin
            if (op_write) begin
                written_any_q[op_index] <= 1'b1;
                written_seq_q[op_index] <= op_seq;
            end
            if (read_valid) begin
                written_any_q[read_index] <= 1'b0;
            end
        end
    end

    // Lane entry held under backpressure
    reg        lane_wait_q;
    reg [26:0] lane_entry_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lane_wait_q <= 1'b0;
        end else begin
            lane_wait_q <= lane_valid && !lane_ready;
        end
    end

    always @(posedge clk) begin
        lane_entry_q <= lane_entry;
    end

    always @(*) begin
        closed_next = closed_q;
        for (b = 0; b < BUCKETS; b = b + 1) begin
            if (cmd_take && (cmd_index == b[INDEX_W-1:0])) begin
                closed_next[b] = 1'b0;
            end else if (st_take && (st_op == OP_CLOSE) && (st_index == b[INDEX_W-1:0])) begin
                closed_next[b] = 1'b1;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            closed_q        <= {BUCKETS{1'b0}};
            reading_q       <= 1'b0;
            reading_index_q <= {INDEX_W{1'b0}};
            count_q         <= 7'd0;
            pushed_q        <= 7'd0;
        end else begin
            closed_q <= closed_next;

            if (cmd_take) begin
                reading_q       <= 1'b1;
                reading_index_q <= cmd_index;
                pushed_q        <= 7'd0;
            end else begin
                if (rd_done) begin
                    reading_q <= 1'b0;
                end
                if (lane_push) begin
                    pushed_q <= pushed_q + 7'd1;
                end
            end

            if (rd_count_valid) begin
                count_q <= rd_count;
            end
        end
    end

    // Immediate forms for the formal tools, which take no concurrent
    // properties
`ifdef FORMAL
    always @(posedge clk) begin
        if (checking) begin
            assert (!rd_cmd_valid || rd_cmd_ready);
            assert (!rd_done || reading_q);
            assert (!rd_done || rd_cmd_ready);
            assert (!fill_write || fill_value <= SLOTS);
            assert (!rd_count_valid || rd_count <= SLOTS);
            assert (!st_hit || write_allowed);
            assert (!op_carries_hit || above_floor);
            assert (!(op_write && written_any_q[op_index]) || written_seq_q[op_index] == op_seq);
            assert (!(read_valid && read_has_hits) || read_written_seq == read_seq_q);
            assert (!lane_push || lane_level < LANE_DEPTH);
            assert (lane_level <= LANE_DEPTH);
            assert (!lane_wait_q || (lane_valid && (lane_entry == lane_entry_q)));
            assert (!rd_done || pushed_q == count_q);
            assert (!lane_push || reading_q);
            assert (!(close_valid && probe_valid));
            assert (event_extra == {(2 * LANES) {1'b0}});
            assert (!(ram_en && !ram_we) || reading_q);
        end else if (armed_q) begin
            assert (!st_ready && !rd_cmd_ready && !lane_valid);
        end
    end
`else

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_cmd_only_when_ready :
    assert property (@(posedge clk) disable iff (!checking) rd_cmd_valid |-> rd_cmd_ready);

    a_count_latency :
    assert property (@(posedge clk) disable iff (!checking) cmd_take |-> ##2 rd_count_valid);

    a_count_only_after_cmd :
    assert property (@(posedge clk) disable iff (!checking) rd_count_valid |-> $past(cmd_take, 2));

    a_done_only_when_reading :
    assert property (@(posedge clk) disable iff (!checking) rd_done |-> reading_q);

    a_ready_after_done :
    assert property (@(posedge clk) disable iff (!checking) rd_done |-> rd_cmd_ready);

    a_lane_stable :
    assert property (@(posedge clk) disable iff (!checking)
        lane_wait_q |-> lane_valid && (lane_entry == lane_entry_q));

    // active_q is low in reset and in the first cycle after it
    a_not_ready_in_reset :
    assert property (@(posedge clk) armed_q && !active_q |-> !st_ready && !rd_cmd_ready && !lane_valid);

    // ------------------------------------------------------------------------
    // Fill, order and lane FIFO
    // ------------------------------------------------------------------------
    a_fill_bound :
    assert property (@(posedge clk) disable iff (!checking) fill_write |-> fill_value <= SLOTS);

    a_count_bound :
    assert property (@(posedge clk) disable iff (!checking) rd_count_valid |-> rd_count <= SLOTS);

    a_no_write_after_close :
    assert property (@(posedge clk) disable iff (!checking) st_hit |-> write_allowed);

    a_no_hit_below_close :
    assert property (@(posedge clk) disable iff (!checking) op_carries_hit |-> above_floor);

    a_one_lap_per_index :
    assert property (@(posedge clk) disable iff (!checking)
        op_write && written_any_q[op_index] |-> written_seq_q[op_index] == op_seq);

    a_read_matches_written :
    assert property (@(posedge clk) disable iff (!checking)
        read_valid && read_has_hits |-> read_written_seq == read_seq_q);

    a_lane_no_overflow :
    assert property (@(posedge clk) disable iff (!checking) lane_push |-> lane_level < LANE_DEPTH);

    a_lane_level :
    assert property (@(posedge clk) disable iff (!checking) lane_level <= LANE_DEPTH);

    a_done_after_all_data :
    assert property (@(posedge clk) disable iff (!checking) rd_done |-> pushed_q == count_q);

    a_no_read_data_outside_read :
    assert property (@(posedge clk) disable iff (!checking) lane_push |-> reading_q);

    a_one_token_result :
    assert property (@(posedge clk) disable iff (!checking) !(close_valid && probe_valid));

    a_events_one_hot :
    assert property (@(posedge clk) disable iff (!checking) event_extra == {(2 * LANES) {1'b0}});

    a_read_only_under_command :
    assert property (@(posedge clk) disable iff (!checking) ram_en && !ram_we |-> reading_q);

`endif

endmodule

bind ahs_bucket_store ahs_bucket_store_chk #(
    .LANES  (LANES),
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS),
    .INDEX_W(INDEX_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .st_valid      (st_valid),
    .st_op         (st_op),
    .st_seq        (st_seq),
    .st_ready      (st_ready),
    .close_valid   (close_valid),
    .probe_valid   (probe_valid),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_seq    (rd_cmd_seq),
    .rd_cmd_ready  (rd_cmd_ready),
    .rd_count_valid(rd_count_valid),
    .rd_count      (rd_count),
    .rd_done       (rd_done),
    .lane_valid    (lane_valid),
    .lane_entry    (lane_entry),
    .lane_ready    (lane_ready),
    .ev_overflow   (ev_overflow),
    .ev_stored     (ev_stored),
    .op_valid      (op_valid_q),
    .op_code       (op_code_q),
    .op_seq        (op_seq_q),
    .op_write      (op_write),
    .read_valid    (cmd_valid_q),
    .read_index    (cmd_index_q),
    .fill_write    (fill_update),
    .fill_value    (fill_next),
    .ram_en        (ram_en_q),
    .ram_we        (ram_we_q),
    .lane_push     (rdata_valid_q),
    .lane_level    (lane_wr_q - lane_rd_q)
);
