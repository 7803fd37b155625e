// ============================================================================
// ahs_ctrl_status_fv.sv : statistics counter step proof
// ============================================================================
module ahs_ctrl_status_fv #(
    parameter LINKS  = 2,
    parameter CAUSES = 7
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [          LINKS-1:0] stat_clear_q,
    input wire [          LINKS-1:0] ev_masked_q,
    input wire [          LINKS-1:0] ev_range_q,
    input wire [          LINKS-1:0] ev_late_ext_q,
    input wire [          LINKS-1:0] ev_late_rtr_q,
    input wire [          LINKS-1:0] ev_early_q,
    input wire [          LINKS-1:0] ev_quota_q,
    input wire [          LINKS-1:0] ev_overflow_q,
    input wire [          LINKS-1:0] ev_stored_q,
    input wire [LINKS*CAUSES*32-1:0] stat_q
);

    localparam COUNTERS = LINKS * CAUSES;

    integer index;
    integer link;

    // Increments by link, in counter order from MASKED
    reg [COUNTERS*2-1:0] increment;

    always @(*) begin
        for (link = 0; link < LINKS; link = link + 1) begin
            increment[link*CAUSES*2+:CAUSES*2] = {
                {1'b0, ev_stored_q[link]},
                {1'b0, ev_overflow_q[link]},
                {1'b0, ev_quota_q[link]},
                {1'b0, ev_early_q[link]},
                {1'b0, ev_late_ext_q[link]} + {1'b0, ev_late_rtr_q[link]},
                {1'b0, ev_range_q[link]},
                {1'b0, ev_masked_q[link]}
            };
        end
    end

    // Reset in the first cycle
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
    end

    // State and inputs of the cycle before
    reg                   valid_q;
    reg [COUNTERS*32-1:0] count_q;
    reg [ COUNTERS*2-1:0] increment_q;
    reg [      LINKS-1:0] clear_q;

    always @(posedge clk) begin
        valid_q     <= rst_n;
        count_q     <= stat_q;
        increment_q <= increment;
        clear_q     <= stat_clear_q;
    end

    function [31:0] counter_step;
        input [31:0] count;
        input [1:0] step;
        input clear;
        reg [32:0] sum;
        begin
            sum = {1'b0, count} + {31'd0, step};
            if (clear) begin
                counter_step = {30'd0, step};
            end else begin
                counter_step = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
            end
        end
    endfunction

    // Every counter adds its increment and saturates, or restarts at it
    always @(*) begin
        if (started_q && valid_q && rst_n) begin
            for (index = 0; index < COUNTERS; index = index + 1) begin
                assert (stat_q[index*32+:32] == counter_step(
                        count_q[index*32+:32], increment_q[index*2+:2], clear_q[index/CAUSES]));
            end
        end
    end

endmodule

bind ahs_ctrl_status ahs_ctrl_status_fv #(
    .LINKS (LINKS),
    .CAUSES(CAUSES)
) u_ctrl_status_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .stat_clear_q (stat_clear_q),
    .ev_masked_q  (ev_masked_q),
    .ev_range_q   (ev_range_q),
    .ev_late_ext_q(ev_late_ext_q),
    .ev_late_rtr_q(ev_late_rtr_q),
    .ev_early_q   (ev_early_q),
    .ev_quota_q   (ev_quota_q),
    .ev_overflow_q(ev_overflow_q),
    .ev_stored_q  (ev_stored_q),
    .stat_q       (stat_q)
);
