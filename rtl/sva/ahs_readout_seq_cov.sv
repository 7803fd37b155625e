// ============================================================================
// ahs_readout_seq_cov.sv : full ring, skip and flush cover points
// ============================================================================
module ahs_readout_seq_cov (
    input wire clk,
    input wire rst_n,
    input wire ring_full,
    input wire skip_commit,
    input wire skip_undo,
    input wire flush_after_link_reset
);

    // verilog_format: off
    c_ring_full :
    cover property (@(posedge clk) disable iff (!rst_n) ring_full);

    c_skip :
    cover property (@(posedge clk) disable iff (!rst_n) skip_commit);

    c_skip_undo :
    cover property (@(posedge clk) disable iff (!rst_n) skip_undo);

    c_flush_after_link_reset :
    cover property (@(posedge clk) disable iff (!rst_n) flush_after_link_reset);
    // verilog_format: on

endmodule

bind ahs_readout_seq ahs_readout_seq_cov u_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ring_full             (ring_full),
    .skip_commit           (skip_commit),
    .skip_undo             ((state_q == ST_SKIP_DECIDE) && !skip_ok),
    .flush_after_link_reset((state_q == ST_FLUSH_PROBE) && (flush_mode_q == FLUSH_LINK))
);
