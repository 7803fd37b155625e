// ============================================================================
// ahs_tf_regs_cov.sv : counter saturation cover point
// ============================================================================
module ahs_tf_regs_cov #(
    parameter COUNTERS = 20,
    parameter REG_W    = 32,
    parameter INC_W    = 19
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [COUNTERS*REG_W-1:0] count,
    input wire [COUNTERS*INC_W-1:0] increment,
    input wire [      COUNTERS-1:0] clear
);

    logic   saturating;
    integer index;

    // A counter at its maximum meets an event
    always_comb begin
        saturating = 1'b0;
        for (index = 0; index < COUNTERS; index = index + 1) begin
            if ((count[index*REG_W+:REG_W] == {REG_W{1'b1}}) && (increment[index*INC_W+:INC_W] != '0)
                && !clear[index]) begin
                saturating = 1'b1;
            end
        end
    end

    // verilog_format: off
    c_counter_saturate :
    cover property (@(posedge clk) disable iff (!rst_n) saturating);
    // verilog_format: on

endmodule

bind ahs_tf_regs ahs_tf_regs_cov #(
    .COUNTERS(COUNTERS),
    .REG_W   (REG_W),
    .INC_W   (INC_W)
) u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .count    (count_q),
    .increment(increment_q),
    .clear    (clear_q)
);
