// ============================================================================
// ahs_run_ctrl_chk.sv : run-control port and time base checks
// ============================================================================
module ahs_run_ctrl_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        xing_hold,
    input wire        cmd_valid,
    input wire        cmd_ready,
    input wire [ 1:0] cmd,
    input wire        run_active,
    input wire [31:0] tick,
    input wire [31:0] tick_gray,
    input wire [31:0] offset,
    input wire        rx_run_active,
    input wire        rx_cmd_req,
    input wire [ 1:0] rx_cmd,
    input wire [31:0] rx_offset,
    input wire        cmd_pending,
    input wire        illegal_cmd
);

    // The reset is sampled by disable iff, which lint takes for a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */

    localparam [1:0] CMD_NONE = 2'd0;
    localparam [1:0] CMD_RUN_START = 2'd1;
    localparam [1:0] CMD_TS_RESET = 2'd2;
    localparam [1:0] CMD_DRAIN = 2'd3;

    wire accept = cmd_valid && cmd_ready;
    wire legal = accept && ((cmd == CMD_RUN_START && !run_active) || cmd == CMD_TS_RESET ||
                            (cmd == CMD_DRAIN && run_active));
    wire illegal = accept && ((cmd == CMD_RUN_START && run_active) || (cmd == CMD_DRAIN && !run_active));

    // ------------------------------------------------------------------------
    // Command port, slave side
    // ------------------------------------------------------------------------
    a_ready_low :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_pending || xing_hold |-> !cmd_ready)
    else $error("ready high while a command is pending or the crossing is held");

    a_accept_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        legal |=> rx_cmd_req && cmd_pending && rx_cmd == $past(
        cmd
    ) && !illegal_cmd)
    else $error("accepted command did not reach the receivers");

    a_accept_illegal :
    assert property (@(posedge clk) disable iff (!rst_n) illegal |=> illegal_cmd && !rx_cmd_req && !cmd_pending)
    else $error("illegal command not consumed and flagged");

    a_illegal_cause :
    assert property (@(posedge clk) disable iff (!rst_n) illegal_cmd |-> $past(illegal))
    else $error("illegal flag without an illegal command");

    a_none_ignored :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && cmd == CMD_NONE |=> !rx_cmd_req && !illegal_cmd && !cmd_pending)
    else $error("empty command had an effect");

    // ------------------------------------------------------------------------
    // Receiver request and run state
    // ------------------------------------------------------------------------
    a_req_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) rx_cmd_req |=> !rx_cmd_req)
    else $error("receiver request longer than one cycle");

    a_req_code :
    assert property (@(posedge clk) disable iff (!rst_n) rx_cmd_req |-> rx_cmd != CMD_NONE)
    else $error("receiver request without a command");

    a_req_offset :
    assert property (@(posedge clk) disable iff (!rst_n) rx_cmd_req |-> rx_offset == offset)
    else $error("receiver request offset differs from O");

    a_run_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        run_active
    ) |-> $past(
        accept && cmd == CMD_RUN_START
    ))
    else $error("run started without an accepted RUN_START");

    a_rx_run_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !cmd_pending |-> rx_run_active == run_active)
    else $error("receiver run state differs from the run state while nothing is pending");

    a_resync :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        xing_hold
    ) && run_active |=> rx_cmd_req && rx_cmd == CMD_RUN_START)
    else $error("no resynchronizing RUN_START after the hold");

    // ------------------------------------------------------------------------
    // Time base
    // ------------------------------------------------------------------------
    a_tick_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> tick == $past(
        tick
    ) + 32'd1)
    else $error("tick counter did not step by one");

    a_tick_gray :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> tick_gray == (tick ^ (tick >> 1)))
    else $error("gray copy differs from the tick counter");

    a_gray_one_bit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> $countones(
        tick_gray ^ $past(tick_gray)
    ) <= 1)
    else $error("gray copy changed more than one bit");

    a_ts_reset_offset :
    assert property (@(posedge clk) disable iff (!rst_n) legal && cmd == CMD_TS_RESET |=> tick == offset)
    else $error("reference time not zero after TS_RESET");

endmodule

bind ahs_run_ctrl ahs_run_ctrl_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .xing_hold    (xing_hold),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd          (cmd),
    .run_active   (run_active),
    .tick         (tick),
    .tick_gray    (tick_gray),
    .offset       (offset),
    .rx_run_active(rx_run_active),
    .rx_cmd_req   (rx_cmd_req),
    .rx_cmd       (rx_cmd),
    .rx_offset    (rx_offset),
    .cmd_pending  (cmd_pending),
    .illegal_cmd  (illegal_cmd)
);
