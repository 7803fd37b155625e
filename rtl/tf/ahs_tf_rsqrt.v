// ============================================================================
// ahs_tf_rsqrt.v : reciprocal square root and length of the fit
// ============================================================================
module ahs_tf_rsqrt (
    input wire clk,

    // squared length, never zero
    input wire [33:0] rsqrt_n,

    // results, y and e after 6 clocks, len after 8
    output wire [16:0] rsqrt_y,
    output wire [ 4:0] rsqrt_e,
    output wire [21:0] rsqrt_len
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
    // Stage 1: normalize by leading zero pairs
    // ------------------------------------------------------------------------
    reg     [E_W-1:0] zero_pairs;
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [N_W-1:0] norm_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg     [M_W-1:0] m_s1;
    reg     [E_W-1:0] e_s1;
    integer           pair;

    always @(*) begin
        zero_pairs = {E_W{1'b0}};
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            if (rsqrt_n[2*pair+:2] != 2'b00) begin
                zero_pairs = PAIRS[E_W-1:0] - 1'b1 - pair[E_W-1:0];
            end
        end
        norm_shifted = rsqrt_n << {zero_pairs, 1'b0};
    end

    always @(posedge clk) begin
        m_s1 <= norm_shifted[N_W-1-:M_W];
        e_s1 <= zero_pairs;
    end

    // ------------------------------------------------------------------------
    // Stage 2: table seed
    // ------------------------------------------------------------------------
    wire [SEED_W-1:0] seed;
    reg  [SEED_W-1:0] y0_s2;
    reg  [   M_W-1:0] m_s2;
    reg  [   E_W-1:0] e_s2;

    ahs_tf_fit_rom #(
        .TABLE("RSQRT")
    ) u_rom (
        .index(m_s1[M_W-1-:8]),
        .seed (seed)
    );

    always @(posedge clk) begin
        y0_s2 <= seed;
        m_s2  <= m_s1;
        e_s2  <= e_s1;
    end

    // ------------------------------------------------------------------------
    // Stages 3 to 6: Newton step
    // ------------------------------------------------------------------------
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*SEED_W-1:0] y0_square_s3;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [     Q_W-1:0] q_s3;
    reg  [  SEED_W-1:0] y0_s3;
    reg  [     M_W-1:0] m_s3;
    reg  [     E_W-1:0] e_s3;

    ahs_tf_mul #(
        .A_W(SEED_W),
        .B_W(SEED_W)
    ) u_mul_y0_square (
        .clk  (clk),
        .mul_a(y0_s2),
        .mul_b(y0_s2),
        .mul_p(y0_square_s3)
    );

    assign q_s3 = y0_square_s3[2*SEED_W-1-:Q_W];

    always @(posedge clk) begin
        y0_s3 <= y0_s2;
        m_s3  <= m_s2;
        e_s3  <= e_s2;
    end

    wire [M_W+Q_W-1:0] mq_s4;
    reg  [ SEED_W-1:0] y0_s4;
    reg  [    M_W-1:0] m_s4;
    reg  [    E_W-1:0] e_s4;

    ahs_tf_mul #(
        .A_W(M_W),
        .B_W(Q_W)
    ) u_mul_mq (
        .clk  (clk),
        .mul_a(m_s3),
        .mul_b(q_s3),
        .mul_p(mq_s4)
    );

    always @(posedge clk) begin
        y0_s4 <= y0_s3;
        m_s4  <= m_s3;
        e_s4  <= e_s3;
    end

    // The residual 3 x 2^34 - m q is positive for every 18-bit m, so its
    // top 18 bits are taken without a sign.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [M_W+Q_W-1:0] residual_s4;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [    R_W-1:0] r_s5;
    reg  [ SEED_W-1:0] y0_s5;
    reg  [    M_W-1:0] m_s5;
    reg  [    E_W-1:0] e_s5;

    assign residual_s4 = THREE_2_34 - mq_s4;

    always @(posedge clk) begin
        r_s5  <= residual_s4[M_W+Q_W-1-:R_W];
        y0_s5 <= y0_s4;
        m_s5  <= m_s4;
        e_s5  <= e_s4;
    end

    // y stays below 2^17 for every 18-bit m, so the top product bit is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SEED_W+R_W-1:0] yr_s6;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [       M_W-1:0] m_s6;
    reg  [       E_W-1:0] e_s6;

    ahs_tf_mul #(
        .A_W(SEED_W),
        .B_W(R_W)
    ) u_mul_yr (
        .clk  (clk),
        .mul_a(y0_s5),
        .mul_b(r_s5),
        .mul_p(yr_s6)
    );

    always @(posedge clk) begin
        m_s6 <= m_s5;
        e_s6 <= e_s5;
    end

    assign rsqrt_y = yr_s6[16+:Y_W];
    assign rsqrt_e = e_s6;

    // ------------------------------------------------------------------------
    // Stages 7 and 8: length
    // ------------------------------------------------------------------------
    wire [M_W+Y_W-1:0] my_s7;
    reg  [    E_W-1:0] e_s7;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [M_W+Y_W-1:0] length_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [  LEN_W-1:0] len_s8;

    ahs_tf_mul #(
        .A_W(M_W),
        .B_W(Y_W)
    ) u_mul_my (
        .clk  (clk),
        .mul_a(m_s6),
        .mul_b(rsqrt_y),
        .mul_p(my_s7)
    );

    always @(posedge clk) begin
        e_s7 <= e_s6;
    end

    assign length_shifted = my_s7 >> (LEN_FIX + e_s7);

    always @(posedge clk) begin
        len_s8 <= length_shifted[LEN_W-1:0];
    end

    assign rsqrt_len = len_s8;

endmodule
