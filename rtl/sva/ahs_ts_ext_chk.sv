// ============================================================================
// ahs_ts_ext_chk.sv : extender handshake and marker checks
// ============================================================================
module ahs_ts_ext_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [34:0] in_data,
    input wire        in_ready,
    input wire        out_valid,
    input wire [29:0] out_seq,
    input wire [26:0] out_entry,
    input wire        out_ready,
    input wire        mk_valid,
    input wire [ 1:0] mk_cmd,
    input wire [31:0] mk_offset,
    input wire        mk_release,
    input wire        link_reset,
    input wire        ev_late,
    input wire        ev_early
);

    localparam MARK_BIT = 34;
    localparam OUT_DEPTH = 4;

    // Hits taken in and not yet out as a router transfer or a drop
    logic [3:0] hits_open;

    wire        hit_in = in_valid && in_ready && !in_data[MARK_BIT];
    wire        hit_out = out_valid && out_ready;
    wire        hit_drop = ev_late || ev_early;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hits_open <= 4'd0;
        end else if (link_reset) begin
            hits_open <= 4'd0;
        end else begin
            hits_open <= hits_open + {3'd0, hit_in} - {3'd0, hit_out} - {3'd0, hit_drop};
        end
    end

    // Properties keep their layout, because the formatter splits calls such as
    // $past and $stable across lines.
    // verilog_format: off
    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && !out_ready |=> link_reset
            || (out_valid && $stable(out_seq) && $stable(out_entry)))
    else $error("router output changed or withdrawn while waiting");

    a_in_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid && !in_ready |=> link_reset || (in_valid && $stable(in_data)))
    else $error("input entry changed or withdrawn while waiting");

    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ev_late && ev_early))
    else $error("hit counted both late and early");

    a_reset_silent :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_reset |-> !in_valid && !out_valid && !mk_valid
            ##1 !ev_late && !ev_early)
    else $error("entry, hit or drop event while the link domain is in reset");

    a_hits_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        hits_open <= OUT_DEPTH + 1)
    else $error("more hits in flight than the output queue holds");

    // ------------------------------------------------------------------------
    // Marker
    // ------------------------------------------------------------------------
    a_marker_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        mk_valid |-> !out_valid && (hits_open == 4'd0))
    else $error("marker offered with hits still ahead of it");

    a_marker_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
        mk_valid |-> !in_ready)
    else $error("input taken while a marker waits");

    a_marker_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mk_valid && !mk_release |=> link_reset
            || (mk_valid && $stable(mk_cmd) && $stable(mk_offset)))
    else $error("marker withdrawn or changed before its release");

    a_marker_pops :
    assert property (@(posedge clk) disable iff (!rst_n)
        mk_valid && mk_release |=> !mk_valid)
    else $error("marker still offered after its release");
    // verilog_format: on

endmodule

bind ahs_ts_ext ahs_ts_ext_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_seq   (out_seq),
    .out_entry (out_entry),
    .out_ready (out_ready),
    .mk_valid  (mk_valid),
    .mk_cmd    (mk_cmd),
    .mk_offset (mk_offset),
    .mk_release(mk_release),
    .link_reset(link_reset),
    .ev_late   (ev_late),
    .ev_early  (ev_early)
);
