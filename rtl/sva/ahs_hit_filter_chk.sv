// ============================================================================
// ahs_hit_filter_chk.sv : filter handshake and drop checks
// ============================================================================
module ahs_hit_filter_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [34:0] in_data,
    input wire        in_ready,
    input wire        out_valid,
    input wire [34:0] out_data,
    input wire        out_ready,
    input wire        ev_masked,
    input wire        ev_range,
    input wire        link_reset,
    input wire        alive_q
);

    localparam MARK_BIT = 34;

    wire in_take = in_valid && in_ready;

    // Properties keep their layout, because the formatter splits calls such as
    // $past and $stable across lines.
    // verilog_format: off
    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && !out_ready |=> link_reset || (out_valid && $stable(out_data)))
    else $error("filter output changed or withdrawn while waiting");

    a_full_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        alive_q && out_ready |-> in_ready)
    else $error("input stalled while the output is taken");

    // ------------------------------------------------------------------------
    // Outcomes
    // ------------------------------------------------------------------------
    a_marker_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_take && in_data[MARK_BIT] |=> link_reset
            || (out_valid && (out_data == $past(in_data)) && !ev_masked && !ev_range))
    else $error("marker not passed unchanged");

    a_hit_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_take && !in_data[MARK_BIT] |=> link_reset
            || (((out_valid && (out_data == $past(in_data))) ? 2'd1 : 2'd0)
            + {1'b0, ev_masked} + {1'b0, ev_range} == 2'd1))
    else $error("hit without exactly one outcome");

    a_event_from_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_masked || ev_range |-> $past(in_take))
    else $error("drop event without a taken hit");

    a_reset_empties :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_reset |-> !in_take && !out_valid)
    else $error("entry taken or offered while the link domain is in reset");
    // verilog_format: on

endmodule

bind ahs_hit_filter ahs_hit_filter_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_data  (out_data),
    .out_ready (out_ready),
    .ev_masked (ev_masked),
    .ev_range  (ev_range),
    .link_reset(link_reset),
    .alive_q   (alive_q)
);
