// ============================================================================
// ahs_tf_seed_scan_cov.sv : azimuth window cover points
// ============================================================================
module ahs_tf_seed_scan_cov (
    input wire clk,
    input wire rst_n,
    input wire seed_issue,
    input wire inner_wrap,
    input wire outer_wrap,
    input wire inner_match,
    input wire outer_match
);

    // verilog_format: off
    c_phi_turn_inner :
    cover property (@(posedge clk) disable iff (!rst_n) seed_issue && inner_wrap && inner_match);

    c_phi_turn_outer :
    cover property (@(posedge clk) disable iff (!rst_n) seed_issue && outer_wrap && outer_match);
    // verilog_format: on

endmodule

bind ahs_tf_seed_scan ahs_tf_seed_scan_cov u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .seed_issue (issue && (issue_kind == AHS_TF_KIND_TRACK)),
    .inner_wrap (b_phi_wrap_q[0] && !b_phi_all_q[0]),
    .outer_wrap (b_phi_wrap_q[1] && !b_phi_all_q[1]),
    .inner_match(|match[0]),
    .outer_match(|match[1])
);
