// ============================================================================
// ahs_bucket_store_cov.sv : quota and full bucket cover point
// ============================================================================
module ahs_bucket_store_cov (
    input wire clk,
    input wire rst_n,
    input wire quota_meets_full
);

    // verilog_format: off
    c_quota_meets_full :
    cover property (@(posedge clk) disable iff (!rst_n) quota_meets_full);
    // verilog_format: on

endmodule

bind ahs_bucket_store ahs_bucket_store_cov u_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .quota_meets_full(op_valid_q && (op_code_q == AHS_OP_LOST) && op_full)
);
