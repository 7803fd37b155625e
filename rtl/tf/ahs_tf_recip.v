// ============================================================================
// ahs_tf_recip.v : reciprocal of the chord sum
// ============================================================================
module ahs_tf_recip (
    input wire clk,

    // divisor, never zero, and a numerator no larger than it
    input wire [22:0] recip_den,
    input wire [21:0] recip_num,

    // results after 5 clocks
    output wire [16:0] recip_g,
    output wire [ 4:0] recip_p,
    output wire [17:0] recip_num_norm
);

    // verilog_format: off
    localparam DEN_W  = 23;
    localparam P_W    = 5;
    localparam D_W    = 18;
    localparam SEED_W = 16;
    localparam R_W    = 18;
    localparam G_W    = 17;

    localparam [D_W+SEED_W:0] TWO_34 = {1'b1, {(D_W + SEED_W) {1'b0}}};
    // verilog_format: on

    // Low bits below each shift of the fixed-point steps are dropped, so those
    // signals carry a lint waiver.

    // ------------------------------------------------------------------------
    // Stage 1: normalize by leading zeros, table seed
    // ------------------------------------------------------------------------
    // The leading one of D is dropped from the index, as the table starts
    // at 256.
    reg     [   P_W-1:0] lead_zeros;
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [ DEN_W-1:0] den_shifted;
    reg     [ DEN_W-1:0] num_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [SEED_W-1:0] seed;
    reg     [   D_W-1:0] d_s1;
    reg     [   D_W-1:0] num_s1;
    reg     [   P_W-1:0] p_s1;
    reg     [SEED_W-1:0] g0_s1;
    integer              bit_index;

    always @(*) begin
        lead_zeros = {P_W{1'b0}};
        for (bit_index = 0; bit_index < DEN_W; bit_index = bit_index + 1) begin
            if (recip_den[bit_index]) begin
                lead_zeros = DEN_W[P_W-1:0] - 1'b1 - bit_index[P_W-1:0];
            end
        end
        den_shifted = recip_den << lead_zeros;
        num_shifted = {1'b0, recip_num} << lead_zeros;
    end

    ahs_tf_fit_rom #(
        .TABLE("RECIP")
    ) u_rom (
        .index(den_shifted[DEN_W-2-:8]),
        .seed (seed)
    );

    always @(posedge clk) begin
        d_s1   <= den_shifted[DEN_W-1-:D_W];
        num_s1 <= num_shifted[DEN_W-1-:D_W];
        p_s1   <= lead_zeros;
        g0_s1  <= seed;
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 5: Newton step
    // ------------------------------------------------------------------------
    // The residual 2^34 - D g0 lies between 2^32 and 2^34 for every D.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [D_W+SEED_W:0] residual_s3;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [  SEED_W-1:0] g0_s3;

    ahs_tf_mul #(
        .A_W     (D_W),
        .B_W     (SEED_W),
        .P_W     (D_W + SEED_W + 1),
        .SUBTRACT(1)
    ) u_mul_residual (
        .clk  (clk),
        .mul_a(d_s1),
        .mul_b(g0_s1),
        .mul_c(TWO_34),
        .mul_p(residual_s3)
    );

    ahs_tf_delay #(
        .WIDTH (SEED_W),
        .STAGES(2)
    ) u_delay_g0 (
        .clk      (clk),
        .delay_in (g0_s1),
        .delay_out(g0_s3)
    );

    // g stays below 2^17 for every D, so the top product bit is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SEED_W+R_W-1:0] gr_s5;
    /* verilator lint_on UNUSEDSIGNAL */

    ahs_tf_mul #(
        .A_W(SEED_W),
        .B_W(R_W)
    ) u_mul_gr (
        .clk  (clk),
        .mul_a(g0_s3),
        .mul_b(residual_s3[D_W+SEED_W-1-:R_W]),
        .mul_c({(SEED_W + R_W) {1'b0}}),
        .mul_p(gr_s5)
    );

    assign recip_g = gr_s5[16+:G_W];

    // ------------------------------------------------------------------------
    // Shift and numerator, delayed to the result
    // ------------------------------------------------------------------------
    ahs_tf_delay #(
        .WIDTH (P_W + D_W),
        .STAGES(4)
    ) u_delay_shift (
        .clk      (clk),
        .delay_in ({p_s1, num_s1}),
        .delay_out({recip_p, recip_num_norm})
    );

endmodule
