// ============================================================================
// ahs_tf_mul.v : registered multiplier of the fit
// ============================================================================
module ahs_tf_mul #(
    parameter A_W      = 18,
    parameter B_W      = 18,
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0
) (
    input  wire               clk,
    input  wire [    A_W-1:0] mul_a,
    input  wire [    B_W-1:0] mul_b,
    output reg  [A_W+B_W-1:0] mul_p
);

    wire [A_W+B_W-1:0] product;

    // An unsigned operand of a mixed product gets a zero sign bit, so the
    // product is exact at A_W + B_W bits in every case.
    generate
        if (A_SIGNED != 0 && B_SIGNED != 0) begin : g_signed
            assign product = $signed(mul_a) * $signed(mul_b);
        end else if (A_SIGNED != 0) begin : g_signed_a
            assign product = $signed(mul_a) * $signed({1'b0, mul_b});
        end else if (B_SIGNED != 0) begin : g_signed_b
            assign product = $signed({1'b0, mul_a}) * $signed(mul_b);
        end else begin : g_unsigned
            assign product = mul_a * mul_b;
        end
    endgenerate

    always @(posedge clk) begin
        mul_p <= product;
    end

endmodule
