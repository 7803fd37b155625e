// ============================================================================
// ahs_tf_delay.v : fixed delay line of datapath fields
// ============================================================================
module ahs_tf_delay #(
    parameter WIDTH  = 16,
    parameter STAGES = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] delay_in,
    output wire [WIDTH-1:0] delay_out
);

    genvar stage;

    generate
        if (STAGES == 0) begin : g_wire
            assign delay_out = delay_in;
        end else begin : g_flops
            reg [WIDTH-1:0] line_q[0:STAGES-1];

            always @(posedge clk) begin
                line_q[0] <= delay_in;
            end

            for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
                always @(posedge clk) begin
                    line_q[stage] <= line_q[stage-1];
                end
            end

            assign delay_out = line_q[STAGES-1];
        end
    endgenerate

endmodule
