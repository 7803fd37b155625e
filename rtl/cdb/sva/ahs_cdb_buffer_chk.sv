// ============================================================================
// ahs_cdb_buffer_chk.sv : hit buffer FIFO and head decision assertions
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_cdb_buffer_chk #(
    parameter DEPTH = 1024
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     wr_valid,
    input wire [             31:0] wr_hit,
    input wire [             16:0] wr_birth,
    input wire                     buf_full,
    input wire                     cfg_mode,
    input wire [              9:0] cfg_decide_age,
    input wire [             10:0] cfg_age_limit,
    input wire                     ts_reset_event,
    input wire                     of_valid,
    input wire                     of_room,
    input wire [             12:0] level,
    input wire                     empty,
    input wire                     ev_discard,
    input wire [              1:0] ev_expired,
    input wire                     ev_flush,
    input wire [             12:0] flush_count,
    input wire                     head_valid,
    input wire [             31:0] head_hit,
    input wire [             16:0] head_birth,
    input wire [             16:0] head_age,
    input wire                     head_expired,
    input wire                     head_due,
    input wire                     head_match,
    input wire                     head_leaves,
    input wire                     discard,
    input wire                     expire,
    input wire                     next_valid,
    input wire [             48:0] next_row,
    input wire [             16:0] next_age,
    input wire                     next_leaves,
    input wire [              2:0] held,
    input wire [              1:0] fetching,
    input wire [              1:0] arriving,
    input wire [             12:0] stored,
    input wire                     ram_write,
    input wire [$clog2(DEPTH)-1:0] wr_ptr,
    input wire [$clog2(DEPTH)-1:0] fetch_ptr
);

    // verilog_format: off
    localparam LEVEL_W = 13;
    localparam ROW_W   = 49;
    localparam ENTRY_W = 64 + ROW_W;
    localparam SLOTS   = 4;

    localparam [63:0] HEAD_DELAY = 64'd3;

    localparam integer DEPTH_I = DEPTH;

    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_I[LEVEL_W-1:0];
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    reg  armed_q;
    reg  active_q;
    wire checking;

    initial begin
        armed_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active_q <= 1'b0;
        end else begin
            active_q <= 1'b1;
        end
    end

    assign checking = armed_q && (active_q === 1'b1);

    wire [1:0] leaving = {1'b0, head_leaves} + {1'b0, next_leaves};

    // Level after this clock's write and decisions
    wire [LEVEL_W:0] level_after = {1'b0, level} + {{LEVEL_W{1'b0}}, wr_valid} - {{(LEVEL_W - 1) {1'b0}}, leaving};

    // Rows held between the RAM and the decision
    wire [LEVEL_W-1:0] in_flight = stored + {{(LEVEL_W - 3) {1'b0}}, held} + {{(LEVEL_W - 2) {1'b0}}, arriving};

    // Rows between the fetch and write pointers
    integer ram_span;

    always @(*) begin
        ram_span = (wr_ptr + DEPTH_I - fetch_ptr) % DEPTH_I;
    end

    // ------------------------------------------------------------------------
    // Scoreboard of the hits in the buffer, in write order
    // ------------------------------------------------------------------------
    // Each entry keeps the clock of its write. The queue figures are copied
    // to flops at every edge, so the assertions sample them like any other
    // state.
    reg [ENTRY_W-1:0] expect_rows[$];
    reg [ROW_W-1:0] expect_head_q;
    reg [ROW_W-1:0] expect_next_q;
    reg [63:0] expect_clock_q;
    reg [63:0] next_clock_q;
    integer expect_count_q;
    reg [63:0] clock_q;

    wire head_allowed = (expect_count_q > 0) && (clock_q >= expect_clock_q + HEAD_DELAY);
    wire next_allowed = (expect_count_q > 1) && (clock_q >= next_clock_q + HEAD_DELAY);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            expect_rows.delete();
            clock_q        <= 64'd0;
            expect_head_q  <= {ROW_W{1'b0}};
            expect_next_q  <= {ROW_W{1'b0}};
            expect_clock_q <= 64'd0;
            next_clock_q   <= 64'd0;
            expect_count_q <= 0;
        end else begin
            clock_q <= clock_q + 64'd1;
            if (ts_reset_event) begin
                expect_rows.delete();
            end else begin
                repeat (leaving) begin
                    if (expect_rows.size() != 0) begin
                        void'(expect_rows.pop_front());
                    end
                end
                if (wr_valid) begin
                    expect_rows.push_back({clock_q, wr_birth, wr_hit});
                end
            end
            expect_count_q <= expect_rows.size();
            expect_head_q  <= (expect_rows.size() > 0) ? expect_rows[0][ROW_W-1:0] : {ROW_W{1'b0}};
            expect_clock_q <= (expect_rows.size() > 0) ? expect_rows[0][ENTRY_W-1:ROW_W] : 64'd0;
            expect_next_q  <= (expect_rows.size() > 1) ? expect_rows[1][ROW_W-1:0] : {ROW_W{1'b0}};
            next_clock_q   <= (expect_rows.size() > 1) ? expect_rows[1][ENTRY_W-1:ROW_W] : 64'd0;
        end
    end

    // ------------------------------------------------------------------------
    // Write side and level
    // ------------------------------------------------------------------------
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!checking) level_after <= {1'b0, FULL_LEVEL})
    else $error("buffer written beyond DEPTH hits");

    a_full_flag :
    assert property (@(posedge clk) disable iff (!checking)
        buf_full == ({1'b0, level} + {{LEVEL_W{1'b0}}, wr_valid} == {1'b0, FULL_LEVEL}))
    else $error("buf_full differs from the level and the write of this clock");

    a_write_after_full :
    assert property (@(posedge clk) disable iff (!checking) buf_full |=> !wr_valid)
    else $error("write presented after buf_full");

    a_level_step :
    assert property (@(posedge clk) disable iff (!checking) ##1 level == ($past(
        ts_reset_event
    ) ? {LEVEL_W{1'b0}} : $past(
        level_after[LEVEL_W-1:0]
    )))
    else $error("level does not follow writes and decisions");

    a_level_held :
    assert property (@(posedge clk) disable iff (!checking) level == in_flight)
    else $error("level differs from the rows stored and held");

    a_level_scoreboard :
    assert property (@(posedge clk) disable iff (!checking) level == expect_count_q[LEVEL_W-1:0])
    else $error("level differs from the hits written and not decided");

    a_empty_flag :
    assert property (@(posedge clk) disable iff (!checking) empty == (level == {LEVEL_W{1'b0}}))
    else $error("empty flag differs from the level");

    a_ram_span :
    assert property (@(posedge clk) disable iff (!checking)
        stored <= FULL_LEVEL && ram_span == stored % DEPTH_I)
    else $error("RAM pointers differ from the stored count");

    // ------------------------------------------------------------------------
    // Read ahead
    // ------------------------------------------------------------------------
    a_fetch_stored :
    assert property (@(posedge clk) disable iff (!checking) {11'd0, fetching} <= stored)
    else $error("RAM read of an unwritten row");

    a_slots_bound :
    assert property (@(posedge clk) disable iff (!checking) held + {1'b0, arriving} <= SLOTS)
    else $error("rows in flight exceed the free slots");

    a_no_same_row :
    assert property (@(posedge clk) disable iff (!checking) fetching != 2'd0 && ram_write |-> fetch_ptr != wr_ptr)
    else $error("RAM row read in the clock it is written");

    // The oldest two hits are in the head and next slots exactly from
    // HEAD_DELAY clocks after their writes
    a_head_delay :
    assert property (@(posedge clk) disable iff (!checking) head_valid == head_allowed)
    else $error("head not loaded exactly HEAD_DELAY clocks after its write");

    a_next_delay :
    assert property (@(posedge clk) disable iff (!checking) next_valid == next_allowed)
    else $error("next hit not loaded exactly HEAD_DELAY clocks after its write");

    a_head_in_order :
    assert property (@(posedge clk) disable iff (!checking)
        head_valid |-> {head_birth, head_hit} == expect_head_q)
    else $error("head differs from the oldest hit written");

    a_next_in_order :
    assert property (@(posedge clk) disable iff (!checking) next_valid |-> next_row == expect_next_q)
    else $error("next hit differs from the second oldest hit written");

    // ------------------------------------------------------------------------
    // Decision
    // ------------------------------------------------------------------------
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!checking) $onehot0({of_valid, discard, expire}))
    else $error("head given more than one outcome");

    a_no_decision_in_flush :
    assert property (@(posedge clk) disable iff (!checking)
        ts_reset_event |-> !of_valid && !head_leaves && !next_leaves)
    else $error("hit decided in the flush clock");

    a_decided_when_due :
    assert property (@(posedge clk) disable iff (!checking)
        of_valid || discard |-> cfg_mode || head_age > {7'd0, cfg_decide_age})
    else $error("head decided before its ring bit is final");

    a_sent_age :
    assert property (@(posedge clk) disable iff (!checking) of_valid |-> head_age <= {6'd0, cfg_age_limit})
    else $error("hit sent older than AGE_LIMIT");

    a_expired_age :
    assert property (@(posedge clk) disable iff (!checking) expire |-> head_age > {6'd0, cfg_age_limit})
    else $error("hit expired within AGE_LIMIT");

    a_match_rule :
    assert property (@(posedge clk) disable iff (!checking) of_valid |-> head_match && head_due)
    else $error("unmatched hit sent");

    a_next_rule :
    assert property (@(posedge clk) disable iff (!checking)
        next_leaves |-> head_leaves && next_valid && next_age > {6'd0, cfg_age_limit})
    else $error("next hit left without the head or within AGE_LIMIT");

    // Once decidable, the head leaves in the same clock unless it is matched
    // and the output FIFO is full, and an expired next hit leaves with it
    a_progress :
    assert property (@(posedge clk) disable iff (!checking)
        head_valid && !ts_reset_event && (head_expired || head_due) && (of_room || head_expired || !head_match)
            |-> head_leaves)
    else $error("decidable head not decided");

    a_next_progress :
    assert property (@(posedge clk) disable iff (!checking)
        head_leaves && next_valid && next_age > {6'd0, cfg_age_limit} |-> next_leaves)
    else $error("expired next hit kept behind a leaving head");

    a_hold_while_waiting :
    assert property (@(posedge clk) disable iff (!checking)
        of_valid && !of_room |=> head_valid && $stable(
        head_hit
    ) && $stable(
        head_birth
    ))
    else $error("waiting matched head changed");

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    a_event_discard :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_discard == $past(discard))
    else $error("discard event differs from the decision");

    a_event_expired :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_expired == $past(
        {1'b0, expire} + {1'b0, next_leaves}
    ))
    else $error("expiry count differs from the decisions");

    a_flush_count :
    assert property (@(posedge clk) disable iff (!checking) ##1 ev_flush == $past(
        ts_reset_event
    ) && flush_count == ($past(
        ts_reset_event
    ) ? $past(
        level
    ) + {12'd0, $past(
        wr_valid
    )} : 13'd0))
    else $error("flush count differs from the level and the write");

endmodule

bind ahs_cdb_buffer ahs_cdb_buffer_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (wr_valid),
    .wr_hit        (wr_hit),
    .wr_birth      (wr_birth),
    .buf_full      (buf_full),
    .cfg_mode      (cfg_mode),
    .cfg_decide_age(cfg_decide_age),
    .cfg_age_limit (cfg_age_limit),
    .ts_reset_event(ts_reset_event),
    .of_valid      (of_valid),
    .of_room       (of_room),
    .level         (level),
    .empty         (empty),
    .ev_discard    (ev_discard),
    .ev_expired    (ev_expired),
    .ev_flush      (ev_flush),
    .flush_count   (flush_count),
    .head_valid    (head_valid),
    .head_hit      (head_hit),
    .head_birth    (head_birth),
    .head_age      (head_age),
    .head_expired  (head_expired),
    .head_due      (head_due),
    .head_match    (head_match),
    .head_leaves   (head_leaves),
    .discard       (discard),
    .expire        (expire),
    .next_valid    (next_valid),
    .next_row      (slot_row_q[1]),
    .next_age      (next_age),
    .next_leaves   (next_leaves),
    .held          (held_q),
    .fetching      (fetching),
    .arriving      (arriving_q),
    .stored        (stored_q),
    .ram_write     (ram_write),
    .wr_ptr        (wr_ptr_q),
    .fetch_ptr     (fetch_ptr_q)
);
