// ============================================================================
// ahs_readout_seq_cov.sv : full ring, skip, flush and wait cover points
// ============================================================================
module ahs_readout_seq_cov (
    input wire clk,
    input wire rst_n,
    input wire ring_full,
    input wire skip_commit,
    input wire skip_undo,
    input wire flush_after_link_reset,
    input wire full_target_back,
    input wire skip_no_target,
    input wire token_wait,
    input wire run_adopt,
    input wire tick_steady
);

    // Sort clocks since the time base became steady, saturating
    logic [4:0] steady_age;
    logic       start_soon;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) steady_age <= '1;
        else if (!tick_steady) steady_age <= '0;
        else if (steady_age != '1) steady_age <= steady_age + 5'd1;
    end

    assign start_soon = run_adopt && tick_steady && (steady_age < 5'd16);

    // verilog_format: off
    c_ring_full :
    cover property (@(posedge clk) disable iff (!rst_n) ring_full);

    c_skip :
    cover property (@(posedge clk) disable iff (!rst_n) skip_commit);

    c_skip_undo :
    cover property (@(posedge clk) disable iff (!rst_n) skip_undo);

    c_flush_after_link_reset :
    cover property (@(posedge clk) disable iff (!rst_n) flush_after_link_reset);

    c_full_target_back :
    cover property (@(posedge clk) disable iff (!rst_n) full_target_back);

    c_skip_no_target :
    cover property (@(posedge clk) disable iff (!rst_n) skip_no_target);

    c_token_wait :
    cover property (@(posedge clk) disable iff (!rst_n) token_wait);

    c_start_after_reset :
    cover property (@(posedge clk) disable iff (!rst_n) start_soon);
    // verilog_format: on

endmodule

bind ahs_readout_seq ahs_readout_seq_cov u_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ring_full             (ring_full),
    .skip_commit           (skip_commit),
    .skip_undo             ((state_q == ST_SKIP_DECIDE) && !skip_ok),
    .flush_after_link_reset((state_q == ST_FLUSH_PROBE) && (flush_mode_q == FLUSH_LINK)),
    .full_target_back      ((state_q == ST_SKIP_WAIT) && !target_ahead),
    .skip_no_target        ((state_q == ST_SKIP_CHECK) && (skip_lead_q[AHS_SEQ_W-1] || (skip_lead_q == '0))),
    .token_wait            ((flush_close_want || tok_request_q) && !tok_ready_all),
    .run_adopt             (state_q == ST_ADOPT),
    .tick_steady           (tick_steady)
);
