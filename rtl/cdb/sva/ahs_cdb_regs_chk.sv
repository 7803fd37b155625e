// ============================================================================
// ahs_cdb_regs_chk.sv : APB slave, settings rules and counter checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_cdb_regs_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         apb_psel,
    input wire         apb_penable,
    input wire         apb_pwrite,
    input wire         apb_pready,
    input wire         apb_pslverr,
    input wire [ 31:0] apb_prdata,
    input wire         cfg_enable,
    input wire         cfg_mode,
    input wire [  8:0] cfg_latency,
    input wire [  5:0] cfg_window,
    input wire [  9:0] cfg_decide_age,
    input wire [ 10:0] cfg_age_limit,
    input wire [  4:0] cfg_frame_max,
    input wire         settings_clear,
    input wire         status_idle,
    input wire [ 12:0] buf_level,
    input wire [ 12:0] peak_q,
    input wire         peak_write,
    input wire [ 13:0] clear,
    input wire [447:0] count_q
);

    wire setup_phase = rst_n && apb_psel && !apb_penable;
    wire access_phase = apb_psel && apb_penable;

    // ------------------------------------------------------------------------
    // APB responses
    // ------------------------------------------------------------------------
    // From the second edge of a reset, because a simulation that starts
    // with the reset already low has no edge to clear the flops at once.
    a_pready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready)
    else $error("PREADY while in reset");

    a_pready_access :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access_phase)
    else $error("PREADY outside the access phase");

    a_pslverr_ready :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
    else $error("PSLVERR without PREADY");

    a_pready_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
    else $error("PREADY held past the end of a transfer");

    a_write_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && apb_pwrite ##1 access_phase |-> apb_pready)
    else $error("write not answered in the first access cycle");

    a_read_one_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && !apb_pwrite ##1 access_phase |-> !apb_pready ##1 apb_pready)
    else $error("read not answered in the second access cycle");

    a_error_read_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_pready && apb_pslverr |-> (apb_prdata == 32'd0))
    else $error("failed access returned data");

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    a_latency_range :
    assert property (@(posedge clk) disable iff (!rst_n) (cfg_latency != 9'd0))
    else $error("LATENCY of zero");

    a_window_range :
    assert property (@(posedge clk) disable iff (!rst_n) (cfg_window >= 6'd1) && (cfg_window <= 6'd32))
    else $error("WINDOW outside 1 to 32");

    a_frame_max_range :
    assert property (@(posedge clk) disable iff (!rst_n) (cfg_frame_max >= 5'd1) && (cfg_frame_max <= 5'd16))
    else $error("FRAME_MAX outside 1 to 16");

    a_decide_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        ({2'b00, cfg_latency} + {5'd0, cfg_window}) <= cfg_age_limit)
    else $error("LATENCY + WINDOW above AGE_LIMIT");

    a_decide_age :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> cfg_decide_age == ({1'b0, $past(
        cfg_latency
    )} + {4'd0, $past(
        cfg_window
    )} - 10'd1))
    else $error("DECIDE_AGE not one clock behind LATENCY and WINDOW");

    a_timing_settings_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && ($changed(
        cfg_latency
    ) || $changed(
        cfg_window
    ) || $changed(
        cfg_age_limit
    ) || $changed(
        cfg_mode
    )) |-> !$past(
        cfg_enable
    ) && $past(
        status_idle, 2
    ))
    else $error("timing setting changed while enabled or busy");

    a_ring_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && ($changed(
        cfg_latency
    ) || $changed(
        cfg_window
    ) || $changed(
        cfg_mode
    )) |-> settings_clear)
    else $error("ring not cleared after a change of MODE, LATENCY or WINDOW");

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    a_peak_level :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> peak_q >= $past(
        buf_level
    ) || $past(
        peak_write
    ))
    else $error("peak level below a level seen");

    genvar counter;
    generate
        for (counter = 0; counter < 14; counter = counter + 1) begin : g_counter
            a_counter_monotonic :
            assert property (@(posedge clk) disable iff (!rst_n) !$past(
                clear[counter]
            ) && $past(
                rst_n
            ) |-> count_q[counter*32+:32] >= $past(
                count_q[counter*32+:32]
            ))
            else $error("counter %0d went down without a clear", counter);
        end
    endgenerate

endmodule

bind ahs_cdb_regs ahs_cdb_regs_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .apb_prdata    (apb_prdata),
    .cfg_enable    (cfg_enable),
    .cfg_mode      (cfg_mode),
    .cfg_latency   (cfg_latency),
    .cfg_window    (cfg_window),
    .cfg_decide_age(cfg_decide_age),
    .cfg_age_limit (cfg_age_limit),
    .cfg_frame_max (cfg_frame_max),
    .settings_clear(settings_clear),
    .status_idle   (status_idle),
    .buf_level     (buf_level),
    .peak_q        (peak_q),
    .peak_write    (peak_write),
    .clear         (clear),
    .count_q       (count_q)
);
