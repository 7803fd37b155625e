// ============================================================================
// ahs_bank_router_cov.sv : close race and quota forwarding cover points
// ============================================================================
module ahs_bank_router_cov #(
    parameter LANES = 3
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   LANES-1:0] in_valid,
    input wire [LANES*30-1:0] in_seq,
    input wire                close_take,
    input wire [        29:0] tok_seq,
    input wire                quota_forward,
    input wire [   LANES-1:0] ev_late
);

    // Hit offered for the bucket whose close token is taken in this cycle
    logic close_meets_hit;

    always_comb begin
        close_meets_hit = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
            if (in_valid[lane] && (in_seq[lane*30+:30] == tok_seq)) close_meets_hit = close_take;
        end
    end

    // verilog_format: off
    c_close_meets_hit :
    cover property (@(posedge clk) disable iff (!rst_n) close_meets_hit);

    c_drop_late_recheck :
    cover property (@(posedge clk) disable iff (!rst_n) |ev_late);

    c_quota_forward :
    cover property (@(posedge clk) disable iff (!rst_n) quota_forward);
    // verilog_format: on

endmodule

bind ahs_bank_router ahs_bank_router_cov #(
    .LANES(LANES)
) u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_seq       (in_seq),
    .close_take   (tok_valid && tok_ready && (tok_kind == AHS_TOK_CLOSE)),
    .tok_seq      (tok_seq),
    .quota_forward(s2_valid_q && s2_hit_q && forward_hit),
    .ev_late      (ev_late)
);
