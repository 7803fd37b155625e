// ============================================================================
// ahs_tf_regs_cov.sv : counter saturation and ratio write cover points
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
    input wire [      COUNTERS-1:0] clear,
    input wire                      ratio_refused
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

    // A ratio write answered PSLVERR while the block is enabled
    c_ratio_write_refused :
    cover property (@(posedge clk) disable iff (!rst_n) ratio_refused);
    // verilog_format: on

endmodule

bind ahs_tf_regs ahs_tf_regs_cov #(
    .COUNTERS(COUNTERS),
    .REG_W   (REG_W),
    .INC_W   (INC_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .count(count_q),
    .increment(increment_q),
    .clear(clear_q),
    .ratio_refused(apb_psel && apb_penable && apb_pwrite && apb_pready && apb_pslverr && enable_q
                   && (apb_paddr[11:3] == AHS_TF_REG_RATIO_PHI[11:3]))
);
