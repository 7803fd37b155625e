// ============================================================================
// ahs_cdb_timebase_chk.sv : tick, epoch bit and timestamp bus checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_cdb_timebase_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ts_reset,
    input wire [10:0] tick,
    input wire        epoch,
    input wire [16:0] now,
    input wire        ts_reset_event,
    input wire [11:0] ts_gray
);

    // ------------------------------------------------------------------------
    // Counting and restart
    // ------------------------------------------------------------------------
    a_tick_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        ts_reset
    ) |-> tick == $past(
        tick
    ) + 11'd1)
    else $error("tick did not advance by one");

    a_tick_restart :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && ts_reset |=> (tick == 11'd0) &&
        ts_reset_event)
    else $error("TS_RESET did not restart the tick");

    a_epoch_toggle :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> (epoch != $past(
        epoch
    )) == $past(
        ts_reset
    ))
    else $error("epoch bit changed without TS_RESET or kept at TS_RESET");

    a_event_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> ts_reset_event == $past(
        ts_reset
    ))
    else $error("TS_RESET event not in the clock after the pin");

    a_now_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> now == $past(now) + 17'd1)
    else $error("clock count did not advance by one");

    // ------------------------------------------------------------------------
    // Timestamp bus
    // ------------------------------------------------------------------------
    a_bus_value :
    assert property (@(posedge clk) disable iff (!rst_n) ts_gray == {epoch, tick ^ (tick >> 1)})
    else $error("timestamp bus differs from the tick and epoch bit of its clock");

    a_bus_one_bit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !ts_reset_event |-> $countones(
        ts_gray ^ $past(ts_gray)
    ) == 1)
    else $error("timestamp bus changed in more than one bit");

endmodule

bind ahs_cdb_timebase ahs_cdb_timebase_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ts_reset      (ts_reset),
    .tick          (tick),
    .epoch         (epoch),
    .now           (now),
    .ts_reset_event(ts_reset_event),
    .ts_gray       (ts_gray)
);
