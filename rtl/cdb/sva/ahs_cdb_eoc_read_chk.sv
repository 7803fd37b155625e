// ============================================================================
// ahs_cdb_eoc_read_chk.sv : EoC reader assertions
// ============================================================================
module ahs_cdb_eoc_read_chk #(
    parameter PAIRS   = 128,
    parameter PAIR_W  = 7,
    parameter LATENCY = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ PAIRS-1:0] eoc_pending,
    input wire              eoc_read,
    input wire [PAIR_W-1:0] eoc_addr,
    input wire              eoc_rvalid,
    input wire [      31:0] eoc_rhit,
    input wire              eoc_repoch,
    input wire              cfg_enable,
    input wire [ PAIRS-1:0] cfg_pair_enable,
    input wire [      10:0] cfg_age_limit,
    input wire [      10:0] tick,
    input wire              epoch,
    input wire [      16:0] now,
    input wire              buf_full,
    input wire              wr_valid,
    input wire [      31:0] wr_hit,
    input wire [      16:0] wr_birth,
    input wire              ev_read,
    input wire              ev_empty,
    input wire              ev_disabled,
    input wire              ev_masked,
    input wire              ev_old_epoch,
    input wire              ev_late,
    input wire              ev_overflow,
    input wire              busy
);

    // verilog_format: off
    localparam TS_LSB = 5;
    localparam TICK_W = 11;
    localparam TIME_W = 17;
    localparam WAIT_W = PAIR_W + 2;

    localparam [2:0] OUT_KEEP      = 3'd0;
    localparam [2:0] OUT_DISABLED  = 3'd1;
    localparam [2:0] OUT_MASKED    = 3'd2;
    localparam [2:0] OUT_OLD_EPOCH = 3'd3;
    localparam [2:0] OUT_LATE      = 3'd4;
    localparam [2:0] OUT_OVERFLOW  = 3'd5;

    localparam integer        PAIRS_I    = PAIRS;
    localparam [WAIT_W-1:0]   WAIT_BOUND = PAIRS_I[WAIT_W-1:0] - 1'b1;
    // verilog_format: on

    genvar pair;
    genvar stage;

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

    assign checking = armed_q && active_q;

    // Reads of the last LATENCY + 2 clocks, kept apart from the design's own
    // pipeline; entry k is the read of k clocks ago
    reg     [LATENCY+2:1] past_read_q;
    reg     [ PAIR_W-1:0] past_addr_q [1:LATENCY+2];
    integer               step;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            past_read_q <= '0;
            for (step = 1; step <= LATENCY + 2; step = step + 1) begin
                past_addr_q[step] <= '0;
            end
        end else begin
            past_read_q[1] <= eoc_read;
            past_addr_q[1] <= eoc_addr;
            for (step = 2; step <= LATENCY + 2; step = step + 1) begin
                past_read_q[step] <= past_read_q[step-1];
                past_addr_q[step] <= past_addr_q[step-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read rule
    // ------------------------------------------------------------------------
    a_addr_in_range :
    assert property (@(posedge clk) disable iff (!checking) eoc_read |-> eoc_addr < PAIRS)
    else $error("read of a pair beyond PAIRS");

    generate
        for (stage = 1; stage < LATENCY + 1; stage = stage + 1) begin : g_mask
            a_no_read_in_mask :
            assert property (@(posedge clk) disable iff (!checking)
                eoc_read && past_read_q[stage] |-> eoc_addr != past_addr_q[stage])
            else $error("pair read again %0d clocks after its read", stage);
        end
    endgenerate

    reg [PAIRS-1:0] pending_q;

    always @(posedge clk) begin
        pending_q <= eoc_pending;
    end

    a_read_was_pending :
    assert property (@(posedge clk) disable iff (!checking) eoc_read |-> pending_q[eoc_addr])
    else $error("read of a pair that was not pending");

    // Masked pairs at the pick: the read on the port and the LATENCY - 1
    // before it
    wire [PAIRS-1:0] masked;
    wire [PAIRS-1:0] eligible;

    generate
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
            wire [LATENCY-1:0] by_stage;

            assign by_stage[0] = eoc_read && (eoc_addr == pair);
            for (stage = 1; stage < LATENCY; stage = stage + 1) begin : g_stage
                assign by_stage[stage] = past_read_q[stage] && (past_addr_q[stage] == pair);
            end

            assign masked[pair]   = |by_stage;
            assign eligible[pair] = eoc_pending[pair] && !masked[pair];

            // Clocks in a row that the pair was eligible and not yet read
            reg [WAIT_W-1:0] wait_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    wait_q <= '0;
                end else if (eligible[pair]) begin
                    wait_q <= wait_q + 1'b1;
                end else begin
                    wait_q <= '0;
                end
            end

            a_read_within_pairs :
            assert property (@(posedge clk) disable iff (!checking) wait_q <= WAIT_BOUND)
            else $error("pair %0d eligible for %0d clocks without a read", pair, wait_q);
        end
    endgenerate

    // Round-robin order: the first eligible pair after the last one read,
    // from pair 0 after a reset
    reg                  read_seen_q;
    reg     [PAIR_W-1:0] last_q;
    reg                  order_any;
    reg     [PAIR_W-1:0] order_pair;
    integer              offset;
    integer              candidate;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_seen_q <= 1'b0;
            last_q      <= '0;
        end else if (eoc_read) begin
            read_seen_q <= 1'b1;
            last_q      <= eoc_addr;
        end
    end

    always @(*) begin
        order_any  = 1'b0;
        order_pair = '0;
        for (offset = PAIRS - 1; offset >= 0; offset = offset - 1) begin
            if (eoc_read) begin
                candidate = (eoc_addr + 1 + offset) % PAIRS;
            end else if (read_seen_q) begin
                candidate = (last_q + 1 + offset) % PAIRS;
            end else begin
                candidate = offset;
            end
            if (eligible[candidate]) begin
                order_any  = 1'b1;
                order_pair = candidate[PAIR_W-1:0];
            end
        end
    end

    reg              order_any_q;
    reg [PAIR_W-1:0] order_pair_q;

    always @(posedge clk) begin
        order_any_q  <= rst_n && order_any;
        order_pair_q <= order_pair;
    end

    // Checked from the first clock out of reset, where the order starts.
    // The pick of the last clock of the reset is left out, because disable
    // iff sees that reset already released.
    a_round_robin :
    assert property (@(posedge clk) disable iff (!armed_q || !rst_n)
        order_any_q |-> eoc_read && eoc_addr == order_pair_q)
    else $error("read out of round-robin order");

    // No clock is lost while a pair can be read
    a_read_when_eligible :
    assert property (@(posedge clk) disable iff (!checking) |eligible |=> eoc_read)
    else $error("no read although a pair was eligible");

    a_no_read_without_request :
    assert property (@(posedge clk) disable iff (!checking) !(|eligible) |=> !eoc_read)
    else $error("read without an eligible pair");

    // ------------------------------------------------------------------------
    // Returns
    // ------------------------------------------------------------------------
    // Every read ends as one valid return or one empty read, two clocks
    // after it comes back
    a_read_accounted :
    assert property (@(posedge clk) disable iff (!checking)
        (ev_read || ev_empty) == past_read_q[LATENCY+2])
    else $error("read not accounted as a hit or an empty read");

    a_one_return :
    assert property (@(posedge clk) disable iff (!checking) !(ev_read && ev_empty))
    else $error("hit and empty read in one clock");

    a_one_outcome :
    assert property (@(posedge clk) disable iff (!checking) ev_read |-> $onehot(
        {wr_valid, ev_disabled, ev_masked, ev_old_epoch, ev_late, ev_overflow}
    ))
    else $error("hit with other than one outcome");

    a_no_outcome_without_hit :
    assert property (@(posedge clk) disable iff (!checking)
        !ev_read |-> !(wr_valid || ev_disabled || ev_masked || ev_old_epoch || ev_late || ev_overflow))
    else $error("outcome without a hit");

    // ------------------------------------------------------------------------
    // Classification
    // ------------------------------------------------------------------------
    // The returned hit is taken in its return clock and classified in the
    // next against that clock's settings, time and buffer state.
    reg              hit_valid_q;
    reg [      31:0] hit_q;
    reg              hit_epoch_q;
    reg [PAIR_W-1:0] hit_pair_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hit_valid_q <= 1'b0;
        end else begin
            hit_valid_q <= past_read_q[LATENCY] && eoc_rvalid;
        end
    end

    always @(posedge clk) begin
        hit_q       <= eoc_rhit;
        hit_epoch_q <= eoc_repoch;
        hit_pair_q  <= past_addr_q[LATENCY];
    end

    wire [TICK_W-1:0] expected_age = tick - hit_q[TS_LSB+:TICK_W];
    reg  [       2:0] expected_outcome;

    always @(*) begin
        if (!cfg_enable) begin
            expected_outcome = OUT_DISABLED;
        end else if (!cfg_pair_enable[hit_pair_q]) begin
            expected_outcome = OUT_MASKED;
        end else if (hit_epoch_q != epoch) begin
            expected_outcome = OUT_OLD_EPOCH;
        end else if (expected_age > cfg_age_limit) begin
            expected_outcome = OUT_LATE;
        end else if (buf_full) begin
            expected_outcome = OUT_OVERFLOW;
        end else begin
            expected_outcome = OUT_KEEP;
        end
    end

    reg [       2:0] outcome_q;
    reg [      31:0] keep_hit_q;
    reg [TIME_W-1:0] keep_now_q;
    reg [TICK_W-1:0] keep_age_q;
    reg [TICK_W-1:0] keep_limit_q;

    always @(posedge clk) begin
        outcome_q    <= expected_outcome;
        keep_hit_q   <= hit_q;
        keep_now_q   <= now;
        keep_age_q   <= expected_age;
        keep_limit_q <= cfg_age_limit;
    end

    a_keep :
    assert property (@(posedge clk) disable iff (!checking) ev_read |-> wr_valid == (outcome_q == OUT_KEEP))
    else $error("kept hit differs from the rule");

    a_disabled :
    assert property (@(posedge clk) disable iff (!checking)
        ev_read |-> ev_disabled == (outcome_q == OUT_DISABLED))
    else $error("disabled drop differs from the rule");

    a_masked :
    assert property (@(posedge clk) disable iff (!checking)
        ev_read |-> ev_masked == (outcome_q == OUT_MASKED))
    else $error("masked drop differs from the rule");

    a_old_epoch :
    assert property (@(posedge clk) disable iff (!checking)
        ev_read |-> ev_old_epoch == (outcome_q == OUT_OLD_EPOCH))
    else $error("old-epoch drop differs from the rule");

    a_late :
    assert property (@(posedge clk) disable iff (!checking) ev_read |-> ev_late == (outcome_q == OUT_LATE))
    else $error("late drop differs from the rule");

    a_overflow :
    assert property (@(posedge clk) disable iff (!checking)
        ev_read |-> ev_overflow == (outcome_q == OUT_OVERFLOW))
    else $error("overflow drop differs from the rule");

    // ------------------------------------------------------------------------
    // Kept hit, birth and age
    // ------------------------------------------------------------------------
    a_hit_unchanged :
    assert property (@(posedge clk) disable iff (!checking) wr_valid |-> wr_hit == keep_hit_q)
    else $error("kept hit word changed");

    a_birth :
    assert property (@(posedge clk) disable iff (!checking)
        wr_valid |-> (wr_birth + {{(TIME_W - TICK_W) {1'b0}}, keep_age_q}) == keep_now_q)
    else $error("birth is not the classification time less the age");

    a_kept_age_in_limit :
    assert property (@(posedge clk) disable iff (!checking) wr_valid |-> keep_age_q <= keep_limit_q)
    else $error("hit kept beyond AGE_LIMIT");

    a_busy :
    assert property (@(posedge clk) disable iff (!checking) busy == (wr_valid || (hit_valid_q && cfg_enable)))
    else $error("busy differs from a kept hit in flight");

endmodule

bind ahs_cdb_eoc_read ahs_cdb_eoc_read_chk #(
    .PAIRS  (PAIRS),
    .PAIR_W (PAIR_W),
    .LATENCY(LATENCY)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .eoc_pending    (eoc_pending),
    .eoc_read       (eoc_read),
    .eoc_addr       (eoc_addr),
    .eoc_rvalid     (eoc_rvalid),
    .eoc_rhit       (eoc_rhit),
    .eoc_repoch     (eoc_repoch),
    .cfg_enable     (cfg_enable),
    .cfg_pair_enable(cfg_pair_enable),
    .cfg_age_limit  (cfg_age_limit),
    .tick           (tick),
    .epoch          (epoch),
    .now            (now),
    .buf_full       (buf_full),
    .wr_valid       (wr_valid),
    .wr_hit         (wr_hit),
    .wr_birth       (wr_birth),
    .ev_read        (ev_read),
    .ev_empty       (ev_empty),
    .ev_disabled    (ev_disabled),
    .ev_masked      (ev_masked),
    .ev_old_epoch   (ev_old_epoch),
    .ev_late        (ev_late),
    .ev_overflow    (ev_overflow),
    .busy           (busy)
);
