// ============================================================================
// ahs_tf_slice_rx_chk.sv : slice receiver stream, FIFO and event checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_tf_slice_rx_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire [255:0] s_axis_tdata,
    input wire [ 31:0] s_axis_tkeep,
    input wire         s_axis_tlast,
    input wire [  1:0] s_axis_tuser,
    input wire         cfg_enable,
    input wire [  2:0] st_slots_free,
    input wire [  1:0] starts_pending,
    input wire         do_start,
    input wire [  1:0] rx_hit_valid,
    input wire         rx_start,
    input wire         rx_commit,
    input wire         rx_discard,
    input wire [  5:0] rx_fmt_error,
    input wire         rx_idle,
    input wire [  4:0] fifo_level,
    input wire         fifo_push,
    input wire         fifo_pop,
    input wire         input_held
);

    `include "ahs_tf_defs.vh"

    localparam [4:0] DEPTH = AHS_TF_IN_DEPTH;

    wire  in_fire = s_axis_tvalid && s_axis_tready;
    wire  any_hit = (rx_hit_valid != 2'b00);

    // slice open between rx_start and its commit or discard
    logic slice_open;
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) slice_open <= 1'b0;
        else if (rx_start) slice_open <= 1'b1;
        else if (rx_commit || rx_discard) slice_open <= 1'b0;
    end

    // ------------------------------------------------------------------------
    // Input stream
    // ------------------------------------------------------------------------
    // From the second edge of a reset, because a simulation that starts
    // with the reset already low has no edge to clear the flops at once.
    a_ready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_tready)
    else $error("input ready while in reset");

    a_source_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
        s_axis_tdata
    ) && $stable(
        s_axis_tkeep
    ) && $stable(
        s_axis_tlast
    ) && $stable(
        s_axis_tuser
    ))
    else $error("input beat changed or withdrawn while waiting");

    a_ready_held :
    assert property (@(posedge clk) disable iff (!rst_n) input_held |-> !s_axis_tready)
    else $error("input ready while held by a clear enable");

    a_hold_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_fire && s_axis_tlast && !cfg_enable ##1 !cfg_enable |-> !s_axis_tready)
    else $error("input taken past a slice boundary while disabled");

    // ------------------------------------------------------------------------
    // Input FIFO
    // ------------------------------------------------------------------------
    a_fifo_level :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= DEPTH)
    else $error("input FIFO level out of range");

    a_fifo_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_level < DEPTH)
    else $error("input FIFO written while full");

    a_fifo_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_level != 5'd0)
    else $error("input FIFO read while empty");

    a_fifo_push_fire :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push == in_fire)
    else $error("input FIFO write without a transfer");

    // ------------------------------------------------------------------------
    // Hits and slice events
    // ------------------------------------------------------------------------
    a_one_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {any_hit, rx_start, rx_commit, rx_discard}
    ))
    else $error("two events, or an event with hits, in one clock");

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n) rx_hit_valid[1] |-> rx_hit_valid[0])
    else $error("lane 1 valid without lane 0");

    a_start_closed :
    assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> !slice_open)
    else $error("start inside an open slice");

    a_end_open :
    assert property (@(posedge clk) disable iff (!rst_n) rx_commit || rx_discard |-> slice_open)
    else $error("commit or discard without a start");

    a_hits_open :
    assert property (@(posedge clk) disable iff (!rst_n) any_hit |-> slice_open)
    else $error("hits outside a slice");

    a_start_slot :
    assert property (@(posedge clk) disable iff (!rst_n) do_start |-> st_slots_free > {1'b0, starts_pending})
    else $error("start without a free slot");

    a_starts_within_free :
    assert property (@(posedge clk) disable iff (!rst_n) {1'b0, starts_pending} <= st_slots_free)
    else $error("more starts on their way than free slots");

    a_fmt_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_fmt_error))
    else $error("two format errors in one clock");

    a_discard_counted :
    assert property (@(posedge clk) disable iff (!rst_n) rx_discard |-> (rx_fmt_error != 6'd0))
    else $error("discard without a format error");

    a_error_discards :
    assert property (@(posedge clk) disable iff (!rst_n) (rx_fmt_error != 6'd0) && slice_open |-> rx_discard)
    else $error("failed slice not discarded");

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_idle |-> !cfg_enable && !slice_open && (fifo_level == 5'd0) && !s_axis_tready)
    else $error("idle with work left");

endmodule

bind ahs_tf_slice_rx ahs_tf_slice_rx_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .cfg_enable    (cfg_enable),
    .st_slots_free (st_slots_free),
    .starts_pending(starts_pending),
    .do_start      (do_start),
    .rx_hit_valid  (rx_hit_valid),
    .rx_start      (rx_start),
    .rx_commit     (rx_commit),
    .rx_discard    (rx_discard),
    .rx_fmt_error  (rx_fmt_error),
    .rx_idle       (rx_idle),
    .fifo_level    (fifo_level_q),
    .fifo_push     (in_take),
    .fifo_pop      (fifo_pop),
    .input_held    (input_held)
);
