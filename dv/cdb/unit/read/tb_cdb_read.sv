// ============================================================================
// tb_cdb_read.sv : EoC reader and trigger unit testbench
// ============================================================================
module tb_cdb_read #(
    parameter PAIRS = 128
);

    // verilog_format: off
    localparam PAIR_W       = (PAIRS > 1) ? $clog2(PAIRS) : 1;
    localparam LATENCY      = 2;
    localparam RING         = 2048;
    localparam CLOCKS       = 200000;
    localparam EOC_DEPTH    = 4;
    localparam TRIGGER_LOG  = 4096;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Clock, reset and time
    // ------------------------------------------------------------------------
    reg clk;
    reg rst_n;

    initial begin
        clk = 1'b0;
        forever #4 clk = !clk;
    end

    reg     [      10:0] tick;
    reg                  epoch;
    reg     [      16:0] now;
    reg                  ts_reset_event;
    integer              clock_count;

    // ------------------------------------------------------------------------
    // Stimulus settings
    // ------------------------------------------------------------------------
    integer              seed;
    reg                  cfg_enable;
    reg     [ PAIRS-1:0] cfg_pair_enable;
    reg     [      10:0] cfg_age_limit;
    reg                  cfg_mode;
    reg     [       8:0] cfg_latency;
    reg     [       5:0] cfg_window;
    reg     [       9:0] cfg_decide_age;
    reg                  settings_clear;
    reg                  buf_full;
    reg                  trigger;
    reg     [      10:0] look_ts;

    // ------------------------------------------------------------------------
    // Matrix model
    // ------------------------------------------------------------------------
    // Each pair holds up to EOC_DEPTH hits. A read takes the oldest hit at
    // the edge ending its clock and returns it LATENCY clocks later; the
    // pending flag shows the read from that return clock on. Now and then a
    // read returns empty and leaves its hit in place.
    reg     [ PAIRS-1:0] eoc_pending;
    wire                 eoc_read;
    wire    [PAIR_W-1:0] eoc_addr;
    reg                  eoc_rvalid;
    reg     [      31:0] eoc_rhit;
    reg                  eoc_repoch;

    integer              level               [0:PAIRS-1];
    integer              shown               [0:PAIRS-1];
    reg     [      10:0] store_ts            [0:PAIRS-1] [0:EOC_DEPTH-1];
    reg                  store_epoch         [0:PAIRS-1] [0:EOC_DEPTH-1];
    reg     [       4:0] store_tot           [0:PAIRS-1] [0:EOC_DEPTH-1];

    reg     [ LATENCY:1] pipe_valid;
    reg     [      31:0] pipe_hit            [1:LATENCY];
    reg                  pipe_epoch          [1:LATENCY];
    reg     [PAIR_W-1:0] pipe_pair           [1:LATENCY];
    reg     [ LATENCY:1] pipe_read;

    // ------------------------------------------------------------------------
    // Units
    // ------------------------------------------------------------------------
    wire                 wr_valid;
    wire    [      31:0] wr_hit;
    wire    [      16:0] wr_birth;
    wire                 ev_read;
    wire                 ev_empty;
    wire                 ev_disabled;
    wire                 ev_masked;
    wire                 ev_old_epoch;
    wire                 ev_late;
    wire                 ev_overflow;
    wire                 busy;
    wire                 look_bit;
    wire                 ev_trigger;
    wire                 ev_trigger_disabled;

    ahs_cdb_eoc_read #(
        .PAIRS(PAIRS)
    ) u_read (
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

    ahs_cdb_trigger u_trigger (
        .clk                (clk),
        .rst_n              (rst_n),
        .trigger            (trigger),
        .cfg_enable         (cfg_enable),
        .cfg_mode           (cfg_mode),
        .cfg_latency        (cfg_latency),
        .cfg_window         (cfg_window),
        .cfg_decide_age     (cfg_decide_age),
        .settings_clear     (settings_clear),
        .ts_reset_event     (ts_reset_event),
        .tick               (tick),
        .look_ts            (look_ts),
        .look_bit           (look_bit),
        .ev_trigger         (ev_trigger),
        .ev_trigger_disabled(ev_trigger_disabled)
    );

    // ------------------------------------------------------------------------
    // Scoreboard
    // ------------------------------------------------------------------------
    integer        reads;
    integer        returns;
    integer        empties;
    integer        outcomes;
    integer        kept;
    integer        counts        [            0:5];
    integer        errors;
    integer        lookups;
    integer        lookups_set;
    integer        triggers_seen;
    integer        trigger_clock [0:TRIGGER_LOG-1];
    integer        trigger_count;
    integer        last_clear;
    integer        burst;
    integer        clears;
    integer        ts_resets;
    reg            running;

    // xorshift32, so that every stream of draws is well spread
    reg     [31:0] state;

    function automatic integer draw(input integer limit);
        state = state ^ (state << 13);
        state = state ^ (state >> 17);
        state = state ^ (state << 5);
        draw  = (state >> 1) % limit;
    endfunction

    // Expected ring bit of the tick seen at absolute clock t, from the logged
    // trigger clocks
    function automatic reg expected_bit(input integer t);
        integer k;
        integer first;
        integer last;
        expected_bit = 1'b0;
        first = t + cfg_latency;
        last = t + cfg_decide_age;
        if (first <= last_clear) begin
            first = last_clear + 1;
        end
        for (k = 0; k < trigger_count && k < TRIGGER_LOG; k = k + 1) begin
            if (trigger_clock[(trigger_count-1-k)%TRIGGER_LOG] < first) begin
                break;
            end
            if (trigger_clock[(trigger_count-1-k)%TRIGGER_LOG] <= last) begin
                expected_bit = 1'b1;
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Clocked model
    // ------------------------------------------------------------------------
    integer pair;
    integer stage;
    integer slot;
    integer age;
    integer look_age;

    always @(posedge clk) begin
        if (rst_n) begin
            clock_count   <= clock_count + 1;

            // reads on the port, taken at this edge
            pipe_read[1]  <= eoc_read;
            pipe_valid[1] <= 1'b0;
            if (eoc_read) begin
                reads = reads + 1;
                pipe_pair[1] <= eoc_addr;
                if (level[eoc_addr] > 0 && draw(50) != 0) begin
                    pipe_valid[1] <= 1'b1;
                    pipe_hit[1] <= {
                        eoc_addr, 1'b0, 8'd0, store_ts[eoc_addr][0], store_tot[eoc_addr][0]
                    };
                    pipe_epoch[1] <= store_epoch[eoc_addr][0];
                    for (slot = 0; slot < EOC_DEPTH - 1; slot = slot + 1) begin
                        store_ts[eoc_addr][slot] = store_ts[eoc_addr][slot+1];
                        store_epoch[eoc_addr][slot] = store_epoch[eoc_addr][slot+1];
                        store_tot[eoc_addr][slot] = store_tot[eoc_addr][slot+1];
                    end
                    level[eoc_addr] = level[eoc_addr] - 1;
                end
            end
            for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
                pipe_read[stage]  <= pipe_read[stage-1];
                pipe_valid[stage] <= pipe_valid[stage-1];
                pipe_hit[stage]   <= pipe_hit[stage-1];
                pipe_epoch[stage] <= pipe_epoch[stage-1];
                pipe_pair[stage]  <= pipe_pair[stage-1];
            end

            // the pending flag follows a read LATENCY clocks late
            if (pipe_read[LATENCY-1]) begin
                shown[pipe_pair[LATENCY-1]] = shown[pipe_pair[LATENCY-1]] - (pipe_valid[LATENCY-1] ? 1 : 0);
            end

            // new hits, some of them old already
            for (slot = 0; slot < 2; slot = slot + 1) begin
                if (running && draw(100) < burst) begin
                    pair = draw(PAIRS);
                    if (level[pair] < EOC_DEPTH) begin
                        case (draw(
                            8
                        ))
                            0: age = draw(2048);
                            1: age = cfg_age_limit - draw(12);
                            default: age = draw(64);
                        endcase
                        store_ts[pair][level[pair]] = tick - age[10:0];
                        store_epoch[pair][level[pair]] = (draw(40) == 0) ? !epoch : epoch;
                        store_tot[pair][level[pair]] = draw(32);
                        level[pair] = level[pair] + 1;
                        shown[pair] = shown[pair] + 1;
                    end
                end
            end
            for (pair = 0; pair < PAIRS; pair = pair + 1) begin
                eoc_pending[pair] <= (shown[pair] > 0);
            end

            // counts
            if (ev_read) begin
                returns = returns + 1;
            end
            if (ev_empty) begin
                empties = empties + 1;
            end
            outcomes = outcomes + wr_valid + ev_disabled + ev_masked + ev_old_epoch + ev_late + ev_overflow;
            kept = kept + wr_valid;
            counts[0] = counts[0] + ev_disabled;
            counts[1] = counts[1] + ev_masked;
            counts[2] = counts[2] + ev_old_epoch;
            counts[3] = counts[3] + ev_late;
            counts[4] = counts[4] + ev_overflow;
            counts[5] = counts[5] + wr_valid;
            triggers_seen = triggers_seen + ev_trigger;

            // ring lookup against the trigger log
            look_age = (tick - look_ts) & 11'h7FF;
            if (look_age > cfg_decide_age && clock_count - look_age > last_clear) begin
                lookups = lookups + 1;
                if (look_bit !== expected_bit(clock_count - look_age)) begin
                    errors = errors + 1;
                    if (errors < 10) begin
                        $display("ERROR clock %0d: ring bit of tick %0d (age %0d) is %b",
                                 clock_count, look_ts, look_age, look_bit);
                    end
                end
                lookups_set = lookups_set + look_bit;
            end
        end
    end

    always @(*) begin
        eoc_rvalid = pipe_read[LATENCY] && pipe_valid[LATENCY];
        eoc_rhit   = pipe_valid[LATENCY] ? pipe_hit[LATENCY] : 32'hDEAD_BEEF;
        eoc_repoch = pipe_epoch[LATENCY];
    end

    // ------------------------------------------------------------------------
    // Time, settings and triggers, changed after each edge
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst_n) begin
            #1;
            ts_reset_event = 1'b0;
            settings_clear = 1'b0;
            now = now + 1'b1;
            if (draw(20000) == 0) begin
                tick = 11'd0;
                epoch = !epoch;
                ts_reset_event = 1'b1;
                last_clear = clock_count;
                ts_resets = ts_resets + 1;
            end else begin
                tick = tick + 1'b1;
            end

            trigger = running && ((draw(100) < 3) || (ts_reset_event && draw(2) == 0));
            if (trigger) begin
                trigger_clock[trigger_count%TRIGGER_LOG] = clock_count;
                trigger_count = trigger_count + 1;
            end

            if (draw(3000) == 0) begin
                cfg_enable = !cfg_enable;
            end
            if (draw(500) == 0) begin
                pair = draw(PAIRS);
                cfg_pair_enable[pair] = !cfg_pair_enable[pair];
            end
            buf_full = (draw(100) < 5);
            if (draw(700) == 0) begin
                burst = draw(101);
            end

            // settings written while disabled, DECIDE_AGE one clock later
            cfg_decide_age = cfg_latency + cfg_window - 1;
            if (!cfg_enable && draw(5000) == 0) begin
                cfg_latency = 1 + draw(511);
                case (draw(
                    4
                ))
                    0: cfg_window = 1;
                    1: cfg_window = 32;
                    default: cfg_window = 1 + draw(32);
                endcase
                cfg_age_limit = cfg_latency + cfg_window - 1 +
                    draw(2048 - cfg_latency - cfg_window);
                cfg_mode = draw(2);
                settings_clear = 1'b1;
                last_clear = clock_count;
                clears = clears + 1;
                if (running && !trigger && draw(2) == 0) begin
                    trigger = 1'b1;
                    trigger_clock[trigger_count%TRIGGER_LOG] = clock_count;
                    trigger_count = trigger_count + 1;
                end
            end

            look_ts = tick - cfg_decide_age - 1 -
                ((draw(4) == 0) ? 0 : draw(2048 - cfg_decide_age));
        end
    end

    // ------------------------------------------------------------------------
    // Run
    // ------------------------------------------------------------------------
    initial begin
        if (!$value$plusargs("SEED=%d", seed)) begin
            seed = 1;
        end
        state = 32'h9E37_79B9 ^ seed;
        rst_n = 1'b0;
        tick = 11'd5;
        epoch = 1'b0;
        now = 17'd100;
        ts_reset_event = 1'b0;
        settings_clear = 1'b0;
        clock_count = 0;
        cfg_enable = 1'b1;
        cfg_pair_enable = {PAIRS{1'b1}};
        cfg_latency = 9'd400;
        cfg_window = 6'd4;
        cfg_decide_age = 10'd403;
        cfg_age_limit = 11'd700;
        cfg_mode = 1'b0;
        buf_full = 1'b0;
        trigger = 1'b0;
        look_ts = 11'd0;
        eoc_pending = {PAIRS{1'b0}};
        pipe_read = '0;
        pipe_valid = '0;
        reads = 0;
        returns = 0;
        empties = 0;
        outcomes = 0;
        kept = 0;
        errors = 0;
        lookups = 0;
        lookups_set = 0;
        triggers_seen = 0;
        trigger_count = 0;
        last_clear = 0;
        burst = 60;
        clears = 0;
        ts_resets = 0;
        running = 1'b1;
        for (slot = 0; slot < 6; slot = slot + 1) begin
            counts[slot] = 0;
        end
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            level[pair] = 0;
            shown[pair] = 0;
        end
        // hits waiting at reset in the first and the last pair
        for (pair = 0; pair < PAIRS; pair = pair + PAIRS - 1) begin
            for (slot = 0; slot < 2; slot = slot + 1) begin
                store_ts[pair][slot] = tick;
                store_epoch[pair][slot] = epoch;
                store_tot[pair][slot] = slot;
            end
            level[pair] = 2;
            shown[pair] = 2;
            eoc_pending[pair] = 1'b1;
        end
        // The reset rises at a clock edge, as from the synchronizer, with a
        // trigger in the last clock of the reset
        repeat (2) @(posedge clk);
        #1 trigger = 1'b1;
        @(posedge clk);
        rst_n <= 1'b1;
        #1 trigger = 1'b0;

        repeat (CLOCKS) @(posedge clk);
        running = 1'b0;
        cfg_pair_enable = {PAIRS{1'b1}};
        while (eoc_pending != '0) begin
            @(posedge clk);
        end
        repeat (20) @(posedge clk);
        #2;

        $display("reads %0d returns %0d empty %0d outcomes %0d", reads, returns, empties, outcomes);
        $display("kept %0d disabled %0d masked %0d old epoch %0d late %0d overflow %0d", counts[5],
                 counts[0], counts[1], counts[2], counts[3], counts[4]);
        $display("ring clears %0d TS_RESET %0d", clears, ts_resets);
        $display("triggers %0d counted %0d lookups %0d set %0d", trigger_count, triggers_seen,
                 lookups, lookups_set);
        if (reads != returns + empties) begin
            errors = errors + 1;
            $display("ERROR reads %0d != returns %0d + empty %0d", reads, returns, empties);
        end
        if (returns != outcomes) begin
            errors = errors + 1;
            $display("ERROR returns %0d != outcomes %0d", returns, outcomes);
        end
        if (triggers_seen != trigger_count) begin
            errors = errors + 1;
            $display("ERROR triggers %0d counted %0d", trigger_count, triggers_seen);
        end
        // every return's outcome, every ring lookup and the three totals
        $display("%0d passed, %0d failed", outcomes + lookups + 3 - errors, errors);
        if (errors == 0) begin
            $display("PASS tb_cdb_read");
        end else begin
            $error("FAIL tb_cdb_read: %0d errors", errors);
        end
        $finish;
    end

endmodule
