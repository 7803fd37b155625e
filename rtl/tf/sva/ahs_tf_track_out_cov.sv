// ============================================================================
// ahs_tf_track_out_cov.sv : output FIFO cover point
// ============================================================================
module ahs_tf_track_out_cov #(
    parameter OUT_DEPTH = 64
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [$clog2(OUT_DEPTH):0] fifo_level,
    input wire                       out_valid
);

    localparam [$clog2(OUT_DEPTH)+1:0] HELD_FULL = OUT_DEPTH;

    // The output register holds a beat of its own under the same credits,
    // so the unit is full with OUT_DEPTH - 1 entries in the FIFO.
    wire [$clog2(OUT_DEPTH)+1:0] held = {1'b0, fifo_level} + {{($clog2(OUT_DEPTH) + 1) {1'b0}}, out_valid};

    // verilog_format: off
    c_out_fifo_full :
    cover property (@(posedge clk) disable iff (!rst_n) held == HELD_FULL);
    // verilog_format: on

endmodule

bind ahs_tf_track_out ahs_tf_track_out_cov #(
    .OUT_DEPTH(OUT_DEPTH)
) u_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_level(fifo_level),
    .out_valid (m_axis_tvalid)
);
