// ============================================================================
// ahs_bank_router_chk.sv : bank router assertions
// ============================================================================
module ahs_bank_router_chk #(
    parameter LANES = 3,
    parameter SLOTS = 32
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [                  LANES-1:0] in_valid,
    input wire [                  LANES-1:0] in_ready,
    input wire                               tok_valid,
    input wire                               tok_ready,
    input wire [                        6:0] cfg_quota,
    input wire                               st_valid,
    input wire [                        1:0] st_op,
    input wire [                       29:0] st_seq,
    input wire [                       26:0] st_entry,
    input wire                               st_ready,
    input wire [                  LANES-1:0] ev_late,
    input wire [                  LANES-1:0] ev_quota,
    input wire [                        3:0] used,
    input wire                               row_write,
    input wire [LANES*($clog2(SLOTS)+1)-1:0] row_next
);

    // verilog_format: off
    localparam       COUNT_W    = $clog2(SLOTS) + 1;
    localparam       FIFO_DEPTH = 8;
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

    // Newest close sent to the store, so later hits can be checked against it
    reg                   close_seen_q;
    reg     [       29:0] close_last_q;
    wire                  st_take;
    wire                  st_hit_or_lost;
    wire    [       29:0] close_diff;
    wire                  after_close;
    reg                   counts_ok;
    integer               lane;

    // Bits left once the lowest set bit is taken away
    wire    [  LANES-1:0] grant_extra;
    wire    [2*LANES-1:0] event_extra;
    wire    [       58:0] st_word;

    assign grant_extra    = in_ready & (in_ready - 1'b1);
    assign event_extra    = {ev_late, ev_quota} & ({ev_late, ev_quota} - 1'b1);
    assign st_word        = {st_op, st_seq, st_entry};
    assign st_take        = st_valid && st_ready;
    assign st_hit_or_lost = st_take && ((st_op == OP_HIT) || (st_op == OP_LOST));
    assign close_diff     = st_seq - close_last_q - 30'd1;
    assign after_close    = !close_seen_q || !close_diff[29];

    // Only the sign of the difference is used
    wire        unused_diff_bits = ^close_diff[28:0];

    // Stream word held under backpressure
    reg         st_wait_q;
    reg  [58:0] st_word_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            st_wait_q <= 1'b0;
        end else begin
            st_wait_q <= st_valid && !st_ready;
        end
    end

    always @(posedge clk) begin
        st_word_q <= st_word;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_seen_q <= 1'b0;
            close_last_q <= 30'd0;
        end else if (st_take && (st_op == OP_CLOSE)) begin
            close_seen_q <= 1'b1;
            close_last_q <= st_seq;
        end
    end

    always @(*) begin
        counts_ok = 1'b1;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (row_next[lane*COUNT_W+:COUNT_W] > SLOTS) begin
                counts_ok = 1'b0;
            end
        end
    end

    // Immediate forms for the formal tools, which take no concurrent
    // properties
`ifdef FORMAL
    always @(posedge clk) begin
        if (checking) begin
            assert (!tok_valid || tok_ready);
            assert (!tok_valid || (in_ready == {LANES{1'b0}}));
            assert (grant_extra == {LANES{1'b0}});
            assert ((in_ready & ~in_valid) == {LANES{1'b0}});
            assert (cfg_quota != 7'd0 && cfg_quota <= SLOTS);
            assert (used <= FIFO_DEPTH);
            assert (!st_wait_q || (st_valid && (st_word == st_word_q)));
            assert (!row_write || counts_ok);
            assert (!st_hit_or_lost || after_close);
            assert (event_extra == {(2 * LANES) {1'b0}});
        end else if (armed_q) begin
            assert (!tok_ready && (in_ready == {LANES{1'b0}}) && !st_valid);
        end
    end
`else

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_tok_only_when_ready :
    assert property (@(posedge clk) disable iff (!checking) tok_valid |-> tok_ready);

    a_tok_blocks_lanes :
    assert property (@(posedge clk) disable iff (!checking)
        tok_valid |-> (in_ready == {LANES{1'b0}}));

    a_one_lane_granted :
    assert property (@(posedge clk) disable iff (!checking) grant_extra == {LANES{1'b0}});

    a_grant_has_request :
    assert property (@(posedge clk) disable iff (!checking)
        (in_ready & ~in_valid) == {LANES{1'b0}});

    a_st_stable :
    assert property (@(posedge clk) disable iff (!checking)
        st_wait_q |-> st_valid && (st_word == st_word_q));

    // active_q is low in reset and in the first cycle after it
    a_not_ready_in_reset :
    assert property (@(posedge clk)
        armed_q && !active_q |-> !tok_ready && (in_ready == {LANES{1'b0}}) && !st_valid);

    // ------------------------------------------------------------------------
    // Credits, quota and order
    // ------------------------------------------------------------------------
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!checking) used <= FIFO_DEPTH);

    a_quota_bound :
    assert property (@(posedge clk) disable iff (!checking) row_write |-> counts_ok);

    a_quota_setting :
    assert property (@(posedge clk) disable iff (!checking)
        cfg_quota != 7'd0 && cfg_quota <= SLOTS);

    a_no_hit_behind_close :
    assert property (@(posedge clk) disable iff (!checking) st_hit_or_lost |-> after_close);

    a_events_one_hot :
    assert property (@(posedge clk) disable iff (!checking) event_extra == {(2 * LANES) {1'b0}});

`endif

endmodule

bind ahs_bank_router ahs_bank_router_chk #(
    .LANES(LANES),
    .SLOTS(SLOTS)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .tok_valid(tok_valid),
    .tok_ready(tok_ready),
    .cfg_quota(cfg_quota),
    .st_valid (st_valid),
    .st_op    (st_op),
    .st_seq   (st_seq),
    .st_entry (st_entry),
    .st_ready (st_ready),
    .ev_late  (ev_late),
    .ev_quota (ev_quota),
    .used     (used_q),
    .row_write(row_write),
    .row_next (row_next)
);
