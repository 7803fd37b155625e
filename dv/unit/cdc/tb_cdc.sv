// ============================================================================
// tb_cdc.sv : crossing FIFO unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_cdc;

    localparam int DEPTH = 64;
    localparam int WIDTH = 35;
    localparam int MAX_FRAME_HITS = 16;
    localparam int SERIAL_W = 32;

    localparam int PHASE_LINK_CYCLES = 6000;
    localparam int DRAIN_SORT_CYCLES = 20000;
    localparam int RELEASE_LINK_CYCLES = 400;
    localparam int WATCHDOG_LINK_CYCLES = 200000;

    localparam int RESETS_NONE = 0;
    localparam int RESETS_LINK = 1;
    localparam int RESETS_SORT = 2;
    localparam int RESETS_PULSE = 3;
    localparam int RESETS_MIXED = 4;
    localparam int RESETS_CHAIN = 5;

    // ------------------------------------------------------------------------
    // Clocks and resets
    // ------------------------------------------------------------------------
    real  link_period;
    real  sort_period;
    logic link_clk;
    logic sort_clk;
    logic link_rst_n;
    logic sort_rst_n;

    initial begin
        link_period = 8.0;
        sort_period = 2.222;
        link_clk    = 1'b0;
        #($urandom_range(0, 1000) / 250.0);
        forever #(link_period / 2.0) link_clk = ~link_clk;
    end

    initial begin
        sort_clk = 1'b0;
        #($urandom_range(0, 1000) / 500.0);
        forever #(sort_period / 2.0) sort_clk = ~sort_clk;
    end

    // ------------------------------------------------------------------------
    // Design under test
    // ------------------------------------------------------------------------
    wire              link_rst_sync_n;
    wire              sort_rst_sync_n;
    wire              link_hold;
    wire              link_clear;
    wire              sort_hold;
    wire              sort_clear;
    wire              link_sees_sort_reset;
    wire              sort_sees_link_reset;

    logic             wr_push;
    logic [WIDTH-1:0] wr_data;
    logic             wr_commit;
    logic             wr_rollback;
    wire              wr_full;
    wire              rd_valid;
    wire  [WIDTH-1:0] rd_data;
    logic             rd_ready;

    ahs_reset_sync u_link_rst (
        .clk      (link_clk),
        .rst_raw_n(link_rst_n),
        .rst_n    (link_rst_sync_n)
    );

    ahs_reset_sync u_sort_rst (
        .clk      (sort_clk),
        .rst_raw_n(sort_rst_n),
        .rst_n    (sort_rst_sync_n)
    );

    ahs_xing_ctrl u_xing (
        .link_clk            (link_clk),
        .link_rst_raw_n      (link_rst_n),
        .sort_clk            (sort_clk),
        .sort_rst_raw_n      (sort_rst_n),
        .link_hold           (link_hold),
        .link_clear          (link_clear),
        .sort_hold           (sort_hold),
        .sort_clear          (sort_clear),
        .link_sees_sort_reset(link_sees_sort_reset),
        .sort_sees_link_reset(sort_sees_link_reset)
    );

    ahs_link_cdc #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_cdc (
        .wr_clk     (link_clk),
        .wr_hold    (link_hold),
        .wr_clear   (link_clear),
        .wr_push    (wr_push),
        .wr_data    (wr_data),
        .wr_commit  (wr_commit),
        .wr_rollback(wr_rollback),
        .wr_full    (wr_full),
        .rd_clk     (sort_clk),
        .rd_hold    (sort_hold),
        .rd_clear   (sort_clear),
        .rd_valid   (rd_valid),
        .rd_data    (rd_data),
        .rd_ready   (rd_ready)
    );

    // ------------------------------------------------------------------------
    // Scoreboard of committed frames
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] expected_q        [$];
    logic [WIDTH-1:0] pending_q         [$];

    int               phase_errors;
    int               total_errors;
    int               tests_passed;
    int               tests_failed;
    int               stat_pushed;
    int               stat_committed;
    int               stat_rolled_back;
    int               stat_read;
    int               stat_lost;
    int               stat_full_pushes;
    int               stat_link_resets;
    int               stat_sort_resets;
    int               stat_short_pulses;
    int               stat_probes;

    task automatic fail(input string what);
        phase_errors++;
        total_errors++;
        if (total_errors <= 20) begin
            $display("[%0t] ERROR %s", $time, what);
        end
    endtask

    // Entries committed before a clear are lost with the crossing state,
    // so the clear in either domain empties the expected queue.
    always @(posedge link_clk) begin
        if (link_clear) begin
            stat_lost += expected_q.size();
            expected_q.delete();
            pending_q.delete();
        end
    end

    always @(posedge sort_clk) begin
        if (sort_clear) begin
            stat_lost += expected_q.size();
            expected_q.delete();
        end
    end

    // ------------------------------------------------------------------------
    // Write BFM, link domain
    // ------------------------------------------------------------------------
    // A frame is a run of pushes with random gaps, ended by a commit or a
    // rollback, optionally in the cycle of its last push. Once the crossing
    // holds, the BFM offers one-entry frames (push and commit together) in
    // every cycle, so the first cycle after the release is always used.
    logic                writer_enable;
    logic                writer_busy;
    logic [SERIAL_W-1:0] serial;
    int                  frame_gap_max;
    int                  hit_gap_max;

    int                  hits_left;
    int                  gap_left;
    bit                  end_with_last;
    bit                  end_commit;
    bit                  frame_broken;
    bit                  probe_armed;

    function automatic logic [WIDTH-1:0] next_entry();
        serial = serial + 1;
        return {3'($urandom_range(0, 7)), serial};
    endfunction

    task automatic start_frame();
        hits_left     = $urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, MAX_FRAME_HITS);
        gap_left      = 0;
        end_with_last = 1'($urandom_range(0, 1));
        end_commit    = $urandom_range(0, 3) != 0;
        frame_broken  = 1'b0;
        writer_busy   = 1'b1;
    endtask

    always @(posedge link_clk) begin
        bit accept;

        // Effect of the cycle that ends at this edge
        accept = wr_push && !wr_full;
        if (link_rst_sync_n) begin
            if (wr_push) begin
                stat_pushed++;
            end
            if (wr_push && wr_full) begin
                stat_full_pushes++;
                frame_broken = 1'b1;
            end
            if (accept) begin
                pending_q.push_back(wr_data);
            end
            if (wr_commit && !link_hold) begin
                stat_committed += pending_q.size();
                while (pending_q.size() > 0) begin
                    expected_q.push_back(pending_q.pop_front());
                end
                if (probe_armed && !link_hold) begin
                    if (!accept) begin
                        fail("push refused in the first cycle after the crossing released");
                    end
                    probe_armed = 1'b0;
                    stat_probes++;
                end
            end else if (wr_rollback && !link_hold) begin
                stat_rolled_back += pending_q.size();
                pending_q.delete();
            end
        end

        if (link_hold) begin
            probe_armed  = 1'b1;
            frame_broken = 1'b1;
            writer_busy  = 1'b0;
        end

        // Next cycle
        wr_push     <= 1'b0;
        wr_commit   <= 1'b0;
        wr_rollback <= 1'b0;
        wr_data     <= {WIDTH{1'b0}};

        if (!link_rst_sync_n) begin
            writer_busy = 1'b0;
            pending_q.delete();
        end else if (probe_armed) begin
            wr_push   <= 1'b1;
            wr_commit <= 1'b1;
            wr_data   <= next_entry();
        end else if (writer_busy) begin
            if (gap_left > 0) begin
                gap_left--;
            end else if (hits_left > 0) begin
                wr_push <= 1'b1;
                wr_data <= next_entry();
                hits_left--;
                if (hits_left == 0 && end_with_last) begin
                    if (end_commit && !(frame_broken && $urandom_range(0, 9) != 0)) begin
                        wr_commit <= 1'b1;
                    end else begin
                        wr_rollback <= 1'b1;
                    end
                    writer_busy = 1'b0;
                    gap_left    = $urandom_range(0, frame_gap_max);
                end else begin
                    gap_left = $urandom_range(0, hit_gap_max);
                end
            end else begin
                if (end_commit && !(frame_broken && $urandom_range(0, 9) != 0)) begin
                    wr_commit <= 1'b1;
                end else begin
                    wr_rollback <= 1'b1;
                end
                writer_busy = 1'b0;
                gap_left    = $urandom_range(0, frame_gap_max);
            end
        end else if (writer_enable) begin
            if (gap_left > 0) begin
                gap_left--;
            end else begin
                start_frame();
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read BFM, sort domain
    // ------------------------------------------------------------------------
    int ready_percent;
    int sort_idle_cycles;

    always @(posedge sort_clk) begin
        if (!sort_rst_sync_n) begin
            rd_ready <= 1'b0;
        end else begin
            if (rd_valid && rd_ready) begin
                stat_read++;
                sort_idle_cycles = 0;
                if (expected_q.size() == 0) begin
                    fail($sformatf("read %h with no committed entry outstanding", rd_data));
                end else if (rd_data !== expected_q[0]) begin
                    fail($sformatf("read %h, expected %h", rd_data, expected_q[0]));
                    // Resynchronize on the entry if it is further down.
                    for (int index = 1; index < expected_q.size(); index++) begin
                        if (expected_q[index] === rd_data) begin
                            repeat (index + 1) void'(expected_q.pop_front());
                            break;
                        end
                    end
                end else begin
                    void'(expected_q.pop_front());
                end
            end
            rd_ready <= ($urandom_range(0, 99) < ready_percent);
            if (expected_q.size() > 0 && !sort_hold && ready_percent > 0) begin
                sort_idle_cycles++;
                if (sort_idle_cycles == 4000) begin
                    fail("reader made no progress for 4000 sort clocks");
                end
            end else begin
                sort_idle_cycles = 0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Crossing handshake checks
    // ------------------------------------------------------------------------
    // The handshake starts from an unknown state and settles within a few
    // clocks of the power-on reset, so these checks wait for it.
    bit checks_armed;

    always @(posedge link_clk) begin
        if (checks_armed && link_clear && !sort_hold) begin
            fail("link half cleared while the sort half runs");
        end
        if (checks_armed && link_rst_sync_n && link_hold && !wr_full) begin
            fail("wr_full low while the crossing holds");
        end
    end

    always @(posedge sort_clk) begin
        if (checks_armed && sort_clear && !link_hold) begin
            fail("sort half cleared while the link half runs");
        end
        if (checks_armed && sort_hold && rd_valid) begin
            fail("rd_valid high while the crossing holds");
        end
    end

    // The sort half is released at least two link clocks after the link
    // half, so registers restarting from a cleared value step normally
    // before the sort half samples them.
    realtime link_release_time;

    always @(negedge link_hold) begin
        link_release_time = $realtime;
    end

    always @(negedge sort_hold) begin
        if (checks_armed && !link_hold && ($realtime - link_release_time) < 2.0 * link_period) begin
            fail("sort half released less than two link clocks after the link half");
        end
    end

    // ------------------------------------------------------------------------
    // Watchdog
    // ------------------------------------------------------------------------
    int link_cycles;

    always @(posedge link_clk) begin
        link_cycles++;
        if (link_cycles == WATCHDOG_LINK_CYCLES) begin
            fail("watchdog expired");
            finish_run();
        end
    end

    // ------------------------------------------------------------------------
    // Reset stimulus
    // ------------------------------------------------------------------------
    task automatic check_hold_rises(input bit link_side);
        // The hold must be up within three edges of its own clock. Counting
        // starts just after the pin falls, because an edge at the same time
        // step may or may not see it.
        #0.001;
        if (link_side) begin
            repeat (4) @(posedge link_clk);
            if (!link_hold) begin
                fail("link hold not raised three link clocks after a reset");
            end
        end else begin
            repeat (4) @(posedge sort_clk);
            if (!sort_hold) begin
                fail("sort hold not raised three sort clocks after a reset");
            end
        end
    endtask

    task automatic pulse_reset(input bit link_side, input real width);
        if (width < link_period) begin
            stat_short_pulses++;
        end
        if (link_side) begin
            stat_link_resets++;
            link_rst_n = 1'b0;
        end else begin
            stat_sort_resets++;
            sort_rst_n = 1'b0;
        end
        fork
            check_hold_rises(1'b1);
            check_hold_rises(1'b0);
            begin
                #(width);
                if (link_side) begin
                    link_rst_n = 1'b1;
                end else begin
                    sort_rst_n = 1'b1;
                end
            end
        join
    endtask

    function automatic real reset_width(input bit short_only);
        int choice;
        choice = short_only ? $urandom_range(0, 1) : $urandom_range(0, 4);
        case (choice)
            0:       return 1.0;
            1:       return 1.0 + $urandom_range(0, 1000) / 1000.0 * (link_period - 2.0);
            2:       return link_period * $urandom_range(1, 4);
            3:       return sort_period * $urandom_range(1, 5);
            default: return link_period * $urandom_range(5, 40);
        endcase
    endfunction

    // One reset, then short pulses of both pins a few nanoseconds apart
    // while the handshake of the first one still runs
    task automatic chain_resets();
        bit first_link;
        first_link = 1'($urandom_range(0, 1));
        pulse_reset(1'($urandom_range(0, 1)), reset_width(1'b0));
        #($urandom_range(0, 12000) / 100.0);
        fork
            pulse_reset(first_link, 1.0 + $urandom_range(0, 2000) / 1000.0);
            begin
                #($urandom_range(0, 250) / 100.0);
                pulse_reset(!first_link, 1.0 + $urandom_range(0, 2000) / 1000.0);
            end
        join
    endtask

    task automatic inject_resets(input int mode, input int link_cycles_total);
        int elapsed;
        int wait_cycles;
        elapsed = 0;
        while (elapsed < link_cycles_total) begin
            wait_cycles = $urandom_range(150, 900);
            repeat (wait_cycles) @(posedge link_clk);
            elapsed += wait_cycles;
            #($urandom_range(0, 1000) / 1000.0 * link_period);
            case (mode)
                RESETS_LINK:  pulse_reset(1'b1, reset_width(1'b0));
                RESETS_SORT:  pulse_reset(1'b0, reset_width(1'b0));
                RESETS_PULSE: pulse_reset(1'($urandom_range(0, 1)), reset_width(1'b1));
                RESETS_MIXED: begin
                    if ($urandom_range(0, 2) == 0) begin
                        fork
                            pulse_reset(1'b1, reset_width(1'b0));
                            begin
                                #($urandom_range(0, 3000) / 100.0);
                                pulse_reset(1'b0, reset_width(1'b0));
                            end
                        join
                    end else begin
                        pulse_reset(1'($urandom_range(0, 1)), reset_width(1'b0));
                    end
                end
                RESETS_CHAIN: begin
                    chain_resets();
                end
                default:      ;
            endcase
        end
    endtask

    // ------------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------------
    task automatic pick_clocks();
        link_period = 7.2 + $urandom_range(0, 1600) / 1000.0;
        sort_period = 1.9 + $urandom_range(0, 700) / 1000.0;
        $display("[%0t] clocks: link %0.3f ns, sort %0.3f ns", $time, link_period, sort_period);
    endtask

    task automatic wait_released();
        int waited;
        waited = 0;
        while ((link_hold || sort_hold || !link_rst_sync_n || !sort_rst_sync_n)
               && waited < RELEASE_LINK_CYCLES) begin
            @(posedge link_clk);
            waited++;
        end
        if (waited >= RELEASE_LINK_CYCLES) begin
            fail("crossing not released after the resets ended");
        end
    endtask

    task automatic run_phase(input string name, input int mode, input int ready_min,
                             input int ready_max);
        int drain_cycles;
        phase_errors = 0;
        pick_clocks();
        $display("[%0t] phase: %s", $time, name);

        writer_enable = 1'b1;
        fork
            inject_resets(mode, PHASE_LINK_CYCLES);
            begin
                int elapsed;
                elapsed = 0;
                while (elapsed < PHASE_LINK_CYCLES) begin
                    ready_percent = $urandom_range(ready_min, ready_max);
                    frame_gap_max = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 12);
                    hit_gap_max   = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 4);
                    repeat (200) @(posedge link_clk);
                    elapsed += 200;
                end
            end
        join

        // Drain
        writer_enable = 1'b0;
        while (writer_busy || probe_armed) begin
            @(posedge link_clk);
        end
        wait_released();
        ready_percent = 100;
        drain_cycles  = 0;
        while (expected_q.size() > 0 && drain_cycles < DRAIN_SORT_CYCLES) begin
            @(posedge sort_clk);
            drain_cycles++;
        end
        if (expected_q.size() > 0) begin
            fail($sformatf("%0d committed entries never read", expected_q.size()));
        end
        repeat (200) @(posedge sort_clk);

        if (phase_errors == 0) begin
            tests_passed++;
            $display("[%0t] PASS %s", $time, name);
        end else begin
            tests_failed++;
            $display("[%0t] FAIL %s (%0d errors)", $time, name, phase_errors);
        end
    endtask

    task automatic finish_run();
        $display("committed %0d, rolled back %0d, read %0d, lost at resets %0d", stat_committed,
                 stat_rolled_back, stat_read, stat_lost);
        $display("pushes %0d, refused as full %0d, first-cycle probes %0d", stat_pushed,
                 stat_full_pushes, stat_probes);
        $display("link resets %0d, sort resets %0d, pulses shorter than a link clock %0d",
                 stat_link_resets, stat_sort_resets, stat_short_pulses);
        if (total_errors > 0 && tests_failed == 0) begin
            tests_failed = 1;
        end
        $display("%0d passed, %0d failed", tests_passed, tests_failed);
        if (tests_failed > 0) begin
            $fatal(1, "tb_cdc failed");
        end
        $finish;
    endtask

    initial begin
        link_rst_n    = 1'b0;
        sort_rst_n    = 1'b0;
        writer_enable = 1'b0;
        writer_busy   = 1'b0;
        probe_armed   = 1'b0;
        serial        = '0;
        ready_percent = 100;
        frame_gap_max = 4;
        hit_gap_max   = 0;
        phase_errors  = 0;
        total_errors  = 0;
        tests_passed  = 0;
        tests_failed  = 0;

        checks_armed  = 1'b0;
        repeat (8) @(posedge link_clk);
        checks_armed = 1'b1;
        repeat (4) @(posedge link_clk);
        link_rst_n = 1'b1;
        #($urandom_range(0, 1000) / 100.0);
        sort_rst_n = 1'b1;
        wait_released();

        run_phase("traffic without resets", RESETS_NONE, 30, 100);
        run_phase("link resets in mid-traffic", RESETS_LINK, 20, 100);
        run_phase("sort resets in mid-traffic", RESETS_SORT, 20, 100);
        run_phase("pulses shorter than a link clock", RESETS_PULSE, 20, 100);
        run_phase("resets of both sides, heavy backpressure", RESETS_MIXED, 2, 40);
        run_phase("resets of both sides, free reader", RESETS_MIXED, 100, 100);
        run_phase("reset pairs during a running handshake", RESETS_CHAIN, 20, 100);

        finish_run();
    end

endmodule
