// ============================================================================
// ahs_tf_rsqrt.v : reciprocal square root and length of the fit
// ============================================================================
module ahs_tf_rsqrt (
    input wire clk,

    // squared length, never zero
    input wire [33:0] rsqrt_n,

    // results, y and e after 7 clocks, len after 9 without a register
    output wire [16:0] rsqrt_y,
    output wire [ 4:0] rsqrt_e,
    output wire [21:0] rsqrt_len,
    output wire        rsqrt_len_zero
);

    // verilog_format: off
    localparam N_W     = 34;
    localparam PAIRS   = 17;
    localparam M_W     = 18;
    localparam SEED_W  = 16;
    localparam Q_W     = 18;
    localparam R_W     = 18;
    localparam Y_W     = 17;
    localparam E_W     = 5;
    localparam LEN_W   = 22;
    localparam LEN_FIX = 13;

    localparam [35:0] THREE_2_34 = 36'hC_0000_0000;
    // verilog_format: on

    // Low bits below each shift of the fixed-point steps are dropped, so those
    // signals carry a lint waiver.

    // ------------------------------------------------------------------------
    // Stage 1: normalize by leading zero pairs, table seed
    // ------------------------------------------------------------------------
    reg     [   E_W-1:0] zero_pairs;
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [   N_W-1:0] norm_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [SEED_W-1:0] seed;
    reg     [   M_W-1:0] m_s1;
    reg     [   E_W-1:0] e_s1;
    reg     [SEED_W-1:0] y0_s1;
    integer              pair;

    always @(*) begin
        zero_pairs = {E_W{1'b0}};
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            if (rsqrt_n[2*pair+:2] != 2'b00) begin
                zero_pairs = PAIRS[E_W-1:0] - 1'b1 - pair[E_W-1:0];
            end
        end
        norm_shifted = rsqrt_n << {zero_pairs, 1'b0};
    end

    ahs_tf_fit_rom #(
        .TABLE("RSQRT")
    ) u_rom (
        .index(norm_shifted[N_W-1-:8]),
        .seed (seed)
    );

    always @(posedge clk) begin
        m_s1  <= norm_shifted[N_W-1-:M_W];
        e_s1  <= zero_pairs;
        y0_s1 <= seed;
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 7: Newton step
    // ------------------------------------------------------------------------
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*SEED_W-1:0] y0_square_s3;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [   M_W-1:0] m_s3;
    wire [SEED_W-1:0] y0_s3;

    ahs_tf_mul #(
        .A_W(SEED_W),
        .B_W(SEED_W)
    ) u_mul_y0_square (
        .clk  (clk),
        .mul_a(y0_s1),
        .mul_b(y0_s1),
        .mul_c({(2 * SEED_W) {1'b0}}),
        .mul_p(y0_square_s3)
    );

    ahs_tf_delay #(
        .WIDTH (M_W + SEED_W),
        .STAGES(2)
    ) u_delay_s3 (
        .clk      (clk),
        .delay_in ({m_s1, y0_s1}),
        .delay_out({m_s3, y0_s3})
    );

    // The residual 3 x 2^34 - m q is positive for every 18-bit m, so its
    // top 18 bits are taken without a sign.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [M_W+Q_W-1:0] residual_s5;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ SEED_W-1:0] y0_s5;

    ahs_tf_mul #(
        .A_W     (M_W),
        .B_W     (Q_W),
        .SUBTRACT(1)
    ) u_mul_residual (
        .clk  (clk),
        .mul_a(m_s3),
        .mul_b(y0_square_s3[2*SEED_W-1-:Q_W]),
        .mul_c(THREE_2_34),
        .mul_p(residual_s5)
    );

    ahs_tf_delay #(
        .WIDTH (SEED_W),
        .STAGES(2)
    ) u_delay_s5 (
        .clk      (clk),
        .delay_in (y0_s3),
        .delay_out(y0_s5)
    );

    // y stays below 2^17 for every 18-bit m, so the top product bit is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SEED_W+R_W-1:0] yr_s7;
    /* verilator lint_on UNUSEDSIGNAL */

    ahs_tf_mul #(
        .A_W(SEED_W),
        .B_W(R_W)
    ) u_mul_yr (
        .clk  (clk),
        .mul_a(y0_s5),
        .mul_b(residual_s5[M_W+Q_W-1-:R_W]),
        .mul_c({(SEED_W + R_W) {1'b0}}),
        .mul_p(yr_s7)
    );

    assign rsqrt_y = yr_s7[16+:Y_W];

    wire [M_W-1:0] m_s7;

    ahs_tf_delay #(
        .WIDTH (M_W + E_W),
        .STAGES(6)
    ) u_delay_s7 (
        .clk      (clk),
        .delay_in ({m_s1, e_s1}),
        .delay_out({m_s7, rsqrt_e})
    );

    // ------------------------------------------------------------------------
    // Stages 8 and 9: length
    // ------------------------------------------------------------------------
    wire    [M_W+Y_W-1:0] my_s9;
    reg     [    E_W-1:0] e_s8;
    reg     [  PAIRS-1:0] shift_s9;
    reg     [M_W+Y_W-1:0] above_s9;
    reg     [  LEN_W-1:0] length;
    integer               bit_index;
    integer               select;
    integer               term;

    ahs_tf_mul #(
        .A_W(M_W),
        .B_W(Y_W)
    ) u_mul_my (
        .clk  (clk),
        .mul_a(m_s7),
        .mul_b(rsqrt_y),
        .mul_c({(M_W + Y_W) {1'b0}}),
        .mul_p(my_s9)
    );

    // The shift by 13 + e follows the product in the same clock as the
    // chord sum of the fit, so e is decoded into a one-hot select and a mask
    // of the bits that survive the shift one clock ahead.
    always @(posedge clk) begin
        e_s8 <= rsqrt_e;
        for (select = 0; select < PAIRS; select = select + 1) begin
            shift_s9[select] <= (e_s8 == select[E_W-1:0]);
        end
        for (bit_index = 0; bit_index < M_W + Y_W; bit_index = bit_index + 1) begin
            above_s9[bit_index] <= (bit_index >= LEN_FIX + {27'd0, e_s8});
        end
    end

    always @(*) begin
        length = {LEN_W{1'b0}};
        for (term = 0; term < PAIRS; term = term + 1) begin
            length = length | (shifted_length(my_s9, term) & {LEN_W{shift_s9[term]}});
        end
    end

    // Bits above the length window are zero for every e
    /* verilator lint_off UNUSEDSIGNAL */
    function [LEN_W-1:0] shifted_length;
        input [M_W+Y_W-1:0] product;
        input integer shift;
        reg [M_W+Y_W-1:0] moved;
        begin
            moved          = product >> (LEN_FIX + shift);
            shifted_length = moved[LEN_W-1:0];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    assign rsqrt_len      = length;
    assign rsqrt_len_zero = ~|(my_s9 & above_s9);

endmodule
